// Burst walk checker: the bursts of every command cover each segment once, in order, inside 1 KiB blocks.
module ksv_fv_bursts_check
  import ksv_ntt_pkg::*;
#(
  parameter  int unsigned Held    = 3,  // commands the unit can hold
  parameter  int unsigned Bound   = 2,
  localparam int unsigned HeldBits = $clog2(Held + 1),
  localparam int unsigned AgeBits = $clog2(Bound + 2)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,

  input logic              accept_i,
  input ksv_ntt_xfer_cmd_t cmd_i,

  input ksv_ntt_xfer_cmd_t       burst_cmd_i,
  input addr_t                   burst_addr_i,
  input logic                    burst_over_i,
  input logic              [3:0] burst_len_i,
  input count_t                  burst_seg_i,
  input count_t                  burst_beat_i,
  input vector_t                 burst_vector_i,
  input logic                    burst_last_i,
  input logic                    burst_valid_i,
  input logic                    burst_ready_i,

  input logic idle_i
);

  localparam int unsigned BeatShift = $clog2(AxiDataBits / 8);
  localparam int unsigned BlockShift = $clog2(BurstBoundary);

  // SHADOW STATE
  // Commands accepted and not yet walked to their last burst, oldest first,
  // and the position of the walk in the oldest: segment, beat and the
  // segment's start address with its carry past 2^64.
  ksv_ntt_xfer_cmd_t                held_q [Held];
  logic              [HeldBits-1:0] count_q;
  count_t                           seg_q;
  count_t                           beat_q;
  addr_t                            base_q;
  logic                             base_over_q;
  vector_t                          vector_q;
  logic              [ AgeBits-1:0] age_q;
  logic                             stall_q;  // a burst was offered and not taken

  ksv_ntt_xfer_cmd_t               head;
  logic                            fire;
  logic                            pop;
  logic                            seg_done;
  count_t                          seg_beats;
  count_t                          beats;
  count_t                          room;
  count_t                          expect_beats;
  logic              [AddrBits:0]  expect_addr;
  logic              [AddrBits:0]  next_base;
  logic                            burst_ok;
  logic                            owned_ok;
  logic                            idle_ok;
  logic                            fits_ok;
  logic                            age_ok;
  logic                            held_ok;

  assign head         = held_q[0];
  assign fire         = burst_valid_i && burst_ready_i;
  assign seg_beats    = count_t'(1) << (head.seg_log - 1'b1);
  assign beats        = count_t'(burst_len_i) + 1'b1;
  assign expect_addr  = {1'b0, base_q} + ((AddrBits + 1)'(beat_q) << BeatShift);
  assign room         = count_t'(BurstMaxBeats)
                      - count_t'(expect_addr[BlockShift-1:BeatShift]);
  assign expect_beats = (seg_beats - beat_q < room) ? seg_beats - beat_q : room;
  assign seg_done     = (beat_q + beats == seg_beats);
  assign pop          = fire && seg_done && (seg_q == head.num_segs - 1'b1);
  assign next_base    = {1'b0, base_q} + {1'b0, head.seg_stride};

  // A burst is the next piece of the oldest command: its own fields, the
  // segment and beat the walk has reached, the address of that beat, and
  // as many beats as fit before the segment end or the next 1 KiB boundary.
  assign burst_ok = burst_cmd_i == head && burst_seg_i == seg_q && burst_beat_i == beat_q &&
                    burst_addr_i == expect_addr[AddrBits-1:0] &&
                    burst_over_i == (base_over_q || expect_addr[AddrBits]) &&
                    burst_vector_i == vector_q && beats == expect_beats &&
                    32'(burst_addr_i[BlockShift-1:BeatShift]) + 32'(burst_len_i) < BurstMaxBeats &&
                    burst_last_i == (seg_done && seg_q == head.num_segs - 1'b1);
  assign owned_ok = !burst_valid_i || count_q != '0;
  assign idle_ok  = idle_i == (count_q == '0);
  assign fits_ok  = !accept_i || 32'(count_q) < Held || pop;
  assign age_ok   = 32'(age_q) <= Bound;
  assign held_ok  = !stall_q || burst_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      age_q   <= '0;
      stall_q <= 1'b0;
    end else if (clear_i) begin
      count_q <= '0;
      age_q   <= '0;
      stall_q <= 1'b0;
    end else begin
      count_q <= count_q + HeldBits'(accept_i) - HeldBits'(pop);
      stall_q <= burst_valid_i && !burst_ready_i;
      if (count_q == '0 || burst_valid_i) begin
        age_q <= '0;
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // The walk restarts on every new oldest command, from a push into an
  // empty list or from the pop of the one before.
  always_ff @(posedge clk_i) begin
    if (pop) begin
      for (int i = 0; i < Held - 1; i++) begin
        held_q[i] <= held_q[i+1];
      end
    end
    if (accept_i) begin
      for (int i = 0; i < Held; i++) begin
        if (i == int'(count_q) - int'(pop)) begin
          held_q[i] <= cmd_i;
        end
      end
    end

    if (clear_i || count_q == '0 || pop) begin
      seg_q       <= '0;
      beat_q      <= '0;
      base_q      <= (pop && count_q > 1) ? held_q[1].seg_addr : cmd_i.seg_addr;
      base_over_q <= (pop && count_q > 1) ? held_q[1].addr_carry : cmd_i.addr_carry;
      vector_q    <= (pop && count_q > 1) ? held_q[1].vector : cmd_i.vector;
    end else if (fire && seg_done) begin
      seg_q       <= seg_q + 1'b1;
      beat_q      <= '0;
      base_q      <= next_base[AddrBits-1:0];
      base_over_q <= base_over_q || next_base[AddrBits];
      vector_q    <= vector_q + vector_t'(head.per_vector);
    end else if (fire) begin
      beat_q <= beat_q + beats;
    end
  end

  // CHECKS
  // Each check is written twice: as an immediate assertion for the Yosys
  // front end, and as a concurrent property for Verilator.
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni && !clear_i) begin
      assert (!burst_valid_i || count_q == '0 || burst_ok);
      assert (owned_ok);
      assert (idle_ok);
      assert (fits_ok);
      assert (age_ok);
      assert (held_ok);
    end
  end
`else
  property p_burst_in_order;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) burst_valid_i && count_q != '0 |-> burst_ok;
  endproperty
  assert property (p_burst_in_order);

  property p_burst_owned;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) owned_ok;
  endproperty
  assert property (p_burst_owned);

  property p_idle_empty;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) idle_ok;
  endproperty
  assert property (p_idle_empty);

  property p_accept_fits;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) fits_ok;
  endproperty
  assert property (p_accept_fits);

  property p_burst_progress;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) age_ok;
  endproperty
  assert property (p_burst_progress);

  property p_burst_held;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) held_ok;
  endproperty
  assert property (p_burst_held);
`endif

endmodule
