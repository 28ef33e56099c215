// ksv_ram_1r1w built with a flop limit of FlopMaxBits bits.
module stop_ram_1r1w_flops #(
    parameter int unsigned FlopMaxBits = 4097
);

  ksv_ram_1r1w #(.FlopMaxBits(FlopMaxBits)) dut ();

endmodule
