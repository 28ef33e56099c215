// ksv_small_mul built with a 32-bit operand and OutWidth output bits.
module stop_small_mul_width #(
    parameter int unsigned OutWidth = 63
);

  ksv_small_mul #(
      .Width   (32),
      .OutWidth(OutWidth)
  ) dut ();

endmodule
