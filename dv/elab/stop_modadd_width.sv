// ksv_modadd built with operands of Width bits.
module stop_modadd_width #(
    parameter int unsigned Width = 1
);

  ksv_modadd #(
      .Width(Width)
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
