// ksv_ram_1rw built with a flop limit of FlopMaxBits bits.
module stop_ram_1rw_flops #(
    parameter int unsigned FlopMaxBits = 4097
);

  ksv_ram_1rw #(.FlopMaxBits(FlopMaxBits)) dut ();

endmodule
