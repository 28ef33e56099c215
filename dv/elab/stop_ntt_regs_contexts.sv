// ksv_ntt_regs built with NumContexts job contexts.
module stop_ntt_regs_contexts
  import ksv_ntt_pkg::*;
#(
    parameter int unsigned NumContexts = 5
);

  function automatic ksv_ntt_cfg_t config_of();
    ksv_ntt_cfg_t cfg = KsvNttCfg;
    cfg.NumContexts = NumContexts;
    return cfg;
  endfunction

  ksv_ntt_regs #(
      .Cfg(config_of())
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
