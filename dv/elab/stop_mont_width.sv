// ksv_mont built with elements of ElemWidth bits.
module stop_mont_width #(
    parameter int unsigned ElemWidth = 40
);

  ksv_mont #(.ElemWidth(ElemWidth)) dut ();

endmodule
