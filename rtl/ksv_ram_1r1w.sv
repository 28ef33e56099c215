// Two-port RAM wrapper, one read port and one write port, registered read.
module ksv_ram_1r1w #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                clk_i,

  input  logic                wr_en_i,
  input  logic [AddrBits-1:0] wr_addr_i,
  input  logic [Width-1:0]    wr_data_i,

  input  logic                rd_en_i,
  input  logic [AddrBits-1:0] rd_addr_i,
  output logic [Width-1:0]    rd_data_o
);

  // BEHAVIORAL MODEL
  // A read of the address written in the same cycle returns the old contents.
  logic [Width-1:0] mem_q [Depth];

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
    if (rd_en_i) begin
      rd_data_o <= mem_q[rd_addr_i];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_wr_addr_range;
    @(posedge clk_i) wr_en_i |-> (32'(wr_addr_i) < Depth);
  endproperty
  assert property (p_wr_addr_range);

  property p_rd_addr_range;
    @(posedge clk_i) rd_en_i |-> (32'(rd_addr_i) < Depth);
  endproperty
  assert property (p_rd_addr_range);
`endif

endmodule
