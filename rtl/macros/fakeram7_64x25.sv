// Simulation model of the ASAP7 fakeram7_64x25 macro.
// Synthesis never reads this file and takes the Liberty cell, whose pin names it keeps.
// rd_out changes only on a read, so it holds across writes and idle cycles.
module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);

  logic [24:0] mem_q[64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

endmodule
