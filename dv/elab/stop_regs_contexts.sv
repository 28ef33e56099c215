// ksv_regs built with NumContexts job contexts.
module stop_regs_contexts
  import ksv_pkg::*;
#(
    parameter int unsigned NumContexts = 5
);

  function automatic ksv_cfg_t config_of();
    ksv_cfg_t cfg = KsvFullCfg;
    cfg.NumContexts = NumContexts;
    return cfg;
  endfunction

  ksv_regs #(
      .Cfg(config_of())
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
