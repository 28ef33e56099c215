// Structure fetch: row pointers and entries of A, B and C over port 0, merged row by row.
module ksv_struct
  import ksv_pkg::*;
  import ksv_struct_pkg::*;
#(
    parameter ksv_cfg_t Cfg       = KsvFullCfg,
    parameter type      axi_req_t = ksv_pkg::axi_rd_req_t,
    parameter type      axi_rsp_t = ksv_pkg::axi_rd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the matrix bases and the row count are used
    /* verilator lint_off UNUSEDSIGNAL */
    input ksv_job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     job_start_i,
    input row_t     kill_row_i,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output ksv_row_open_t row_open_o,
    output logic          row_open_valid_o,
    input  logic          row_open_ready_i,
    output ksv_count_t    count_o,
    output logic          count_valid_o,
    output ksv_entry_t    entry_o,
    output logic          entry_valid_o,
    input  logic          entry_ready_i,

    output ksv_err_t err_o,
    output logic     idle_o,
    output logic     perf_nonzero_o
);

  // The limit and pointer pipelines settle within this many cycles of job_start
  localparam int unsigned WarmCycles = 6;
  localparam int unsigned WarmBits = $clog2(WarmCycles + 1);

  // LANDING SLOTS
  localparam int unsigned NumSlots = Cfg.StructBursts;
  localparam int unsigned SlotBits = $clog2(NumSlots);

  if (!slots_legal(NumSlots)) begin : gen_bad_bursts
    $fatal(
        1,
        "StructBursts is %0d, legal values are %0d to %0d in powers of two",
        NumSlots,
        MinSlots,
        MaxSlots
    );
  end

  // BEAT
  localparam int unsigned BeatBits = $bits(axi_rsp_i.r.data);
  localparam int unsigned BeatShift = beat_shift(BeatBits);
  localparam int unsigned LaneBits = lane_bits(BeatBits);

  if (!beat_legal(BeatBits)) begin : gen_bad_beat
    $fatal(
        1,
        "R data is %0d bits, legal widths are %0d to %0d in powers of two",
        BeatBits,
        MinBeatBits,
        MaxBeatBits
    );
  end

  typedef logic [LaneBits-1:0] lane_t;

  typedef struct packed {
    logic [1:0]          resp;
    logic [BeatBits-1:0] data;
  } land_beat_t;

  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [BeatBits-1:0]  data;
    logic [1:0]           resp;
    logic                 last;
  } land_r_t;

  // ROW QUEUES
  localparam int unsigned OpenDepth = open_queue_depth(Cfg.NumOpenRows);
  localparam int unsigned RowDepth = row_queue_depth(Cfg.NumOpenRows);

  // JOB STATE
  addr_t [NumMatrices-1:0] ptr_base;
  addr_t [NumMatrices-1:0] entry_base;
  lane_t [NumMatrices-1:0] ptr_lane;
  lane_t [NumMatrices-1:0] entry_lane;
  row_t                    rows_q;
  logic                    running_q;
  logic                    drain_q;
  logic  [   WarmBits-1:0] warm_q;
  logic                    warm;
  logic                    enable;
  logic                    drain_start;
  logic                    finish;

  always_comb begin
    for (int m = 0; m < NumMatrices; m++) begin
      ptr_base[m]   = job_i.desc.matrix[m].ptr_base;
      entry_base[m] = job_i.desc.matrix[m].entry_base;
      ptr_lane[m]   = ptr_base[m][BeatShift-1:WordShift];
      entry_lane[m] = entry_base[m][BeatShift-1:WordShift];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
    end else if (kill_row_i < job_i.desc.num_rows) begin
      rows_q <= kill_row_i;
    end else begin
      rows_q <= job_i.desc.num_rows;
    end
  end

  assign warm   = (warm_q == '0);
  assign enable = running_q && warm && !drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      drain_q   <= 1'b0;
      warm_q    <= '0;
    end else if (job_start_i) begin
      running_q <= 1'b1;
      drain_q   <= 1'b0;
      warm_q    <= WarmBits'(WarmCycles);
    end else begin
      if (!warm) begin
        warm_q <= warm_q - 1'b1;
      end
      if (drain_start) begin
        drain_q <= 1'b1;
      end
      if (finish) begin
        running_q <= 1'b0;
        drain_q   <= 1'b0;
      end
    end
  end

  // FETCH
  logic                        limit_valid;
  logic                        limit_start;
  word_t     [NumMatrices-1:0] limit;
  logic      [NumMatrices-1:0] limit_grow;
  logic      [NumMatrices-1:0] entry_live;
  logic      [     SlotBits:0] slot_spare;
  logic      [     SlotBits:0] admit_wait;
  logic                        entries_done;
  logic                        open_done;
  logic                        open_busy;
  logic                        open_slack;
  logic                        slot_free_valid;
  logic      [   SlotBits-1:0] slot_free;
  logic      [     SlotBits:0] slot_free_count;
  logic      [ NumStreams-1:0] stream_room;
  logic      [ NumStreams-1:0] stream_none;
  logic      [ NumStreams-1:0] stream_deep;
  logic                        issue;
  stream_t                     issue_stream;
  beat_idx_t                   issue_len;
  axi_ar_t                     ar;
  logic                        ar_valid;

  ksv_struct_fetch #(
      .NumSlots(NumSlots),
      .BeatBits(BeatBits)
  ) u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (job_start_i),
      .enable_i         (enable),
      .rows_i           (rows_q),
      .ptr_base_i       (ptr_base),
      .entry_base_i     (entry_base),
      .limit_valid_i    (limit_valid),
      .limit_start_i    (limit_start),
      .limit_i          (limit),
      .limit_grow_i     (limit_grow),
      .open_done_i      (open_done),
      .open_busy_i      (open_busy),
      .open_slack_i     (open_slack),
      .entries_done_i   (entries_done),
      .entry_live_o     (entry_live),
      .slot_spare_o     (slot_spare),
      .admit_wait_i     (admit_wait),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i      (slot_free),
      .slot_free_count_i(slot_free_count),
      .stream_room_i    (stream_room),
      .stream_none_i    (stream_none),
      .stream_deep_i    (stream_deep),
      .issue_o          (issue),
      .issue_stream_o   (issue_stream),
      .issue_len_o      (issue_len),
      .ar_o             (ar),
      .ar_valid_o       (ar_valid),
      .ar_ready_i       (axi_rsp_i.ar_ready)
  );

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = 1'b1;
  end

  // LANDING BUFFER
  land_beat_t [NumStreams-1:0] beat;
  logic       [NumStreams-1:0] beat_valid;
  logic       [NumStreams-1:0] beat_pop;
  logic                        land_busy;
  land_r_t                     land_r;

  assign land_r.id   = axi_rsp_i.r.id;
  assign land_r.data = axi_rsp_i.r.data;
  assign land_r.resp = axi_rsp_i.r.resp;
  assign land_r.last = axi_rsp_i.r.last;

  ksv_struct_land #(
      .NumSlots   (NumSlots),
      .BeatBits   (BeatBits),
      .land_beat_t(land_beat_t),
      .r_t        (land_r_t)
  ) u_land (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (job_start_i),
      .flush_i       (drain_q),
      .free_valid_o  (slot_free_valid),
      .free_slot_o   (slot_free),
      .free_count_o  (slot_free_count),
      .stream_room_o (stream_room),
      .stream_none_o (stream_none),
      .stream_deep_o (stream_deep),
      .issue_i       (issue),
      .issue_stream_i(issue_stream),
      .issue_len_i   (issue_len),
      .r_i           (land_r),
      .r_valid_i     (axi_rsp_i.r_valid),
      .beat_o        (beat),
      .beat_valid_o  (beat_valid),
      .beat_pop_i    (beat_pop),
      .busy_o        (land_busy)
  );

  // ROW OPENER
  row_desc_t                   open_desc;
  logic                        open_desc_valid;
  logic                        open_desc_ready;
  logic                        open_desc_room;
  logic                        open_desc_slack;
  logic                        lane_valid;
  lane_t     [NumMatrices-1:0] lane;
  logic                        open_err_pending;
  row_t                        open_err_row;
  status_e                     open_err_code;
  logic                        open_err_taken;

  ksv_struct_open #(
      .NumSlots   (NumSlots),
      .BeatBits   (BeatBits),
      .land_beat_t(land_beat_t),
      .OpenDepth  (OpenDepth)
  ) u_open (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (job_start_i),
      .enable_i        (enable),
      .rows_i          (rows_q),
      .ptr_lane_i      (ptr_lane),
      .entry_lane_i    (entry_lane),
      .beat_i          (beat[EntryStream0-1:0]),
      .beat_valid_i    (beat_valid[EntryStream0-1:0]),
      .beat_pop_o      (beat_pop[EntryStream0-1:0]),
      .row_open_o      (row_open_o),
      .row_open_valid_o(row_open_valid_o),
      .row_open_ready_i(row_open_ready_i),
      .desc_o          (open_desc),
      .desc_valid_o    (open_desc_valid),
      .desc_room_i     (open_desc_room),
      .desc_slack_i    (open_desc_slack),
      .limit_valid_o   (limit_valid),
      .limit_start_o   (limit_start),
      .limit_o         (limit),
      .limit_grow_o    (limit_grow),
      .entry_live_i    (entry_live),
      .slot_spare_i    (slot_spare),
      .admit_wait_o    (admit_wait),
      .lane_valid_o    (lane_valid),
      .lane_o          (lane),
      .busy_o          (open_busy),
      .slack_o         (open_slack),
      .done_o          (open_done),
      .err_pending_o   (open_err_pending),
      .err_row_o       (open_err_row),
      .err_code_o      (open_err_code),
      .err_taken_i     (open_err_taken)
  );

  // ROW QUEUE
  row_desc_t emit_desc;
  logic      emit_desc_valid;
  logic      emit_desc_ready;
  logic      rowq_empty;

  ksv_struct_rowq #(
      .T      (row_desc_t),
      .Depth  (RowDepth),
      .Reserve(4),
      .Slack  (QueueSlack)
  ) u_rowq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_start_i),
      .in_i       (open_desc),
      .in_valid_i (open_desc_valid),
      .in_ready_o (open_desc_ready),
      .out_o      (emit_desc),
      .out_valid_o(emit_desc_valid),
      .out_ready_i(emit_desc_ready),
      .room_o     (open_desc_room),
      .slack_o    (open_desc_slack),
      .empty_o    (rowq_empty)
  );

  // Rows open in order from 0, so this is also the next row to open
  row_t opened_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q <= '0;
    end else if (job_start_i) begin
      opened_q <= '0;
    end else if (row_open_valid_o && row_open_ready_i) begin
      opened_q <= opened_q + 1'b1;
    end
  end

  // ENTRY EMITTER
  ksv_err_t emit_err;
  logic     emit_done;
  logic     emit_busy;

  ksv_struct_emit #(
      .BeatBits   (BeatBits),
      .land_beat_t(land_beat_t)
  ) u_emit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (job_start_i),
      .flush_i       (drain_q),
      .rows_i        (rows_q),
      .desc_i        (emit_desc),
      .desc_valid_i  (emit_desc_valid),
      .desc_ready_o  (emit_desc_ready),
      .queue_empty_i (rowq_empty),
      .opened_i      (opened_q),
      .lane_valid_i  (lane_valid),
      .lane_i        (lane),
      .beat_i        (beat[NumStreams-1:EntryStream0]),
      .beat_valid_i  (beat_valid[NumStreams-1:EntryStream0]),
      .beat_pop_o    (beat_pop[NumStreams-1:EntryStream0]),
      .entry_o       (entry_o),
      .entry_valid_o (entry_valid_o),
      .entry_ready_i (entry_ready_i),
      .count_o       (count_o),
      .count_valid_o (count_valid_o),
      .err_o         (emit_err),
      .done_o        (emit_done),
      .entries_done_o(entries_done),
      .busy_o        (emit_busy)
  );

  assign perf_nonzero_o = count_valid_o;

  // ERRORS
  // A pointer error waits until every row below it has left the emitter,
  // so reports leave this unit in row order.
  ksv_err_t open_err_q;

  assign open_err_taken = open_err_pending && emit_done && !emit_err.valid && !open_err_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_err_q <= '0;
    end else if (job_start_i) begin
      open_err_q <= '0;
    end else begin
      open_err_q.valid <= open_err_taken;
      if (open_err_taken) begin
        open_err_q.row  <= open_err_row;
        open_err_q.code <= open_err_code;
      end
    end
  end

  assign err_o = emit_err.valid ? emit_err : open_err_q;

  // DRAIN AND IDLE
  assign drain_start = running_q && warm && !drain_q && open_done && emit_done
                       && !open_err_pending && !open_err_q.valid && !emit_err.valid;
  assign finish = drain_q && !land_busy && !ar_valid && !emit_busy && rowq_empty;
  assign idle_o = !running_q && !job_start_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  // An elaboration $fatal is only a warning in a Verilator build with -Wno-fatal,
  // so the size check is repeated at time 0.
  initial
    assert (slots_legal(NumSlots))
    else $fatal(1, "StructBursts is %0d, which is not legal", NumSlots);

  initial
    assert (beat_legal(BeatBits))
    else $fatal(1, "R data of %0d bits is not legal", BeatBits);

  property p_row_queue_room;
    @(posedge clk_i) disable iff (!rst_ni) open_desc_valid |-> open_desc_ready;
  endproperty
  assert property (p_row_queue_room);

  property p_errors_exclusive;
    @(posedge clk_i) disable iff (!rst_ni) !(emit_err.valid && open_err_q.valid);
  endproperty
  assert property (p_errors_exclusive);

  property p_count_with_entry;
    @(posedge clk_i) disable iff (!rst_ni)
      count_valid_o == (entry_valid_o && entry_ready_i)
      && (!count_valid_o || (count_o.row == entry_o.row && count_o.matrix == entry_o.matrix));
  endproperty
  assert property (p_count_with_entry);

  property p_open_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      row_open_valid_o && !row_open_ready_i |=> row_open_valid_o && $stable(
        row_open_o
    );
  endproperty
  assert property (p_open_stable);

  // Rows open as 0, 1, 2 and so on, and an entry follows its open
  row_t next_open_q;
  logic any_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_open_q <= '0;
      any_open_q  <= 1'b0;
    end else if (job_start_i) begin
      next_open_q <= '0;
      any_open_q  <= 1'b0;
    end else if (row_open_valid_o && row_open_ready_i) begin
      next_open_q <= row_open_o.row + 1'b1;
      any_open_q  <= 1'b1;
    end
  end

  property p_open_order;
    @(posedge clk_i) disable iff (!rst_ni || job_start_i)
      row_open_valid_o |-> row_open_o.row == next_open_q;
  endproperty
  assert property (p_open_order);

  property p_entry_after_open;
    @(posedge clk_i) disable iff (!rst_ni || job_start_i)
      count_valid_o |-> any_open_q && count_o.row < next_open_q;
  endproperty
  assert property (p_entry_after_open);

  property p_r_ready;
    @(posedge clk_i) disable iff (!rst_ni) axi_req_o.r_ready;
  endproperty
  assert property (p_r_ready);

  property p_idle_quiet;
    @(posedge clk_i) disable iff (!rst_ni)
      idle_o |-> !land_busy && !ar_valid && !row_open_valid_o && !entry_valid_o;
  endproperty
  assert property (p_idle_quiet);

  property p_err_code;
    @(posedge clk_i) disable iff (!rst_ni)
      err_o.valid |-> err_o.code inside {StatusPointerOrder, StatusStructSlverr, StatusStructDecerr};
  endproperty
  assert property (p_err_code);
`endif

endmodule
