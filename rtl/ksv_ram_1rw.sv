// Single-port RAM wrapper, one read or write per cycle, registered read.
module ksv_ram_1rw #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                clk_i,

  input  logic                en_i,
  input  logic                wr_i,
  input  logic [AddrBits-1:0] addr_i,
  input  logic [Width-1:0]    wr_data_i,
  output logic [Width-1:0]    rd_data_o
);

  // BEHAVIORAL MODEL
  logic [Width-1:0] mem_q [Depth];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (wr_i) begin
        mem_q[addr_i] <= wr_data_i;
      end else begin
        rd_data_o <= mem_q[addr_i];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_addr_range;
    @(posedge clk_i) en_i |-> (32'(addr_i) < Depth);
  endproperty
  assert property (p_addr_range);
`endif

endmodule
