// ksv_out_stream built with elements of ElemWidth bits.
module stop_out_stream_width #(
    parameter int unsigned ElemWidth = 257
);

  ksv_out_stream #(.ElemWidth(ElemWidth)) dut ();

endmodule
