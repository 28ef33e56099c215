// ksv_ntt_seq built with 2^15-element tiles for transforms of up to 2^MaxLog elements.
module stop_ntt_seq_log_bits
  import ksv_ntt_pkg::*;
#(
    parameter int unsigned MaxLog = 64
);

  function automatic ksv_ntt_cfg_t config_of();
    ksv_ntt_cfg_t cfg = KsvNttCfg;
    cfg.TileLog = 15;
    cfg.MaxLog  = MaxLog;
    return cfg;
  endfunction

  ksv_ntt_seq #(.Cfg(config_of())) dut ();

endmodule
