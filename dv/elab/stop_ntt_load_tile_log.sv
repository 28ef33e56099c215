// ksv_ntt_load built with tiles of 2^TileLog elements.
module stop_ntt_load_tile_log
  import ksv_ntt_pkg::*;
#(
    parameter int unsigned TileLog = 16
);

  function automatic ksv_ntt_cfg_t config_of();
    ksv_ntt_cfg_t cfg = KsvNttTestCfg;
    cfg.TileLog = TileLog;
    return cfg;
  endfunction

  ksv_ntt_load #(.Cfg(config_of())) dut ();

endmodule
