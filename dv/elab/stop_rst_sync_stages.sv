// ksv_rst_sync built with Stages flops.
module stop_rst_sync_stages #(
    parameter int unsigned Stages = 1
);

  ksv_rst_sync #(
      .Stages(Stages)
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
