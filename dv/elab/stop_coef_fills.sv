// ksv_coef built with NumFills fill registers.
module stop_coef_fills #(
    parameter int unsigned NumFills = 17
);

  ksv_coef #(
      .NumFills(NumFills)
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
