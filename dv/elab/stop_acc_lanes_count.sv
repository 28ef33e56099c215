// ksv_acc_lanes built with Lanes lanes.
module stop_acc_lanes_count #(
    parameter int unsigned Lanes = 2
);

  ksv_acc_lanes #(
      .Slots(8),
      .Lanes(Lanes)
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
