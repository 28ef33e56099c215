// Segment and burst walk of one transfer command, one burst per cycle, for the load and the store.
module ksv_ntt_load_bursts
  import ksv_ntt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  ksv_ntt_xfer_cmd_t cmd_i,
    input  logic              cmd_valid_i,
    output logic              cmd_ready_o,

    output ksv_ntt_xfer_cmd_t       burst_cmd_o,
    output addr_t                   burst_addr_o,
    output logic                    burst_over_o,    // the burst lies at or above 2^64
    output logic              [3:0] burst_len_o,     // beats - 1
    output count_t                  burst_seg_o,     // segment index
    output count_t                  burst_beat_o,    // first beat inside the segment
    output vector_t                 burst_vector_o,
    output logic                    burst_last_o,    // last burst of the command
    output logic                    burst_valid_o,
    input  logic                    burst_ready_i,

    output logic idle_o
);

  localparam int unsigned HalfBits = AddrBits / 2;
  localparam int unsigned BeatShift = $clog2(AxiDataBits / 8);
  localparam int unsigned BlockShift = $clog2(BurstBoundary);
  localparam int unsigned BlockBeatBits = BlockShift - BeatShift;
  localparam int unsigned BlockBits = AddrBits - BlockShift;

  typedef logic [HalfBits-1:0] half_t;
  typedef logic [BlockBeatBits:0] room_t;

  // COMMAND REGISTER
  ksv_ntt_xfer_cmd_t cmd_q;
  logic              cmd_valid_q;
  logic              gen_load;

  assign cmd_ready_o = !cmd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else if (clear_i) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      cmd_valid_q <= 1'b1;
    end else if (gen_load) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      cmd_q <= cmd_i;
    end
  end

  // SEGMENT ADDRESSES
  // The high half of a segment address is added one segment after its low half, so every
  // step is a 32-bit add. The segment on the output pairs the high half with the low half
  // of the step before.
  ksv_ntt_xfer_cmd_t              gen_cmd_q;
  logic                           gen_valid_q;
  half_t                          gen_low_q;  // low half of the segment after the output one
  logic                           gen_carry_q;  // its carry into the high half
  half_t                          seg_low_q;
  logic              [HalfBits:0] seg_high_q;  // with the carry past 2^64 in the top bit
  count_t                         seg_index_q;
  count_t                         segs_left_q;  // segments after the output one
  vector_t                        seg_vector_q;
  logic                           gen_take;
  logic              [HalfBits:0] first_low;
  logic              [HalfBits:0] step_low;
  logic              [HalfBits:0] step_high;

  assign first_low = {1'b0, cmd_q.seg_addr[HalfBits-1:0]} + {1'b0, cmd_q.seg_stride[HalfBits-1:0]};
  assign step_low = {1'b0, gen_low_q} + {1'b0, gen_cmd_q.seg_stride[HalfBits-1:0]};
  assign step_high = {1'b0, seg_high_q[HalfBits-1:0]}
                     + {1'b0, gen_cmd_q.seg_stride[AddrBits-1:HalfBits]} + (HalfBits + 1)'(gen_carry_q);

  assign gen_load = cmd_valid_q && (!gen_valid_q || (gen_take && (segs_left_q == '0)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_valid_q <= 1'b0;
    end else if (clear_i) begin
      gen_valid_q <= 1'b0;
    end else if (gen_load) begin
      gen_valid_q <= 1'b1;
    end else if (gen_take && (segs_left_q == '0)) begin
      gen_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_load) begin
      gen_cmd_q                <= cmd_q;
      {gen_carry_q, gen_low_q} <= first_low;
      seg_low_q                <= cmd_q.seg_addr[HalfBits-1:0];
      seg_high_q               <= {cmd_q.addr_carry, cmd_q.seg_addr[AddrBits-1:HalfBits]};
      seg_index_q              <= '0;
      segs_left_q              <= cmd_q.num_segs - 1'b1;
      seg_vector_q             <= cmd_q.vector;
    end else if (gen_take) begin
      {gen_carry_q, gen_low_q} <= step_low;
      seg_low_q <= gen_low_q;
      seg_high_q <= {seg_high_q[HalfBits] | step_high[HalfBits], step_high[HalfBits-1:0]};
      seg_index_q <= seg_index_q + 1'b1;
      segs_left_q <= segs_left_q - 1'b1;
      seg_vector_q <= seg_vector_q + vector_t'(gen_cmd_q.per_vector);
    end
  end

  // BURST SPLIT
  // A burst runs to the end of its segment or of its 1 KiB block, whichever comes first.
  // It never crosses the block, so it lies below 2^64 exactly when its first byte does.
  ksv_ntt_xfer_cmd_t               spl_cmd_q;
  logic                            spl_valid_q;
  addr_t                           spl_addr_q;
  logic                            spl_over_q;
  count_t                          spl_left_q;  // beats of the segment still to issue
  count_t                          spl_beat_q;
  count_t                          spl_seg_q;
  vector_t                         spl_vector_q;
  logic                            spl_seg_last_q;
  logic                            spl_load;
  logic                            burst_fire;
  room_t                           block_room;
  logic                            seg_end;
  room_t                           beats;
  logic              [BlockBits:0] next_block;

  assign block_room = room_t'(BurstMaxBeats) - room_t'(spl_addr_q[BlockShift-1:BeatShift]);
  assign seg_end    = (spl_left_q <= count_t'(block_room));
  assign beats      = seg_end ? room_t'(spl_left_q) : block_room;
  assign next_block = {1'b0, spl_addr_q[AddrBits-1:BlockShift]} + 1'b1;

  assign burst_fire = spl_valid_q && burst_ready_i;
  assign spl_load   = gen_valid_q && (!spl_valid_q || (burst_fire && seg_end));
  assign gen_take   = spl_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spl_valid_q <= 1'b0;
    end else if (clear_i) begin
      spl_valid_q <= 1'b0;
    end else if (spl_load) begin
      spl_valid_q <= 1'b1;
    end else if (burst_fire && seg_end) begin
      spl_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (spl_load) begin
      spl_cmd_q      <= gen_cmd_q;
      spl_addr_q     <= {seg_high_q[HalfBits-1:0], seg_low_q};
      spl_over_q     <= seg_high_q[HalfBits];
      spl_left_q     <= count_t'(1) << (gen_cmd_q.seg_log - 1'b1);
      spl_beat_q     <= '0;
      spl_seg_q      <= seg_index_q;
      spl_vector_q   <= seg_vector_q;
      spl_seg_last_q <= (segs_left_q == '0);
    end else if (burst_fire) begin
      spl_addr_q <= {next_block[BlockBits-1:0], BlockShift'(0)};
      spl_over_q <= spl_over_q | next_block[BlockBits];
      spl_left_q <= spl_left_q - count_t'(beats);
      spl_beat_q <= spl_beat_q + count_t'(beats);
    end
  end

  // OUTPUT
  assign burst_cmd_o    = spl_cmd_q;
  assign burst_addr_o   = spl_addr_q;
  assign burst_over_o   = spl_over_q;
  assign burst_len_o    = 4'(beats - 1'b1);
  assign burst_seg_o    = spl_seg_q;
  assign burst_beat_o   = spl_beat_q;
  assign burst_vector_o = spl_vector_q;
  assign burst_last_o   = spl_seg_last_q && seg_end;
  assign burst_valid_o  = spl_valid_q;

  assign idle_o = !cmd_valid_q && !gen_valid_q && !spl_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_cmd_shape;
    @(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && cmd_ready_o |-> cmd_i.num_segs != '0 && cmd_i.seg_log != '0
                                   && cmd_i.seg_addr[BeatShift-1:0] == '0
                                   && cmd_i.seg_stride[BeatShift-1:0] == '0;
  endproperty
  assert property (p_cmd_shape);

  property p_burst_in_block;
    @(posedge clk_i) disable iff (!rst_ni)
      spl_valid_q |-> (room_t'(spl_addr_q[BlockShift-1:BeatShift]) + room_t'(burst_len_o)
                       < room_t'(BurstMaxBeats)) && spl_addr_q[BeatShift-1:0] == '0;
  endproperty
  assert property (p_burst_in_block);

  property p_left_nonzero;
    @(posedge clk_i) disable iff (!rst_ni) spl_valid_q |-> spl_left_q != '0;
  endproperty
  assert property (p_left_nonzero);

  property p_burst_stable;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
      burst_valid_o && !burst_ready_i |=> burst_valid_o && $stable(
        burst_addr_o
    ) && $stable(
        burst_len_o
    ) && $stable(
        burst_seg_o
    );
  endproperty
  assert property (p_burst_stable);
`endif

endmodule
