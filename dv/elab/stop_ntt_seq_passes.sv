// ksv_ntt_seq built for transforms of up to 2^MaxLog elements.
module stop_ntt_seq_passes
  import ksv_ntt_pkg::*;
#(
    parameter int unsigned MaxLog = 45
);

  function automatic ksv_ntt_cfg_t config_of();
    ksv_ntt_cfg_t cfg = KsvNttCfg;
    cfg.MaxLog = MaxLog;
    return cfg;
  endfunction

  ksv_ntt_seq #(.Cfg(config_of())) dut ();

endmodule
