// Landing buffer of the structure streams: slots of 1 KiB, reserved at issue.
module ksv_struct_land
  import ksv_pkg::*;
  import ksv_struct_pkg::*;
#(
    parameter  int unsigned NumSlots     = 16,
    parameter  int unsigned BeatBits     = AxiDataBits,
    parameter  type         land_beat_t  = port_beat_t,
    parameter  type         r_t          = axi_r_t,
    localparam int unsigned SlotBits     = $clog2(NumSlots),
    localparam int unsigned LandAddrBits = SlotBits + BeatIdxBits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic flush_i,  // drop every beat as it is read

    // Reservation at issue
    output logic                       free_valid_o,
    output logic      [  SlotBits-1:0] free_slot_o,
    output logic      [    SlotBits:0] free_count_o,
    output logic      [NumStreams-1:0] stream_room_o,
    output logic      [NumStreams-1:0] stream_none_o,
    output logic      [NumStreams-1:0] stream_deep_o,
    input  logic                       issue_i,
    input  stream_t                    issue_stream_i,
    input  beat_idx_t                  issue_len_i,

    // R channel
    input r_t   r_i,
    input logic r_valid_i,

    // Beats in stream order
    output land_beat_t [NumStreams-1:0] beat_o,
    output logic       [NumStreams-1:0] beat_valid_o,
    input  logic       [NumStreams-1:0] beat_pop_i,

    output logic busy_o  // a slot is reserved or a beat is held
);

  localparam int unsigned BeatFifoDepth = 2;
  localparam int unsigned RecvBits = BeatIdxBits + 1;
  localparam int unsigned PtrStreamCap = ptr_stream_cap(NumSlots);
  localparam int unsigned PtrBaseCap = ptr_base_cap(NumSlots);
  localparam int unsigned LandBanks = BeatBits / WordBits;  // one bank per word lane

  typedef logic [RecvBits-1:0] recv_t;
  typedef logic [SlotBits-1:0] slot_t;

  typedef struct packed {
    slot_t     slot;
    beat_idx_t len;
  } slot_ref_t;

  // SLOT STATE
  logic      [NumSlots-1:0] free_q;
  logic      [NumSlots-1:0] take_mask;
  logic      [NumSlots-1:0] give_mask;
  recv_t                    recv_q    [NumSlots];
  beat_idx_t                len_q     [NumSlots];
  slot_t                    r_slot;
  logic                     r_write;

  always_comb begin
    free_valid_o = 1'b0;
    free_slot_o  = '0;
    for (int i = NumSlots - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        free_valid_o = 1'b1;
        free_slot_o  = slot_t'(i);
      end
    end
  end

  assign free_count_o = ($bits(free_count_o))'($countones(free_q));
  assign take_mask    = issue_i ? (NumSlots'(1) << free_slot_o) : '0;

  // R beats are registered before they reach the slot counters and the RAM
  r_t   r_q;
  logic r_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      r_q <= r_i;
    end
  end

  assign r_slot  = r_q.id[SlotBits-1:0];
  assign r_write = r_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else if (clear_i) begin
      free_q <= '1;
    end else begin
      free_q <= (free_q & ~take_mask) | give_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumSlots; i++) begin
        recv_q[i] <= '0;
        len_q[i]  <= '0;
      end
    end else begin
      for (int i = 0; i < NumSlots; i++) begin
        if (take_mask[i]) begin
          recv_q[i] <= '0;
          len_q[i]  <= issue_len_i;
        end else if (r_write && r_slot == slot_t'(i)) begin
          recv_q[i] <= recv_q[i] + 1'b1;
        end
      end
    end
  end

  // LANDING RAM
  logic                          rd_en;
  logic       [LandAddrBits-1:0] rd_addr;
  logic       [LandAddrBits-1:0] wr_addr;
  land_beat_t                    rd_beat;

  assign wr_addr = {r_slot, recv_q[r_slot][BeatIdxBits-1:0]};

  for (genvar b = 0; b < LandBanks; b++) begin : gen_bank
    ksv_ram_1r1w #(
        .Depth(NumSlots * BeatsPerSlot),
        .Width(WordBits)
    ) u_bank (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (r_write),
        .wr_addr_i(wr_addr),
        .wr_data_i(r_q.data[b*WordBits+:WordBits]),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_beat.data[b*WordBits+:WordBits])
    );
  end

  ksv_ram_1r1w #(
      .Depth(NumSlots * BeatsPerSlot),
      .Width(2)
  ) u_resp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (r_write),
      .wr_addr_i(wr_addr),
      .wr_data_i(r_q.resp),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_beat.resp)
  );

  // STREAM READERS
  slot_ref_t   [             NumStreams-1:0] head;
  logic        [             NumStreams-1:0] head_valid;
  logic        [             NumStreams-1:0] head_pop;
  beat_idx_t                                 beat_idx_q [NumStreams];
  logic        [             NumStreams-1:0] inflight_q;
  logic        [             NumStreams-1:0] rd_req;
  logic        [             NumStreams-1:0] rd_gnt;
  logic                                      rd_any;
  logic        [             NumStreams-1:0] slot_none;
  logic        [             NumStreams-1:0] beat_held;
  logic        [             NumStreams-1:0] beat_room;
  logic        [             NumStreams-1:0] slot_room;
  int unsigned                               owned_count[NumStreams];
  logic        [$clog2(BeatFifoDepth+1)-1:0] beat_count [NumStreams];

  for (genvar s = 0; s < NumStreams; s++) begin : gen_reader
    // The slot FIFO is one power of two deep and the cap is applied to its count
    localparam int unsigned Cap = (s < EntryStream0) ? PtrStreamCap : EntryStreamCap;
    localparam int unsigned FifoDepth = 1 << $clog2(Cap);

    logic      [$clog2(FifoDepth+1)-1:0] slot_count;
    slot_ref_t                           push_ref;
    logic                                push;

    assign push          = issue_i && (issue_stream_i == stream_t'(s));
    assign push_ref.slot = free_slot_o;
    assign push_ref.len  = issue_len_i;

    ksv_fifo #(
        .T    (slot_ref_t),
        .Depth(FifoDepth)
    ) u_slots (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_i       (push_ref),
        .in_valid_i (push),
        .in_ready_o (slot_room[s]),
        .out_o      (head[s]),
        .out_valid_o(head_valid[s]),
        .out_ready_i(head_pop[s]),
        .count_o    (slot_count)
    );

    assign slot_none[s] = (slot_count == '0);
    assign owned_count[s] = 32'(slot_count);
    assign stream_room_o[s] = (32'(slot_count) < Cap);
    assign stream_deep_o[s] = (32'(slot_count) >= PtrBaseCap);

    // A beat is read once it has landed and the stream has room for it
    assign rd_req[s] = head_valid[s]
                       && (recv_q[head[s].slot] > recv_t'(beat_idx_q[s]))
                       && (32'(beat_count[s]) + 32'(inflight_q[s]) < BeatFifoDepth);

    assign head_pop[s] = rd_gnt[s] && (beat_idx_q[s] == head[s].len);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat_idx_q[s] <= '0;
        inflight_q[s] <= 1'b0;
      end else if (clear_i) begin
        beat_idx_q[s] <= '0;
        inflight_q[s] <= 1'b0;
      end else begin
        inflight_q[s] <= rd_gnt[s];
        if (head_pop[s]) begin
          beat_idx_q[s] <= '0;
        end else if (rd_gnt[s]) begin
          beat_idx_q[s] <= beat_idx_q[s] + 1'b1;
        end
      end
    end

    ksv_fifo #(
        .T    (land_beat_t),
        .Depth(BeatFifoDepth)
    ) u_beats (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_i       (rd_beat),
        .in_valid_i (inflight_q[s]),
        .in_ready_o (beat_room[s]),
        .out_o      (beat_o[s]),
        .out_valid_o(beat_valid_o[s]),
        .out_ready_i(beat_pop_i[s] || flush_i),
        .count_o    (beat_count[s])
    );

    assign beat_held[s] = beat_valid_o[s] || inflight_q[s];
  end

  ksv_rr_arb #(
      .N(NumStreams)
  ) u_rd_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (rd_req),
      .accept_i(1'b1),
      .gnt_o   (rd_gnt),
      .valid_o (rd_any)
  );

  always_comb begin
    rd_en     = rd_any;
    rd_addr   = '0;
    give_mask = '0;
    for (int s = 0; s < NumStreams; s++) begin
      if (rd_gnt[s]) begin
        rd_addr = {head[s].slot, beat_idx_q[s]};
      end
      if (head_pop[s]) begin
        give_mask[head[s].slot] = 1'b1;
      end
    end
  end

  assign stream_none_o = slot_none;
  assign busy_o        = (free_q != '1) || (beat_held != '0) || r_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_issue_free;
    @(posedge clk_i) disable iff (!rst_ni) issue_i |-> free_valid_o && free_q[free_slot_o];
  endproperty
  assert property (p_issue_free);

  property p_issue_room;
    @(posedge clk_i) disable iff (!rst_ni)
      issue_i |-> stream_room_o[issue_stream_i] && slot_room[issue_stream_i];
  endproperty
  assert property (p_issue_room);

  property p_r_reserved;
    @(posedge clk_i) disable iff (!rst_ni) r_write |-> !free_q[r_slot] && (r_q.id < AxiIdBits'(NumSlots));
  endproperty
  assert property (p_r_reserved);

  property p_r_within_burst;
    @(posedge clk_i) disable iff (!rst_ni) r_write |-> recv_q[r_slot] <= recv_t'(len_q[r_slot]);
  endproperty
  assert property (p_r_within_burst);

  property p_r_last;
    @(posedge clk_i) disable iff (!rst_ni)
      r_write |-> r_q.last == (recv_q[r_slot] == recv_t'(len_q[r_slot]));
  endproperty
  assert property (p_r_last);

  property p_stream_cap;
    @(posedge clk_i) disable iff (!rst_ni)
      owned_count[0] <= PtrStreamCap && owned_count[1] <= PtrStreamCap
      && owned_count[2] <= PtrStreamCap && owned_count[3] <= EntryStreamCap
      && owned_count[4] <= EntryStreamCap && owned_count[5] <= EntryStreamCap;
  endproperty
  assert property (p_stream_cap);

  property p_beat_room;
    @(posedge clk_i) disable iff (!rst_ni) (inflight_q & ~beat_room) == '0;
  endproperty
  assert property (p_beat_room);

  // Every reserved slot is owned by exactly one stream, within its cap
  int unsigned owned;

  always_comb begin
    owned = 0;
    for (int s = 0; s < NumStreams; s++) begin
      owned += owned_count[s];
    end
  end

  property p_slot_count;
    @(posedge clk_i) disable iff (!rst_ni) $countones(
        ~free_q
    ) == owned;
  endproperty
  assert property (p_slot_count);

  property p_give_reserved;
    @(posedge clk_i) disable iff (!rst_ni) (give_mask & free_q) == '0;
  endproperty
  assert property (p_give_reserved);

  property p_read_landed;
    @(posedge clk_i) disable iff (!rst_ni) rd_en |-> !free_q[rd_addr[LandAddrBits-1:BeatIdxBits]];
  endproperty
  assert property (p_read_landed);
`endif

endmodule
