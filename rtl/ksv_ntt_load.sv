// Tile load: AXI4 read bursts of the segments of a tile and their landing in the tile buffer.
module ksv_ntt_load
  import ksv_ntt_pkg::*;
#(
    parameter ksv_ntt_cfg_t Cfg       = KsvNttCfg,
    parameter type          axi_req_t = ksv_pkg::axi_rd_req_t,
    parameter type          axi_rsp_t = ksv_pkg::axi_rd_rsp_t,

    localparam int unsigned T = Cfg.TileLog,
    localparam int unsigned W = Cfg.ElemWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input  ksv_ntt_xfer_cmd_t cmd_i,
    input  logic              cmd_valid_i,
    output logic              cmd_ready_o,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output buf_idx_t              wr_buffer_o,
    output logic     [1:0]        wr_en_o,
    output logic     [1:0][T-1:0] wr_addr_o,
    output logic     [1:0][W-1:0] wr_data_o,

    output logic             [W-1:0] sc_elem_o,
    output ksv_ntt_ld_meta_t         sc_meta_o,
    output logic                     sc_valid_o,
    input  logic                     sc_ready_i,
    input  logic             [W-1:0] sc_result_i,
    input  ksv_ntt_ld_meta_t         sc_result_meta_i,
    input  logic                     sc_result_valid_i,
    output logic                     sc_result_ready_o,

    output logic           done_o,
    output buf_idx_t       done_buffer_o,
    output ksv_ntt_event_t event_o,
    input  logic           abandon_i,
    output logic           idle_o
);

  localparam int unsigned LandDepth = Cfg.ReadBursts;
  localparam int unsigned BeatShift = $clog2(AxiDataBits / 8);
  localparam int unsigned BlockShift = $clog2(BurstBoundary);
  localparam int unsigned BlockBeats = BurstBoundary / (AxiDataBits / 8);

  typedef logic [T-1:0] tile_addr_t;

  typedef struct packed {
    buf_idx_t   buffer;
    pass_t      pass;
    vector_t    vector;
    tile_addr_t addr;       // first element of the burst
    shape_t     shift;      // log2 of the address step from one element to the next
    logic [3:0] len;
    logic       factor;
    logic       tile_last;  // last burst of the tile
  } land_t;

  typedef struct packed {
    logic [1:0][W-1:0] data;
    tile_addr_t [1:0]  addr;
    buf_idx_t          buffer;
    logic              factor;
    logic              tile_last;
  } beat_t;

  typedef struct packed {
    logic [W-1:0]     data;
    ksv_ntt_ld_meta_t meta;
  } result_t;

  if (ElemBits < W || T > MaxTileLog || T < 2) begin : gen_cfg_check
    $error("ksv_ntt_load: unsupported ElemWidth or TileLog");
  end

  // Halt stops the unit at its own first event and lasts until the job ends, which the
  // sequencer shows by dropping abandon.
  logic                    halt_q;
  logic                    abandon_q;
  logic                    drop_q;

  // BURST WALK
  /* verilator lint_off UNUSEDSIGNAL */  // address and stride fields are used by the walk only
  ksv_ntt_xfer_cmd_t       burst_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  addr_t                   burst_addr;
  logic                    burst_over;
  logic              [3:0] burst_len;
  /* verilator lint_off UNUSEDSIGNAL */  // wider than any tile
  count_t                  burst_seg;
  count_t                  burst_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  vector_t                 burst_vector;
  logic                    burst_last;
  logic                    burst_valid;
  logic                    walk_idle;
  logic                    issue_slot;
  logic                    issue;
  logic                    range_error;
  logic                    ar_free;
  logic                    ar_valid_q;
  logic                    land_ready;

  ksv_ntt_load_bursts u_bursts (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (abandon_i),
      .cmd_i         (cmd_i),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .burst_cmd_o   (burst_cmd),
      .burst_addr_o  (burst_addr),
      .burst_over_o  (burst_over),
      .burst_len_o   (burst_len),
      .burst_seg_o   (burst_seg),
      .burst_beat_o  (burst_beat),
      .burst_vector_o(burst_vector),
      .burst_last_o  (burst_last),
      .burst_valid_o (burst_valid),
      .burst_ready_i (issue),
      .idle_o        (walk_idle)
  );

  // A burst is raised into an empty or emptying AR register only, so nothing waits
  // behind a raised AR that abandon would have to withdraw.
  assign ar_free     = !ar_valid_q || axi_rsp_i.ar_ready;
  assign issue_slot  = burst_valid && ar_free && land_ready && !halt_q && !abandon_i;
  assign issue       = issue_slot && !burst_over;
  assign range_error = issue_slot && burst_over;

  // AR CHANNEL
  ksv_pkg::axi_ar_t ar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
    end else if (axi_rsp_i.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_q       <= '0;
      ar_q.addr  <= burst_addr;
      ar_q.len   <= 8'(burst_len);
      ar_q.size  <= AxiSizeBeat;
      ar_q.burst <= AxiBurstIncr;
    end
  end

  // LANDING POSITIONS
  land_t                                land_in;
  land_t                                head;
  logic                                 head_valid;
  logic                                 land_pop;
  tile_addr_t                           first_elem;
  tile_addr_t                           seg_index;
  logic       [$clog2(LandDepth+1)-1:0] land_count;

  assign first_elem = tile_addr_t'({burst_beat, 1'b0});
  assign seg_index  = tile_addr_t'(burst_seg);

  always_comb begin
    land_in           = '0;
    land_in.buffer    = burst_cmd.buffer;
    land_in.pass      = burst_cmd.pass;
    land_in.vector    = burst_vector;
    land_in.len       = burst_len;
    land_in.factor    = burst_cmd.factor;
    land_in.tile_last = burst_last;
    if (burst_cmd.column_layout) begin
      land_in.addr  = (first_elem << burst_cmd.log_cols) | seg_index;
      land_in.shift = burst_cmd.log_cols;
    end else begin
      land_in.addr  = (seg_index << burst_cmd.log_cols) | first_elem;
      land_in.shift = '0;
    end
  end

  ksv_fifo #(
      .T    (land_t),
      .Depth(LandDepth)
  ) u_land (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_i       (land_in),
      .in_valid_i (issue),
      .in_ready_o (land_ready),
      .out_o      (head),
      .out_valid_o(head_valid),
      .out_ready_i(land_pop),
      .count_o    (land_count)
  );

  // R CHANNEL
  // Every beat is placed at the R handshake, so an error is reported with the pass and
  // vector of the burst it belongs to.
  logic       [3:0] beat_q;
  logic             r_ready;
  logic             r_fire;
  logic             r_error;
  logic             last_beat;
  tile_addr_t       beat_addr;
  beat_t            beat_in;
  logic             beat_push;
  logic             slice_ready;
  beat_t            beat;
  logic             beat_valid;
  logic             beat_pop;

  assign r_ready   = slice_ready || drop_q;
  assign r_fire    = axi_rsp_i.r_valid && r_ready;
  assign r_error   = axi_rsp_i.r.resp[1];
  assign last_beat = (beat_q == head.len);
  assign land_pop  = r_fire && last_beat;
  assign beat_addr = head.addr + (tile_addr_t'({beat_q, 1'b0}) << head.shift);
  assign beat_push = r_fire && !drop_q && !r_error;

  always_comb begin
    beat_in.data[0]   = axi_rsp_i.r.data[W-1:0];
    beat_in.data[1]   = axi_rsp_i.r.data[ElemBits+:W];
    beat_in.addr[0]   = beat_addr;
    beat_in.addr[1]   = beat_addr | (tile_addr_t'(1) << head.shift);
    beat_in.buffer    = head.buffer;
    beat_in.factor    = head.factor;
    beat_in.tile_last = head.tile_last && last_beat;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (r_fire) begin
      beat_q <= last_beat ? '0 : beat_q + 1'b1;
    end
  end

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar_q;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.r_ready  = r_ready;
  end

  ksv_reg_slice #(
      .T(beat_t)
  ) u_beat_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_i       (beat_in),
      .in_valid_i (beat_push),
      .in_ready_o (slice_ready),
      .out_o      (beat),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_pop)
  );

  // SCALE SIDE
  // A beat with factor leaves as two elements, the lower one first. Results have the write
  // ports before a direct beat, because the scale unit cannot be held.
  logic    half_q;
  logic    sc_fire;
  logic    direct_write;
  logic    res_valid_q;
  result_t res_q;
  count_t  sc_pending_q;

  assign sc_valid_o = beat_valid && beat.factor && !abandon_i;
  assign sc_elem_o  = beat.data[half_q];
  assign sc_fire    = sc_valid_o && sc_ready_i;

  always_comb begin
    sc_meta_o           = '0;
    sc_meta_o.buffer    = beat.buffer;
    sc_meta_o.addr      = MaxTileLog'(beat.addr[half_q]);
    sc_meta_o.tile_last = beat.tile_last && half_q;
  end

  assign sc_result_ready_o = 1'b1;
  assign direct_write = beat_valid && !beat.factor && !res_valid_q && !abandon_i;
  assign beat_pop = abandon_i || direct_write || (sc_fire && half_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q       <= 1'b0;
      res_valid_q  <= 1'b0;
      sc_pending_q <= '0;
    end else if (abandon_i) begin
      half_q       <= 1'b0;
      res_valid_q  <= 1'b0;
      sc_pending_q <= '0;
    end else begin
      if (sc_fire) begin
        half_q <= !half_q;
      end
      res_valid_q  <= sc_result_valid_i;
      sc_pending_q <= sc_pending_q + count_t'(sc_fire) - count_t'(sc_result_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sc_result_valid_i) begin
      res_q.data <= sc_result_i;
      res_q.meta <= sc_result_meta_i;
    end
  end

  // BUFFER WRITES
  logic       [1:0]        wr_en_q;
  buf_idx_t                wr_buffer_q;
  tile_addr_t [1:0]        wr_addr_q;
  logic       [1:0][W-1:0] wr_data_q;
  logic                    done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q     <= '0;
      wr_buffer_q <= '0;
      done_q      <= 1'b0;
    end else begin
      wr_en_q <= '0;
      done_q  <= 1'b0;
      if (res_valid_q && !abandon_i) begin
        wr_en_q     <= 2'b01;
        wr_buffer_q <= res_q.meta.buffer;
        done_q      <= res_q.meta.tile_last;
      end else if (direct_write) begin
        wr_en_q     <= 2'b11;
        wr_buffer_q <= beat.buffer;
        done_q      <= beat.tile_last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_q) begin
      wr_addr_q[0] <= res_q.meta.addr[T-1:0];
      wr_data_q[0] <= res_q.data;
    end else begin
      wr_addr_q <= beat.addr;
      wr_data_q <= beat.data;
    end
  end

  // A write decided in the cycle before abandon is dropped as well
  assign wr_en_o       = abandon_i ? '0 : wr_en_q;
  assign wr_buffer_o   = wr_buffer_q;
  assign wr_addr_o     = wr_addr_q;
  assign wr_data_o     = wr_data_q;
  assign done_o        = done_q && !abandon_i;
  assign done_buffer_o = wr_buffer_q;

  // EVENTS
  ksv_ntt_event_t event_q;
  ksv_ntt_event_t event_next;
  logic           job_end;

  assign job_end = abandon_q && !abandon_i;

  // An R error belongs to a raised burst and ranks before the address error of one not raised
  always_comb begin
    event_next = '0;
    if (!halt_q && !abandon_i) begin
      if (r_fire && r_error) begin
        event_next.valid  = 1'b1;
        event_next.pass   = head.pass;
        event_next.vector = head.vector;
        event_next.code   = NttStatusReadError;
        event_next.resp   = axi_rsp_i.r.resp;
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
      drop_q    <= 1'b0;
    end else begin
      event_q   <= event_next;
      abandon_q <= abandon_i;
      drop_q    <= (halt_q && !job_end) || event_next.valid || abandon_i;
      if (job_end) begin
        halt_q <= 1'b0;
      end else if (event_next.valid) begin
        halt_q <= 1'b1;
      end
    end
  end

  assign event_o = event_q;

  assign idle_o = walk_idle && !ar_valid_q && !head_valid && !beat_valid && !res_valid_q
                  && (wr_en_q == '0) && (sc_pending_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_ar_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      ar_valid_q && !axi_rsp_i.ar_ready |=> ar_valid_q && $stable(
        ar_q
    );
  endproperty
  assert property (p_ar_stable);

  property p_ar_shape;
    @(posedge clk_i) disable iff (!rst_ni)
      ar_valid_q |-> ar_q.addr[BeatShift-1:0] == '0 && ar_q.id == '0 && ar_q.size == AxiSizeBeat
                     && ar_q.burst == AxiBurstIncr && ar_q.cache == '0 && ar_q.prot == '0
                     && 32'(ar_q.addr[BlockShift-1:BeatShift]) + 32'(ar_q.len) < BlockBeats;
  endproperty
  assert property (p_ar_shape);

  // Read data comes only for raised bursts, and RLAST closes each of them
  property p_r_has_burst;
    @(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.r_valid |-> head_valid;
  endproperty
  assert property (p_r_has_burst);

  property p_in_flight;
    @(posedge clk_i) disable iff (!rst_ni) 32'(land_count) <= Cfg.ReadBursts;
  endproperty
  assert property (p_in_flight);

  property p_r_last;
    @(posedge clk_i) disable iff (!rst_ni) r_fire |-> axi_rsp_i.r.last == last_beat;
  endproperty
  assert property (p_r_last);

  // The sequencer withdraws a command without a handshake when abandon rises
  property p_cmd_stable;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      cmd_valid_i && !cmd_ready_o |=> abandon_i || (cmd_valid_i && $stable(
        cmd_i
    ));
  endproperty
  assert property (p_cmd_stable);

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
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      sc_result_valid_i |-> sc_pending_q != '0 || sc_fire;
  endproperty
  assert property (p_sc_result_expected);

  property p_no_issue_after_event;
    @(posedge clk_i) disable iff (!rst_ni) halt_q |-> !issue;
  endproperty
  assert property (p_no_issue_after_event);

  property p_write_in_tile;
    @(posedge clk_i) disable iff (!rst_ni)
      wr_en_o[1] |-> wr_en_o[0] && wr_addr_o[0] != wr_addr_o[1];
  endproperty
  assert property (p_write_in_tile);
`endif

endmodule
