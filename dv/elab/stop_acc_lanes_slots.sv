// ksv_acc_lanes built with Slots slots for four lanes.
module stop_acc_lanes_slots #(
    parameter int unsigned Slots = 3
);

  ksv_acc_lanes #(
      .Slots(Slots),
      .Lanes(4)
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
