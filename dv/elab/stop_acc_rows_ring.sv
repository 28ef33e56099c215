// ksv_acc_rows built with a ring of Slots slots.
module stop_acc_rows_ring #(
    parameter int unsigned Slots = 12
);

  ksv_acc_rows #(
      .Slots(Slots)
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
