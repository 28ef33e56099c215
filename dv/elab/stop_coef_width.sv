// ksv_coef built with elements of ElemWidth bits.
module stop_coef_width
  import ksv_pkg::*;
#(
    parameter int unsigned ElemWidth = 31
);

  function automatic ksv_cfg_t config_of();
    ksv_cfg_t cfg = KsvFullCfg;
    cfg.ElemWidth = ElemWidth;
    return cfg;
  endfunction

  ksv_coef #(
      .Cfg(config_of())
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
