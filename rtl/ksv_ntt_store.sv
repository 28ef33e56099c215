// Writes a tile from its buffer to memory in AXI4 write bursts.
module ksv_ntt_store
  import ksv_ntt_pkg::*;
#(
    parameter ksv_ntt_cfg_t Cfg       = KsvNttCfg,
    parameter type          axi_req_t = ksv_ntt_pkg::axi_wr_req_t,
    parameter type          axi_rsp_t = ksv_ntt_pkg::axi_wr_rsp_t,

    localparam int unsigned T = Cfg.TileLog,
    localparam int unsigned W = Cfg.ElemWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input  ksv_ntt_xfer_cmd_t cmd_i,
    input  logic              cmd_valid_i,
    output logic              cmd_ready_o,

    output buf_idx_t              rd_buffer_o,
    output logic     [1:0]        rd_en_o,
    output logic     [1:0][T-1:0] rd_addr_o,
    input  logic     [1:0][W-1:0] rd_data_i,

    output logic             [W-1:0] sc_elem_o,
    output ksv_ntt_st_meta_t         sc_meta_o,
    output logic                     sc_valid_o,
    input  logic                     sc_ready_i,
    input  logic             [W-1:0] sc_result_i,
    input  ksv_ntt_st_meta_t         sc_result_meta_i,
    input  logic                     sc_result_valid_i,
    output logic                     sc_result_ready_o,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output logic           read_done_o,
    output buf_idx_t       read_done_buffer_o,
    output logic           aw_done_o,
    output logic           acked_o,
    output ksv_ntt_event_t event_o,
    input  logic           abandon_i,
    output logic           idle_o
);

  // The beat FIFO covers a full burst being sent, the next one filling and the scale
  // latency at one element per cycle. The element FIFO covers the buffer read round trip.
  localparam int unsigned BeatDepth = 64;
  localparam int unsigned ElemDepth = 8;
  localparam int unsigned BeatCountBits = $clog2(BeatDepth + 1);
  localparam int unsigned ElemCountBits = $clog2(ElemDepth + 1);
  localparam int unsigned OpenBits = $clog2(Cfg.WriteBursts + 1);
  localparam int unsigned BeatShift = $clog2(AxiDataBits / 8);
  localparam int unsigned BlockShift = $clog2(BurstBoundary);
  localparam int unsigned BlockBeats = BurstBoundary / (AxiDataBits / 8);

  typedef logic [T-1:0] tile_addr_t;
  typedef logic [BeatCountBits-1:0] beat_count_t;

  typedef struct packed {
    pass_t   pass;
    vector_t vector;
    logic    tile_last;
  } resp_info_t;

  typedef struct packed {
    logic [W-1:0]     data;
    ksv_ntt_st_meta_t meta;
  } scale_elem_t;

  if (ElemBits < W || T > MaxTileLog || T < 3) begin : gen_cfg_check
    $error("ksv_ntt_store: unsupported ElemWidth or TileLog");
  end

  function automatic tile_addr_t reverse_all(tile_addr_t value);
    tile_addr_t result;
    for (int unsigned i = 0; i < T; i++) begin
      result[T-1-i] = value[i];
    end
    return result;
  endfunction

  // Halt from the first event until abandon falls
  logic              halt_q;
  logic              abandon_q;

  // COMMAND FORK
  ksv_ntt_xfer_cmd_t cmd_q;
  logic              cmd_valid_q;
  logic              walk_taken_q;
  logic              read_taken_q;
  logic              walk_ready;
  logic              walk_take;
  logic              read_take;
  logic              fork_done;

  assign cmd_ready_o = !cmd_valid_q;
  assign walk_take   = cmd_valid_q && !walk_taken_q && walk_ready;
  assign fork_done   = (walk_taken_q || walk_take) && (read_taken_q || read_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q  <= 1'b0;
      walk_taken_q <= 1'b0;
      read_taken_q <= 1'b0;
    end else if (abandon_i) begin
      cmd_valid_q  <= 1'b0;
      walk_taken_q <= 1'b0;
      read_taken_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      cmd_valid_q  <= 1'b1;
      walk_taken_q <= 1'b0;
      read_taken_q <= 1'b0;
    end else if (fork_done) begin
      cmd_valid_q  <= 1'b0;
      walk_taken_q <= 1'b0;
      read_taken_q <= 1'b0;
    end else begin
      walk_taken_q <= walk_taken_q || walk_take;
      read_taken_q <= read_taken_q || read_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      cmd_q <= cmd_i;
    end
  end

  // BUFFER READER
  /* verilator lint_off UNUSEDSIGNAL */
  ksv_ntt_xfer_cmd_t                     rd_cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  rd_active_q;
  logic                                  rd_factor_q;  // factor of the last command taken
  count_t                                rd_seg_q;
  count_t                                rd_elem_q;
  count_t                                elem_last_q;  // index of the last step inside a segment
  count_t                                seg_last_q;
  shape_t                                rev_shift_q;
  tile_addr_t                            top_bit_q;  // second row of a column beat
  logic                                  rd_go;
  logic                                  starts_beat;
  logic                                  elem_last;
  logic                                  seg_last;
  logic                                  drained;
  logic                                  mode_ok;
  tile_addr_t                            row_source;
  tile_addr_t                            row;
  tile_addr_t                            col;
  tile_addr_t                            addr_lo;
  tile_addr_t                            addr_hi;
  beat_count_t                           beat_credit_q;
  logic              [ElemCountBits-1:0] elem_credit_q;
  count_t                                sc_pending_q;
  logic                                  stage0_valid_q;
  logic                                  stage1_valid_q;
  logic                                  stage2_valid_q;

  assign starts_beat = !rd_cmd_q.factor || !rd_elem_q[0];
  assign elem_last = (rd_elem_q == elem_last_q);
  assign seg_last = (rd_seg_q == seg_last_q);
  assign rd_go = rd_active_q && !abandon_i
                 && (!starts_beat || (beat_credit_q < beat_count_t'(BeatDepth)))
                 && (!rd_cmd_q.factor || (elem_credit_q < ElemCountBits'(ElemDepth)));

  // Elements with and without factor reach the beat FIFO by different paths, so the reader
  // waits for one path to empty before it switches to the other.
  assign drained = !stage0_valid_q && !stage1_valid_q && !stage2_valid_q && (sc_pending_q == '0);
  assign mode_ok = (cmd_q.factor == rd_factor_q) || drained;
  assign read_take = cmd_valid_q && !read_taken_q && mode_ok && !abandon_i
                     && (!rd_active_q || (rd_go && elem_last && seg_last));

  // Bit-reversed rows
  assign row_source = rd_cmd_q.column_layout ? tile_addr_t'(rd_elem_q) : tile_addr_t'(rd_seg_q);
  assign col = rd_cmd_q.column_layout ? tile_addr_t'(rd_seg_q) : tile_addr_t'(rd_elem_q);
  assign row = reverse_all(row_source) >> rev_shift_q;
  assign addr_lo = (row << rd_cmd_q.log_cols) | col;
  assign addr_hi = rd_cmd_q.column_layout ? (addr_lo | top_bit_q) : (addr_lo | tile_addr_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_factor_q <= 1'b0;
    end else if (read_take) begin
      rd_active_q <= 1'b1;
      rd_factor_q <= cmd_q.factor;
    end else if (abandon_i || (rd_go && elem_last && seg_last)) begin
      rd_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_take) begin
      rd_cmd_q    <= cmd_q;
      rd_seg_q    <= '0;
      rd_elem_q   <= '0;
      elem_last_q <= (count_t'(1) << cmd_q.seg_log) - (cmd_q.factor ? count_t'(1) : count_t'(2));
      seg_last_q  <= cmd_q.num_segs - 1'b1;
      rev_shift_q <= shape_t'(T) - cmd_q.log_rows;
      top_bit_q   <= tile_addr_t'(1) << (cmd_q.log_rows + cmd_q.log_cols - 1'b1);
    end else if (rd_go) begin
      if (elem_last) begin
        rd_elem_q <= '0;
        rd_seg_q  <= rd_seg_q + 1'b1;
      end else begin
        rd_elem_q <= rd_elem_q + (rd_cmd_q.factor ? count_t'(1) : count_t'(2));
      end
    end
  end

  // READ PIPELINE
  // Stage 0 drives the buffer and stage 2 sees its data.
  logic       [1:0] rd_en_q;
  tile_addr_t [1:0] rd_addr_q;
  buf_idx_t         stage0_buffer_q;
  buf_idx_t         stage1_buffer_q;
  buf_idx_t         stage2_buffer_q;
  logic       [2:0] stage_factor_q;
  logic       [2:0] stage_upper_q;
  logic       [2:0] stage_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q         <= '0;
      stage0_valid_q  <= 1'b0;
      stage1_valid_q  <= 1'b0;
      stage2_valid_q  <= 1'b0;
      stage0_buffer_q <= '0;
      stage1_buffer_q <= '0;
      stage2_buffer_q <= '0;
      stage_factor_q  <= '0;
      stage_upper_q   <= '0;
      stage_last_q    <= '0;
    end else begin
      stage0_valid_q <= rd_go;
      stage1_valid_q <= stage0_valid_q;
      stage2_valid_q <= stage1_valid_q;
      rd_en_q    <= '0;
      if (rd_go) begin
        rd_en_q           <= rd_cmd_q.factor ? (2'b01 << rd_elem_q[0]) : 2'b11;
        stage0_buffer_q   <= rd_cmd_q.buffer;
        stage_factor_q[0] <= rd_cmd_q.factor;
        stage_upper_q[0]  <= rd_cmd_q.factor && rd_elem_q[0];
        stage_last_q[0]   <= elem_last && seg_last;
      end
      stage1_buffer_q <= stage0_buffer_q;
      stage2_buffer_q <= stage1_buffer_q;
      stage_factor_q[2:1] <= stage_factor_q[1:0];
      stage_upper_q[2:1] <= stage_upper_q[1:0];
      stage_last_q[2:1] <= stage_last_q[1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_go) begin
      rd_addr_q[0] <= addr_lo;
      rd_addr_q[1] <= rd_cmd_q.factor ? addr_lo : addr_hi;
    end
  end

  assign rd_en_o            = rd_en_q;
  assign rd_addr_o          = rd_addr_q;
  assign rd_buffer_o        = stage0_buffer_q;
  assign read_done_o        = stage2_valid_q && stage_last_q[2];
  assign read_done_buffer_o = stage2_buffer_q;

  // SCALE SIDE
  scale_elem_t elem_in;
  scale_elem_t elem_out;
  logic elem_ready;
  logic elem_valid;
  logic elem_push;
  logic sc_fire;
  logic factor_read;
  logic [ElemCountBits-1:0] elem_count;

  assign factor_read  = rd_go && rd_cmd_q.factor;
  assign elem_push    = stage2_valid_q && stage_factor_q[2];
  assign elem_in.data = rd_data_i[stage_upper_q[2]];
  assign elem_in.meta = '{upper: stage_upper_q[2], tile_last: stage_last_q[2]};

  ksv_fifo #(
      .T    (scale_elem_t),
      .Depth(ElemDepth)
  ) u_elems (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abandon_i),
      .in_i       (elem_in),
      .in_valid_i (elem_push),
      .in_ready_o (elem_ready),
      .out_o      (elem_out),
      .out_valid_o(elem_valid),
      .out_ready_i(sc_ready_i && !abandon_i),
      .count_o    (elem_count)
  );

  assign sc_valid_o        = elem_valid && !abandon_i;
  assign sc_elem_o         = elem_out.data;
  assign sc_meta_o         = elem_out.meta;
  assign sc_fire           = sc_valid_o && sc_ready_i;
  assign sc_result_ready_o = 1'b1;

  // Scaled pairs, lower first
  logic                res_valid_q;
  scale_elem_t         res_q;
  logic        [W-1:0] low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q   <= 1'b0;
      elem_credit_q <= '0;
      sc_pending_q  <= '0;
    end else if (abandon_i) begin
      res_valid_q   <= 1'b0;
      elem_credit_q <= '0;
      sc_pending_q  <= '0;
    end else begin
      res_valid_q   <= sc_result_valid_i;
      elem_credit_q <= elem_credit_q + ElemCountBits'(factor_read) - ElemCountBits'(sc_fire);
      sc_pending_q  <= sc_pending_q + count_t'(factor_read) - count_t'(res_valid_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sc_result_valid_i) begin
      res_q.data <= sc_result_i;
      res_q.meta <= sc_result_meta_i;
    end
    if (res_valid_q && !res_q.meta.upper) begin
      low_q <= res_q.data;
    end
  end

  // BEAT FIFO
  logic                     direct_push;
  logic                     pair_push;
  logic                     beat_push;
  logic        [1:0][W-1:0] beat_in;
  logic        [1:0][W-1:0] beat_out;
  logic                     beat_valid;
  beat_count_t              beat_count;
  beat_count_t              avail_q;  // beats in the FIFO that no raised AW has claimed
  logic                     avail_push_q;
  logic                     beat_clear;
  logic                     w_fire;
  logic                     aw_raise;
  logic        [3:0]        burst_len;
  logic                     len_valid;

  assign direct_push = stage2_valid_q && !stage_factor_q[2];
  assign pair_push   = res_valid_q && res_q.meta.upper;
  assign beat_push   = direct_push || pair_push;
  assign beat_in     = direct_push ? rd_data_i : {res_q.data, low_q};

  // After abandon the beats of raised AWs still leave, and what follows them is dropped
  assign beat_clear  = abandon_i && !len_valid;

  ksv_ntt_store_beats #(
      .Depth(BeatDepth),
      .Width(2 * W)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (beat_clear),
      .push_i     (beat_push),
      .data_i     (beat_in),
      .out_o      (beat_out),
      .out_valid_o(beat_valid),
      .out_ready_i(w_fire),
      .count_o    (beat_count)
  );

  // A beat reaches the FIFO output three cycles after its push, so it is counted as
  // available one cycle late. The AW then reaches the port no earlier than its first beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_credit_q <= '0;
      avail_q       <= '0;
      avail_push_q  <= 1'b0;
    end else if (beat_clear) begin
      beat_credit_q <= '0;
      avail_q       <= '0;
      avail_push_q  <= 1'b0;
    end else begin
      beat_credit_q <= beat_credit_q + beat_count_t'(rd_go && starts_beat) - beat_count_t'(w_fire);
      avail_q <= avail_q + beat_count_t'(avail_push_q)
                 - (aw_raise ? beat_count_t'(burst_len) + 1'b1 : '0);
      avail_push_q <= beat_push;
    end
  end

  // BURST WALK
  /* verilator lint_off UNUSEDSIGNAL */
  ksv_ntt_xfer_cmd_t burst_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  addr_t             burst_addr;
  logic              burst_over;
  /* verilator lint_off UNUSEDSIGNAL */
  count_t            burst_seg;
  count_t            burst_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  vector_t           burst_vector;
  logic              burst_last;
  logic              burst_valid;
  logic              walk_idle;

  ksv_ntt_bursts u_bursts (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (abandon_i),
      .cmd_i         (cmd_q),
      .cmd_valid_i   (cmd_valid_q && !walk_taken_q),
      .cmd_ready_o   (walk_ready),
      .burst_cmd_o   (burst_cmd),
      .burst_addr_o  (burst_addr),
      .burst_over_o  (burst_over),
      .burst_len_o   (burst_len),
      .burst_seg_o   (burst_seg),
      .burst_beat_o  (burst_beat),
      .burst_vector_o(burst_vector),
      .burst_last_o  (burst_last),
      .burst_valid_o (burst_valid),
      .burst_ready_i (aw_raise),
      .idle_o        (walk_idle)
  );

  // AW CHANNEL
  // An AW is raised into an empty or emptying register only when all its beats are in the
  // FIFO and its response has a place, so a raised AW never waits for data.
  axi_aw_t                   aw_q;
  logic                      aw_valid_q;
  logic                      aw_last_q;
  logic                      aw_free;
  logic                      aw_fire;
  logic                      aw_slot;
  logic                      range_error;
  logic                      resp_ready;
  logic                      len_ready;
  resp_info_t                resp_in;
  resp_info_t                resp_head;
  logic                      resp_valid;
  logic       [OpenBits-1:0] resp_count;

  assign aw_free = !aw_valid_q || axi_rsp_i.aw_ready;
  assign aw_fire = aw_valid_q && axi_rsp_i.aw_ready;
  assign aw_slot = burst_valid && aw_free && (avail_q > beat_count_t'(burst_len)) && resp_ready
                   && len_ready && !halt_q && !abandon_i;
  assign aw_raise = aw_slot && !burst_over;
  assign range_error = aw_slot && burst_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_last_q  <= 1'b0;
    end else if (aw_raise) begin
      aw_valid_q <= 1'b1;
      aw_last_q  <= burst_last;
    end else if (axi_rsp_i.aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_raise) begin
      aw_q       <= '0;
      aw_q.addr  <= burst_addr;
      aw_q.len   <= 8'(burst_len);
      aw_q.size  <= AxiSizeBeat;
      aw_q.burst <= AxiBurstIncr;
    end
  end

  // W CHANNEL
  // W is offered from the cycle its AW is raised and never waits for AWREADY, because a
  // subordinate may hold AWREADY until it sees WVALID.
  logic   [         3:0] w_beat_q;
  logic   [         3:0] len_head;
  logic                  w_valid;
  logic                  w_last;
  axi_w_t                w_beat;
  logic   [OpenBits-1:0] len_count;

  ksv_fifo #(
      .T    (logic [3:0]),
      .Depth(Cfg.WriteBursts)
  ) u_lens (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_i       (burst_len),
      .in_valid_i (aw_raise),
      .in_ready_o (len_ready),
      .out_o      (len_head),
      .out_valid_o(len_valid),
      .out_ready_i(w_fire && w_last),
      .count_o    (len_count)
  );

  assign w_valid = beat_valid && len_valid;
  assign w_last  = len_valid && (w_beat_q == len_head);
  assign w_fire  = w_valid && axi_rsp_i.w_ready;

  always_comb begin
    w_beat                   = '0;
    w_beat.data[W-1:0]       = beat_out[0];
    w_beat.data[ElemBits+:W] = beat_out[1];
    w_beat.strb              = '1;
    w_beat.last              = w_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
    end
  end

  // B CHANNEL
  logic b_fire;
  logic b_error;
  logic acked_q;
  logic aw_done_q;

  assign resp_in = '{pass: burst_cmd.pass, vector: burst_vector, tile_last: burst_last};
  assign b_fire  = axi_rsp_i.b_valid;
  assign b_error = axi_rsp_i.b.resp[1];

  ksv_fifo #(
      .T    (resp_info_t),
      .Depth(Cfg.WriteBursts)
  ) u_resps (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_i       (resp_in),
      .in_valid_i (aw_raise),
      .in_ready_o (resp_ready),
      .out_o      (resp_head),
      .out_valid_o(resp_valid),
      .out_ready_i(b_fire),
      .count_o    (resp_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acked_q   <= 1'b0;
      aw_done_q <= 1'b0;
    end else begin
      acked_q   <= b_fire && resp_head.tile_last;
      aw_done_q <= aw_fire && aw_last_q;
    end
  end

  assign acked_o   = acked_q;
  assign aw_done_o = aw_done_q;

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw       = aw_q;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w        = w_beat;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = 1'b1;
  end

  // EVENTS
  ksv_ntt_event_t event_q;
  ksv_ntt_event_t event_next;

  // Event rank
  always_comb begin
    event_next = '0;
    if (!halt_q && !abandon_i) begin
      if (b_fire && b_error) begin
        event_next.valid  = 1'b1;
        event_next.pass   = resp_head.pass;
        event_next.vector = resp_head.vector;
        event_next.code   = NttStatusWriteError;
        event_next.resp   = axi_rsp_i.b.resp;
      end else if (range_error) begin
        event_next.valid  = 1'b1;
        event_next.pass   = burst_cmd.pass;
        event_next.vector = burst_vector;
        event_next.code   = NttStatusAddressRange;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q   <= '0;
      halt_q    <= 1'b0;
      abandon_q <= 1'b0;
    end else begin
      event_q   <= event_next;
      abandon_q <= abandon_i;
      if (abandon_q && !abandon_i) begin
        halt_q <= 1'b0;
      end else if (event_next.valid) begin
        halt_q <= 1'b1;
      end
    end
  end

  assign event_o = event_q;

  assign idle_o = !cmd_valid_q && walk_idle && !rd_active_q && !stage0_valid_q && !stage1_valid_q
                  && !stage2_valid_q && !elem_valid && (sc_pending_q == '0) && !res_valid_q
                  && (beat_count == '0) && !aw_valid_q && !resp_valid && !len_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_aw_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      aw_valid_q && !axi_rsp_i.aw_ready |=> aw_valid_q && $stable(
        aw_q
    );
  endproperty
  assert property (p_aw_stable);

  property p_aw_shape;
    @(posedge clk_i) disable iff (!rst_ni)
      aw_valid_q |-> aw_q.addr[BeatShift-1:0] == '0 && aw_q.id == '0 && aw_q.size == AxiSizeBeat
                     && aw_q.burst == AxiBurstIncr && aw_q.cache == '0 && aw_q.prot == '0
                     && 32'(aw_q.addr[BlockShift-1:BeatShift]) + 32'(aw_q.len) < BlockBeats;
  endproperty
  assert property (p_aw_shape);

  property p_w_stable;
    @(posedge clk_i) disable iff (!rst_ni) w_valid && !axi_rsp_i.w_ready |=> w_valid && $stable(
        w_beat
    );
  endproperty
  assert property (p_w_stable);

  // Bus view of the write order
  int unsigned aw_taken_q;
  int unsigned w_bursts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_taken_q <= 0;
      w_bursts_q <= 0;
    end else begin
      aw_taken_q <= aw_taken_q + 32'(aw_fire);
      w_bursts_q <= w_bursts_q + 32'(w_fire && w_last);
    end
  end

  property p_w_after_aw;
    @(posedge clk_i) disable iff (!rst_ni) w_valid |-> w_bursts_q < aw_taken_q + 32'(aw_valid_q);
  endproperty
  assert property (p_w_after_aw);

  property p_w_before_aw_ready;
    @(posedge clk_i) disable iff (!rst_ni) aw_valid_q && (w_bursts_q == aw_taken_q) |-> w_valid;
  endproperty
  assert property (p_w_before_aw_ready);

  property p_w_no_gap;
    @(posedge clk_i) disable iff (!rst_ni) len_valid && (w_beat_q != '0) |-> w_valid;
  endproperty
  assert property (p_w_no_gap);

  property p_b_has_burst;
    @(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.b_valid |-> resp_valid;
  endproperty
  assert property (p_b_has_burst);

  property p_beat_paths_apart;
    @(posedge clk_i) disable iff (!rst_ni) !(direct_push && pair_push);
  endproperty
  assert property (p_beat_paths_apart);

  property p_beat_room;
    @(posedge clk_i) disable iff (!rst_ni || beat_clear)
      beat_count <= beat_count_t'(BeatDepth) && avail_q <= beat_count
      && beat_count <= beat_credit_q;
  endproperty
  assert property (p_beat_room);

  property p_elem_credit;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i) elem_count <= elem_credit_q;
  endproperty
  assert property (p_elem_credit);

  property p_open_bursts;
    @(posedge clk_i) disable iff (!rst_ni) len_count <= resp_count;
  endproperty
  assert property (p_open_bursts);

  property p_elem_room;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i) elem_push |-> elem_ready;
  endproperty
  assert property (p_elem_room);

  property p_sc_stable;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      sc_valid_o && !sc_ready_i |=> abandon_i || (sc_valid_o && $stable(
        sc_elem_o
    ) && $stable(
        sc_meta_o
    ));
  endproperty
  assert property (p_sc_stable);

  property p_sc_result_expected;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i) sc_result_valid_i |-> sc_pending_q != '0;
  endproperty
  assert property (p_sc_result_expected);

  // The sequencer withdraws a command without a handshake when abandon rises
  property p_cmd_stable;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      cmd_valid_i && !cmd_ready_o |=> abandon_i || (cmd_valid_i && $stable(
        cmd_i
    ));
  endproperty
  assert property (p_cmd_stable);
`endif

endmodule
