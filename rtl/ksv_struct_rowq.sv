// RAM-backed row queue of the opener, with a two-entry flop head.
module ksv_struct_rowq
  import ksv_struct_pkg::*;
#(
    parameter type         T       = row_desc_t,
    parameter int unsigned Depth   = 512,
    parameter int unsigned Reserve = 4,           // room_o needs this many free places
    parameter int unsigned Slack   = 32           // slack_o needs this many more
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  T     in_i,
    input  logic in_valid_i,
    output logic in_ready_o,

    output T     out_o,
    output logic out_valid_o,
    input  logic out_ready_i,

    output logic room_o,
    output logic slack_o,
    output logic empty_o
);

  localparam int unsigned Width = $bits(T);
  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned CountBits = $clog2(Depth + 1);
  // Three words held or in flight let the RAM read keep up with a pop per cycle
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutLimit = 3;
  localparam int unsigned OutCntBits = $clog2(OutDepth + 1);

  // RAM POINTERS
  logic [   PtrBits-1:0] wr_ptr_q;
  logic [   PtrBits-1:0] rd_ptr_q;
  logic [ CountBits-1:0] used_q;
  logic                  inflight_q;
  logic                  push;
  logic                  read;
  logic [OutCntBits-1:0] out_count;
  logic [     Width-1:0] rd_data;

  assign in_ready_o = (used_q != CountBits'(Depth));
  assign push       = in_valid_i && in_ready_o;
  assign read       = (used_q != '0) && ((32'(out_count) + 32'(inflight_q)) < OutLimit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      used_q     <= '0;
      inflight_q <= 1'b0;
    end else if (clear_i) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      used_q     <= '0;
      inflight_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      used_q     <= used_q + CountBits'(push) - CountBits'(read);
      inflight_q <= read;
    end
  end

  ksv_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(in_i),
      .rd_en_i  (read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(rd_data)
  );

  // OUTPUT STAGE
  logic out_room;

  ksv_fifo #(
      .T    (T),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_i       (rd_data),
      .in_valid_i (inflight_q),
      .in_ready_o (out_room),
      .out_o      (out_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .count_o    (out_count)
  );

  assign room_o  = (32'(used_q) + Reserve <= Depth);
  assign slack_o = (32'(used_q) + Reserve + Slack <= Depth);
  assign empty_o = (used_q == '0) && !inflight_q && !out_valid_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial
    assert (Depth == (1 << PtrBits))
    else $fatal(1, "ksv_struct_rowq needs a power-of-two depth");

  property p_out_room;
    @(posedge clk_i) disable iff (!rst_ni) inflight_q |-> out_room;
  endproperty
  assert property (p_out_room);

  property p_no_overflow;
    @(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_ready_o;
  endproperty
  assert property (p_no_overflow);
`endif

endmodule
