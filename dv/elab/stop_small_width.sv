// ksv_small built with elements of ElemWidth bits.
module stop_small_width #(
    parameter int unsigned ElemWidth = 31
);

  ksv_small #(
      .ElemWidth(ElemWidth)
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
