// ksv_struct_rowq built with Depth places.
module stop_struct_rowq_depth #(
    parameter int unsigned Depth = 48
);

  ksv_struct_rowq #(
      .Depth(Depth)
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
