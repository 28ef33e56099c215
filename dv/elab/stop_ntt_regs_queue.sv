// ksv_ntt_regs built with queues of JobDepth jobs.
module stop_ntt_regs_queue
  import ksv_ntt_pkg::*;
#(
    parameter int unsigned JobDepth = 16
);

  function automatic ksv_ntt_cfg_t config_of();
    ksv_ntt_cfg_t cfg = KsvNttCfg;
    cfg.JobDepth = JobDepth;
    return cfg;
  endfunction

  ksv_ntt_regs #(
      .Cfg(config_of())
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
