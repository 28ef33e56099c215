// ksv_ntt_twiddle built for transforms of up to 2^MaxLog elements.
module stop_ntt_twiddle_slots
  import ksv_ntt_pkg::*;
#(
    parameter int unsigned MaxLog = 60
);

  function automatic ksv_ntt_cfg_t config_of();
    ksv_ntt_cfg_t cfg = KsvNttTestCfg;
    cfg.MaxLog = MaxLog;
    return cfg;
  endfunction

  ksv_ntt_twiddle #(.Cfg(config_of())) dut ();

endmodule
