// ksv_struct built with StructBursts landing slots.
module stop_struct_bursts
  import ksv_pkg::*;
#(
    parameter int unsigned StructBursts = 32
);

  function automatic ksv_cfg_t config_of();
    ksv_cfg_t cfg = KsvFullCfg;
    cfg.StructBursts = StructBursts;
    return cfg;
  endfunction

  ksv_struct #(
      .Cfg(config_of())
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
