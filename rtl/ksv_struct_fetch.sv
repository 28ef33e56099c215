// Read issue of the six structure streams: limits, burst choice and the AR channel.
module ksv_struct_fetch
  import ksv_pkg::*;
  import ksv_struct_pkg::*;
#(
    parameter  int unsigned NumSlots = 16,
    parameter  int unsigned BeatBits = AxiDataBits,
    localparam int unsigned SlotBits = $clog2(NumSlots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic enable_i,

    input row_t                    rows_i,       // rows still to be served
    input addr_t [NumMatrices-1:0] ptr_base_i,
    input addr_t [NumMatrices-1:0] entry_base_i,

    input logic                    limit_valid_i,
    input logic                    limit_start_i,
    input word_t [NumMatrices-1:0] limit_i,        // entry index past the last justified entry
    input logic  [NumMatrices-1:0] limit_grow_i,   // the limit moves for these matrices
    input logic                    open_done_i,
    input logic                    open_busy_i,
    input logic                    open_slack_i,   // the opener can use pointers far ahead
    input logic                    entries_done_i, // no row below the kill row needs an entry

    // Slot admission of the opener
    output logic [NumMatrices-1:0] entry_live_o,  // entry stream holds a slot or a reserve
    output logic [     SlotBits:0] slot_spare_o,  // free slots beyond the reserve
    input  logic [     SlotBits:0] admit_wait_i,  // slots the stalled opener waits for

    input  logic                       slot_free_valid_i,
    input  logic      [  SlotBits-1:0] slot_free_i,
    input  logic      [    SlotBits:0] slot_free_count_i,
    input  logic      [NumStreams-1:0] stream_room_i,
    input  logic      [NumStreams-1:0] stream_none_i,
    input  logic      [NumStreams-1:0] stream_deep_i,
    output logic                       issue_o,
    output stream_t                    issue_stream_o,
    output beat_idx_t                  issue_len_o,

    output axi_ar_t ar_o,
    output logic    ar_valid_o,
    input  logic    ar_ready_i
);

  localparam int unsigned BeatShift = beat_shift(BeatBits);
  localparam int unsigned BlockShift = BeatShift + BeatIdxBits;
  localparam logic [2:0] ArSizeBeat = 3'(BeatShift);
  localparam int unsigned HalfBits = AddrBits / 2;
  localparam int unsigned PosHighBits = PosBits - HalfBits;

  typedef logic [HalfBits-1:0] half_t;
  typedef logic [HalfBits:0] half_carry_t;
  typedef logic [PosHighBits-1:0] pos_high_t;

  // POINTER LIMITS
  // Pointers 0 to rows are needed, or none at all when no row is left.
  logic                              p1_zero_q;
  logic        [          RowBits:0] p1_count_q;
  logic        [    NumMatrices-1:0] p2_zero_q;
  half_carry_t [    NumMatrices-1:0] p2_low_q;
  pos_high_t   [    NumMatrices-1:0] p2_high_q;
  pos_t        [    NumMatrices-1:0] p3_limit_q;
  logic        [RowBits+WordShift:0] p1_bytes;

  assign p1_bytes = {p1_count_q, WordShift'(0)};

  always_ff @(posedge clk_i) begin
    p1_zero_q  <= (rows_i == '0);
    p1_count_q <= {1'b0, rows_i} + 1'b1;
    for (int m = 0; m < NumMatrices; m++) begin
      p2_zero_q[m] <= p1_zero_q;
      p2_low_q[m] <= {1'b0, ptr_base_i[m][HalfBits-1:0]} + {1'b0, p1_bytes[HalfBits-1:0]};
      p2_high_q[m] <= pos_high_t'(ptr_base_i[m][AddrBits-1:HalfBits])
                      + pos_high_t'(p1_bytes[RowBits+WordShift:HalfBits]);
      if (p2_zero_q[m]) begin
        p3_limit_q[m] <= pos_t'(ptr_base_i[m]);
      end else begin
        p3_limit_q[m] <= {
          p2_high_q[m] + pos_high_t'(p2_low_q[m][HalfBits]), p2_low_q[m][HalfBits-1:0]
        };
      end
    end
  end

  // ENTRY LIMITS
  logic                          e1_valid_q;
  logic                          e1_start_q;
  half_carry_t [NumMatrices-1:0] e1_low_q;
  pos_high_t   [NumMatrices-1:0] e1_high_q;
  logic                          e2_start_q;
  pos_t        [NumMatrices-1:0] e2_limit_q;
  pos_t        [NumMatrices-1:0] limit_bytes;

  always_comb begin
    for (int m = 0; m < NumMatrices; m++) begin
      limit_bytes[m] = pos_t'(limit_i[m]) << WordShift;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e1_start_q <= 1'b0;
      e2_start_q <= 1'b0;
    end else if (clear_i) begin
      e1_valid_q <= 1'b0;
      e1_start_q <= 1'b0;
      e2_start_q <= 1'b0;
    end else begin
      e1_valid_q <= limit_valid_i;
      e1_start_q <= limit_valid_i && limit_start_i;
      e2_start_q <= e1_valid_q && e1_start_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < NumMatrices; m++) begin
      if (limit_valid_i) begin
        e1_low_q[m] <= {1'b0, entry_base_i[m][HalfBits-1:0]} + {1'b0, limit_bytes[m][HalfBits-1:0]};
        e1_high_q[m] <= pos_high_t'(entry_base_i[m][AddrBits-1:HalfBits])
                        + limit_bytes[m][PosBits-1:HalfBits];
      end
      if (e1_valid_q) begin
        e2_limit_q[m] <= {
          e1_high_q[m] + pos_high_t'(e1_low_q[m][HalfBits]), e1_low_q[m][HalfBits-1:0]
        };
      end
    end
  end

  // STREAMS
  logic                       ptr_started_q;
  logic                       ptr_start;
  logic      [NumStreams-1:0] cand_valid;
  logic      [NumStreams-1:0] cand_full;
  addr_t     [NumStreams-1:0] cand_addr;
  beat_idx_t [NumStreams-1:0] cand_len;
  logic      [NumStreams-1:0] stream_issue;

  assign ptr_start = enable_i && !ptr_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_started_q <= 1'b0;
    end else if (clear_i) begin
      ptr_started_q <= 1'b0;
    end else if (ptr_start) begin
      ptr_started_q <= 1'b1;
    end
  end

  for (genvar s = 0; s < NumStreams; s++) begin : gen_stream
    logic start;
    pos_t start_addr;
    pos_t limit;

    if (s < EntryStream0) begin : gen_ptr
      assign start      = ptr_start;
      assign start_addr = pos_t'(ptr_base_i[s]);
      assign limit      = p3_limit_q[s];
    end else begin : gen_entry
      assign start      = e2_start_q;
      assign start_addr = e2_limit_q[s-EntryStream0];
      assign limit      = e2_limit_q[s-EntryStream0];
    end

    ksv_struct_stream #(
        .BeatBits(BeatBits)
    ) u_stream (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .start_i     (start),
        .start_addr_i(start_addr),
        .limit_i     (limit),
        .issue_i     (stream_issue[s]),
        .cand_valid_o(cand_valid[s]),
        .cand_full_o (cand_full[s]),
        .cand_addr_o (cand_addr[s]),
        .cand_len_o  (cand_len[s])
    );
  end

  // BURST CHOICE
  // An entry stream sends a burst short of its block end only when it holds
  // nothing and the opener has paused, or when no further pointer can come.
  // Bursts trimmed at every new row would spend a 1 KiB slot on a few entries.
  logic    [      NumStreams-1:0] eligible;
  logic    [      NumStreams-1:0] request;
  logic    [      NumStreams-1:0] grant;
  logic                           grant_valid;
  logic                           ar_in_ready;
  stream_t                        grant_stream;

  // RESERVE
  // A stream that holds no slot but has data to fetch is hungry, and one free
  // slot is kept for each hungry stream. The caps add up to more than the
  // slots, and without the reserve the buffer could fill while the emitter
  // waits on a stream without a slot. A stream with nothing to fetch needs no
  // reserve, because the opener admits a row that gives it data only while a
  // slot is spare. The candidate lags a limit move, so a recent move counts as
  // data.
  logic    [NeedSettleCycles-1:0] grow_q       [NumMatrices];
  logic    [      NumStreams-1:0] hungry;
  logic    [          SlotBits:0] hungry_count;
  logic    [          SlotBits:0] spare_needed [ NumStreams];
  logic    [          SlotBits:0] admit_wait_q;

  // The opener's wait is only advice to the other streams, so it is registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_wait_q <= '0;
    end else begin
      admit_wait_q <= admit_wait_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < NumMatrices; m++) begin
        grow_q[m] <= '0;
      end
    end else if (clear_i) begin
      for (int m = 0; m < NumMatrices; m++) begin
        grow_q[m] <= '0;
      end
    end else begin
      for (int m = 0; m < NumMatrices; m++) begin
        grow_q[m] <= {grow_q[m][NeedSettleCycles-2:0], limit_valid_i && limit_grow_i[m]};
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      hungry[s] = stream_none_i[s] && cand_valid[s];
      if (s >= EntryStream0) begin
        hungry[s] = stream_none_i[s] && (cand_valid[s] || (grow_q[s-EntryStream0] != '0));
      end
    end
  end

  assign hungry_count = ($bits(hungry_count))'($countones(hungry));
  assign slot_spare_o = slot_free_count_i - hungry_count;

  always_comb begin
    for (int m = 0; m < NumMatrices; m++) begin
      entry_live_o[m] = !stream_none_i[EntryStream0+m] || hungry[EntryStream0+m];
    end
  end

  // A hungry stream may use its own reserve. Every other stream also leaves
  // the slots that a stalled opener waits for.
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      if (hungry[s]) begin
        spare_needed[s] = hungry_count - 1'b1;
      end else begin
        spare_needed[s] = hungry_count + admit_wait_q;
      end
      eligible[s] = cand_valid[s] && stream_room_i[s] && (slot_free_count_i > spare_needed[s]);
      // Pointers past the base cap help only while the opener is not held by its queues
      if (s < EntryStream0 && stream_deep_i[s] && !open_slack_i) begin
        eligible[s] = 1'b0;
      end
      if (s >= EntryStream0) begin
        eligible[s] = eligible[s] && !entries_done_i
                      && (cand_full[s] || open_done_i || (stream_none_i[s] && !open_busy_i));
      end
    end
  end

  assign request = (enable_i && slot_free_valid_i && ar_in_ready) ? eligible : '0;

  ksv_rr_arb #(
      .N(NumStreams)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (request),
      .accept_i(1'b1),
      .gnt_o   (grant),
      .valid_o (grant_valid)
  );

  always_comb begin
    grant_stream = '0;
    for (int s = 0; s < NumStreams; s++) begin
      if (grant[s]) begin
        grant_stream = stream_t'(s);
      end
    end
  end

  assign stream_issue   = grant_valid ? grant : '0;
  assign issue_o        = grant_valid;
  assign issue_stream_o = grant_stream;
  assign issue_len_o    = cand_len[grant_stream];

  // AR CHANNEL
  axi_ar_t ar_next;

  always_comb begin
    ar_next       = '0;
    ar_next.id    = AxiIdBits'(slot_free_i);
    ar_next.addr  = cand_addr[grant_stream];
    ar_next.len   = 8'(cand_len[grant_stream]);
    ar_next.size  = ArSizeBeat;
    ar_next.burst = AxiBurstIncr;
    ar_next.cache = ArCache;
    ar_next.prot  = 3'b000;
  end

  ksv_reg_slice #(
      .T(axi_ar_t)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_i       (ar_next),
      .in_valid_i (grant_valid),
      .in_ready_o (ar_in_ready),
      .out_o      (ar_o),
      .out_valid_o(ar_valid_o),
      .out_ready_i(ar_ready_i)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every hungry stream can always get a slot, which keeps the streams live
  property p_reserve_kept;
    @(posedge clk_i) disable iff (!rst_ni) slot_free_count_i >= hungry_count;
  endproperty
  assert property (p_reserve_kept);

  property p_issue_has_slot;
    @(posedge clk_i) disable iff (!rst_ni) issue_o |-> slot_free_valid_i && ar_in_ready;
  endproperty
  assert property (p_issue_has_slot);

  property p_ar_stable;
    @(posedge clk_i) disable iff (!rst_ni) ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
        ar_o
    );
  endproperty
  assert property (p_ar_stable);

  property p_ar_in_block;
    @(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o |-> (9'(ar_o.addr[BlockShift-1:BeatShift]) + 9'(ar_o.len) < 9'(BeatsPerSlot));
  endproperty
  assert property (p_ar_in_block);

  property p_ar_shape;
    @(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o |-> ar_o.size == ArSizeBeat && ar_o.burst == AxiBurstIncr
                     && ar_o.addr[BeatShift-1:0] == '0 && 32'(ar_o.id) < NumSlots;
  endproperty
  assert property (p_ar_shape);
`endif

endmodule
