// ksv_regs built with queues of JobDepth jobs.
module stop_regs_queue
  import ksv_pkg::*;
#(
    parameter int unsigned JobDepth = 16
);

  function automatic ksv_cfg_t config_of();
    ksv_cfg_t cfg = KsvFullCfg;
    cfg.JobDepth = JobDepth;
    return cfg;
  endfunction

  ksv_regs #(
      .Cfg(config_of())
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
