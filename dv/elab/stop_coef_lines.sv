// ksv_coef built with a cache of CoefLines lines.
module stop_coef_lines
  import ksv_pkg::*;
#(
    parameter int unsigned CoefLines = 12
);

  function automatic ksv_cfg_t config_of();
    ksv_cfg_t cfg = KsvFullCfg;
    cfg.CoefLines = CoefLines;
    return cfg;
  endfunction

  ksv_coef #(
      .Cfg(config_of())
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
