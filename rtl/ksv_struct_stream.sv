// Burst generator of one sequential structure stream, aligned to 1 KiB blocks.
module ksv_struct_stream
  import ksv_pkg::*;
  import ksv_struct_pkg::*;
#(
    parameter int unsigned BeatBits = AxiDataBits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic start_i,
    input pos_t start_addr_i,
    input pos_t limit_i,       // exclusive byte end of the justified data

    input  logic      issue_i,
    output logic      cand_valid_o,
    output logic      cand_full_o,   // burst runs to the end of its block
    output addr_t     cand_addr_o,
    output beat_idx_t cand_len_o
);

  localparam int unsigned BeatShift = beat_shift(BeatBits);
  localparam int unsigned BlockShift = BeatShift + BeatIdxBits;

  // The block compare is split at bit 37 over two stages.
  localparam int unsigned SplitBit = 37;
  localparam int unsigned HighBits = PosBits - SplitBit;
  localparam int unsigned MidBits = SplitBit - BlockShift;

  typedef logic [HighBits-1:0] high_t;
  typedef logic [MidBits-1:0] mid_t;

  // FETCH POSITION
  pos_t fetch_q;  // next needed byte, 8-byte aligned
  logic active_q;
  pos_t next_fetch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q  <= '0;
      active_q <= 1'b0;
    end else if (clear_i) begin
      fetch_q  <= '0;
      active_q <= 1'b0;
    end else if (start_i) begin
      fetch_q  <= start_addr_i;
      active_q <= 1'b1;
    end else if (issue_i) begin
      fetch_q <= next_fetch;
    end
  end

  // STAGE A: PIECEWISE COMPARE
  logic a_valid_q;
  logic a_high_gt_q;
  logic a_high_eq_q;
  logic a_mid_gt_q;
  logic a_mid_eq_q;
  logic a_low_gt_q;
  beat_idx_t a_end_beat_q;  // beat of the last justified byte within its block
  mid_t a_mid_inc_q;
  logic a_mid_carry_q;
  logic [PosBits-1:BeatShift] a_fetch_q;

  high_t limit_high;
  high_t fetch_high;
  mid_t limit_mid;
  mid_t fetch_mid;

  assign limit_high = limit_i[PosBits-1:SplitBit];
  assign fetch_high = fetch_q[PosBits-1:SplitBit];
  assign limit_mid  = limit_i[SplitBit-1:BlockShift];
  assign fetch_mid  = fetch_q[SplitBit-1:BlockShift];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= active_q && !issue_i && !start_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    a_high_gt_q <= limit_high > fetch_high;
    a_high_eq_q <= limit_high == fetch_high;
    a_mid_gt_q <= limit_mid > fetch_mid;
    a_mid_eq_q <= limit_mid == fetch_mid;
    a_low_gt_q <= limit_i[BlockShift-1:0] > fetch_q[BlockShift-1:0];
    a_end_beat_q <= limit_i[BlockShift-1:BeatShift] - beat_idx_t'(limit_i[BeatShift-1:0] == '0);
    {a_mid_carry_q, a_mid_inc_q} <= {1'b0, fetch_mid} + 1'b1;
    a_fetch_q <= fetch_q[PosBits-1:BeatShift];
  end

  // STAGE B: BURST SHAPE
  logic      upper_gt;
  logic      upper_eq;
  logic      needed;
  beat_idx_t first_beat;
  beat_idx_t last_beat;
  high_t     high_inc;

  assign upper_gt   = a_high_gt_q || (a_high_eq_q && a_mid_gt_q);
  assign upper_eq   = a_high_eq_q && a_mid_eq_q;
  assign needed     = upper_gt || (upper_eq && a_low_gt_q);
  assign first_beat = a_fetch_q[BlockShift-1:BeatShift];
  assign last_beat  = upper_gt ? '1 : a_end_beat_q;
  assign high_inc   = a_fetch_q[PosBits-1:SplitBit] + high_t'(a_mid_carry_q);

  logic      b_valid_q;
  logic      b_full_q;
  addr_t     b_addr_q;
  beat_idx_t b_len_q;
  pos_t      b_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q && needed && !issue_i && !start_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    b_full_q <= upper_gt;
    b_addr_q <= {a_fetch_q[AddrBits-1:BeatShift], BeatShift'(0)};
    b_len_q  <= last_beat - first_beat;
    if (last_beat == '1) begin
      b_next_q <= {high_inc, a_mid_inc_q, BlockShift'(0)};
    end else begin
      b_next_q <= {a_fetch_q[PosBits-1:BlockShift], last_beat + 1'b1, BeatShift'(0)};
    end
  end

  assign next_fetch   = b_next_q;
  assign cand_valid_o = b_valid_q;
  assign cand_full_o  = b_full_q;
  assign cand_addr_o  = b_addr_q;
  assign cand_len_o   = b_len_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_issue_valid;
    @(posedge clk_i) disable iff (!rst_ni) issue_i |-> cand_valid_o;
  endproperty
  assert property (p_issue_valid);

  property p_in_block;
    @(posedge clk_i) disable iff (!rst_ni)
      cand_valid_o |-> (5'(cand_addr_o[BlockShift-1:BeatShift]) + 5'(cand_len_o) < 5'(BeatsPerSlot));
  endproperty
  assert property (p_in_block);

  property p_word_aligned;
    @(posedge clk_i) disable iff (!rst_ni) active_q |-> fetch_q[WordShift-1:0] == '0;
  endproperty
  assert property (p_word_aligned);
`endif

endmodule
