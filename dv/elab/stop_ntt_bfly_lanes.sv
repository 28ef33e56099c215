// ksv_ntt_bfly built with NumLanes lanes.
module stop_ntt_bfly_lanes
  import ksv_ntt_pkg::*;
#(
    parameter int unsigned NumLanes = 3
);

  function automatic ksv_ntt_cfg_t config_of();
    ksv_ntt_cfg_t cfg = KsvNttTestCfg;
    cfg.NumLanes = NumLanes;
    return cfg;
  endfunction

  ksv_ntt_bfly #(.Cfg(config_of())) dut ();

endmodule
