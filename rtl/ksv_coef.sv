// Coefficient decode with the non-blocking coefficient cache on port 0.
module ksv_coef
  import ksv_pkg::*;
  import ksv_coef_pkg::*;
#(
    parameter ksv_cfg_t    Cfg            = KsvFullCfg,
    parameter int unsigned RamFlopMaxBits = 4096,                   // largest RAM built from flops
    parameter int unsigned NumFills       = NumCoefFills,           // fill registers, 1 to 16
    parameter type         axi_req_t      = ksv_pkg::axi_rd_req_t,
    parameter type         axi_rsp_t      = ksv_pkg::axi_rd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    // Only the table base and length of the job are used here.
    input ksv_job_t job_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     job_start_i,
    input row_t     kill_row_i,

    input  ksv_entry_t entry_i,
    input  logic       entry_valid_i,
    output logic       entry_ready_o,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output ksv_centry_t centry_o,
    output logic        centry_valid_o,
    input  logic        centry_ready_i,

    output ksv_fill_result_t       fill_result_o,
    output logic                   fill_result_valid_o,
    input  logic             [1:0] fill_release_i,
    input  fill_idx_t        [1:0] fill_release_id_i,

    output ksv_err_t err_o,
    output logic     idle_o,
    output logic     perf_coef_lookup_o,
    output logic     perf_coef_miss_o
);

  localparam int unsigned LookupDepth = 4;
  localparam int unsigned LookupCountBits = $clog2(LookupDepth + 1);
  localparam int unsigned HoldMax = Cfg.NumTags + HoldSlack;
  localparam int unsigned ElemWidth = Cfg.ElemWidth;
  localparam int unsigned BeatBits = $bits(axi_rsp_i.r.data);

  typedef logic [ElemWidth-1:0] coef_t;

  // Entry on its way out, with the element at the width of the unit
  typedef struct packed {
    row_t      row;
    matrix_e   matrix;
    col_t      column;
    logic      is_table;
    logic      pending;
    fill_idx_t fill;
    logic      fill_gen;
    coef_t     coef;
  } coef_out_t;

  // CACHE SIZE
  if (!lines_legal(Cfg.CoefLines)) begin : gen_bad_lines
    $fatal(
        1,
        "CoefLines is %0d, legal values are %0d times a power of two from %0d to %0d",
        Cfg.CoefLines,
        CoefWays,
        MinSets,
        MaxSets
    );
  end

  // FILL REGISTERS
  if (NumFills < 1 || NumFills > NumCoefFills) begin : gen_bad_fills
    $fatal(1, "NumFills is %0d, legal values are 1 to %0d", NumFills, NumCoefFills);
  end

  // ELEMENT AND BEAT WIDTHS
  if (!elem_legal(ElemWidth, BeatBits)) begin : gen_bad_width
    $fatal(
        1,
        "ElemWidth is %0d with a %0d-bit beat, legal widths are %0d to %0d in a power-of-two beat",
        ElemWidth,
        BeatBits,
        MinElemWidth,
        ElemBits
    );
  end

  // INPUT SLICE
  // The word is decoded and range checked on the way in, off the S0 accept path.
  coef_in_t in_decoded;
  coef_in_t in_entry;
  logic     in_valid;
  logic     in_ready;

  always_comb begin
    in_decoded.entry    = entry_i;
    in_decoded.is_small = !entry_i.coef_word[31];
    in_decoded.in_range = entry_i.coef_word[SmallBits-1:0] < SmallBits'(job_i.desc.table_len);
  end

  ksv_reg_slice #(
      .T(coef_in_t)
  ) u_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_i       (in_decoded),
      .in_valid_i (entry_valid_i),
      .in_ready_o (entry_ready_o),
      .out_o      (in_entry),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready)
  );

  // LOOKUP PIPELINE
  logic       [LookupCountBits-1:0] lookup_count;
  logic       [LookupCountBits-1:0] lookup_free;
  logic                             fill_stall;
  logic                             wr_req;
  table_idx_t                       wr_index;
  coef_t                            wr_data;
  logic                             wr_done;
  logic                             range_err;
  row_t                             range_err_row;
  logic                             s1_table;
  table_idx_t                       s1_index;
  logic                             s2_valid;
  coef_meta_t                       s2_entry;
  logic                             s2_is_table;
  table_idx_t                       s2_index;
  logic                             s2_hit;
  coef_t                            s2_coef;
  addr_t                            s2_addr;
  logic                             lookup_busy;

  assign lookup_free = LookupCountBits'(LookupDepth) - lookup_count;

  ksv_coef_lookup #(
      .OutCountBits(LookupCountBits),
      .Sets        (coef_sets(Cfg.CoefLines)),
      .ElemWidth   (ElemWidth),
      .FlopMaxBits (RamFlopMaxBits)
  ) u_lookup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (job_start_i),
      .table_base_i   (job_i.desc.table_base),
      .kill_row_i     (kill_row_i),
      .in_entry_i     (in_entry),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .out_free_i     (lookup_free),
      .hold_i         (fill_stall),
      .wr_req_i       (wr_req),
      .wr_index_i     (wr_index),
      .wr_data_i      (wr_data),
      .wr_done_o      (wr_done),
      .range_err_o    (range_err),
      .range_err_row_o(range_err_row),
      .s1_table_o     (s1_table),
      .s1_index_o     (s1_index),
      .s2_valid_o     (s2_valid),
      .s2_entry_o     (s2_entry),
      .s2_is_table_o  (s2_is_table),
      .s2_index_o     (s2_index),
      .s2_hit_o       (s2_hit),
      .s2_coef_o      (s2_coef),
      .s2_addr_o      (s2_addr),
      .busy_o         (lookup_busy)
  );

  // LOOKUP OUTCOME
  logic      s2_killed;
  logic      s2_live;
  logic      miss_valid;
  logic      bypass;
  coef_t     bypass_data;
  logic      pending;
  fill_id_t  pending_id;
  logic      pending_gen;
  logic      fill_drop;
  coef_out_t lookup_out;
  logic      lookup_push;
  logic      lookup_fifo_ready;

  assign s2_killed   = s2_entry.row >= kill_row_i;
  assign s2_live     = s2_valid && !s2_killed;
  assign miss_valid  = s2_live && s2_is_table && !s2_hit;
  assign lookup_push = s2_live && !fill_drop && !fill_stall;

  always_comb begin
    lookup_out          = '0;
    lookup_out.row      = s2_entry.row;
    lookup_out.matrix   = s2_entry.matrix;
    lookup_out.column   = s2_entry.column;
    lookup_out.is_table = s2_is_table;
    lookup_out.pending  = pending;
    if (pending) begin
      lookup_out.fill     = pending_id;
      lookup_out.fill_gen = pending_gen;
    end
    if (!s2_is_table || s2_hit) begin
      lookup_out.coef = s2_coef;
    end else if (bypass) begin
      lookup_out.coef = bypass_data;
    end
  end

  coef_out_t lookup_head;
  logic      lookup_head_valid;
  logic      lookup_head_ready;

  ksv_fifo #(
      .T    (coef_out_t),
      .Depth(LookupDepth)
  ) u_lookup_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_i       (lookup_out),
      .in_valid_i (lookup_push),
      .in_ready_o (lookup_fifo_ready),
      .out_o      (lookup_head),
      .out_valid_o(lookup_head_valid),
      .out_ready_i(lookup_head_ready),
      .count_o    (lookup_count)
  );

  // FILL REGISTERS
  logic    head_failed;
  logic    give_back;
  axi_ar_t ar;
  logic    ar_valid;
  logic    fill_busy;
  logic    fill_err_valid;
  row_t    fill_err_row;
  status_e fill_err_code;

  ksv_coef_fill #(
      .HoldMax  (HoldMax),
      .ElemWidth(ElemWidth),
      .BeatBits (BeatBits),
      .NumFills (NumFills)
  ) u_fill (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .miss_valid_i  (miss_valid),
      .miss_any_i    (s2_valid && s2_is_table && !s2_hit),
      .miss_index_i  (s2_index),
      .miss_row_i    (s2_entry.row),
      .miss_addr_i   (s2_addr),
      .bypass_o      (bypass),
      .bypass_data_o (bypass_data),
      .pending_o     (pending),
      .pending_id_o  (pending_id),
      .pending_gen_o (pending_gen),
      .drop_o        (fill_drop),
      .stall_o       (fill_stall),
      .s1_table_i    (s1_table),
      .s1_index_i    (s1_index),
      .s2_table_i    (s2_valid && s2_is_table),
      .s2_index_i    (s2_index),
      .head_fill_i   (lookup_head.fill),
      .head_failed_o (head_failed),
      .give_back_i   (give_back),
      .give_back_id_i(lookup_head.fill),
      .release_i     (fill_release_i),
      .release_id_i  (fill_release_id_i),
      .result_o      (fill_result_o),
      .result_valid_o(fill_result_valid_o),
      .wr_req_o      (wr_req),
      .wr_index_o    (wr_index),
      .wr_data_o     (wr_data),
      .wr_done_i     (wr_done),
      .ar_o          (ar),
      .ar_valid_o    (ar_valid),
      .ar_ready_i    (axi_rsp_i.ar_ready),
      .r_id_i        (axi_rsp_i.r.id),
      .r_data_i      (axi_rsp_i.r.data),
      .r_resp_i      (axi_rsp_i.r.resp),
      .r_last_i      (axi_rsp_i.r.last),
      .r_valid_i     (axi_rsp_i.r_valid),
      .busy_o        (fill_busy),
      .err_valid_o   (fill_err_valid),
      .err_row_o     (fill_err_row),
      .err_code_o    (fill_err_code)
  );

  // The landing space of every read is its fill register, so R is never stalled.
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = 1'b1;
  end

  // OUTPUT
  // A head for a killed row or for a failed fill is dropped here. A dropped
  // pending entry gives its hold on the fill register back, because ksv_gather
  // never sees it and so never releases it.
  logic      head_killed;
  logic      head_drop;
  logic      out_slice_ready;
  logic      out_slice_busy;
  coef_out_t out_entry;

  assign head_killed       = lookup_head.row >= kill_row_i;
  assign head_drop         = head_killed || (lookup_head.pending && head_failed);
  assign give_back         = lookup_head_valid && head_drop && lookup_head.pending;
  assign lookup_head_ready = lookup_head_valid && (out_slice_ready || head_drop);

  ksv_reg_slice #(
      .T(coef_out_t)
  ) u_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_i       (lookup_head),
      .in_valid_i (lookup_head_valid && !head_drop),
      .in_ready_o (out_slice_ready),
      .out_o      (out_entry),
      .out_valid_o(centry_valid_o),
      .out_ready_i(centry_ready_i)
  );

  // The element bits above ElemWidth leave as zero
  always_comb begin
    centry_o          = '0;
    centry_o.row      = out_entry.row;
    centry_o.matrix   = out_entry.matrix;
    centry_o.column   = out_entry.column;
    centry_o.is_table = out_entry.is_table;
    centry_o.pending  = out_entry.pending;
    centry_o.fill     = out_entry.fill;
    centry_o.fill_gen = out_entry.fill_gen;
    centry_o.coef     = ElemBits'(out_entry.coef);
  end

  assign out_slice_busy = centry_valid_o;

  // ERROR REPORT
  logic    range_err_q;
  row_t    range_err_row_q;
  logic    err_valid_q;
  row_t    err_row_q;
  status_e err_code_q;
  logic    take_range;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_err_q     <= 1'b0;
      range_err_row_q <= '0;
    end else begin
      range_err_q     <= range_err;
      range_err_row_q <= range_err_row;
    end
  end

  // Two reports in one cycle keep only the lower row, which is all that ksv_regs keeps.
  assign take_range = range_err_q && (!fill_err_valid || (range_err_row_q < fill_err_row));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_row_q   <= '0;
      err_code_q  <= StatusOk;
    end else begin
      err_valid_q <= range_err_q || fill_err_valid;
      err_row_q   <= take_range ? range_err_row_q : fill_err_row;
      err_code_q  <= take_range ? StatusTableRange : fill_err_code;
    end
  end

  assign err_o = '{valid: err_valid_q, row: err_row_q, code: err_code_q};

  // PERFORMANCE EVENTS
  logic perf_lookup_q;
  logic perf_miss_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_lookup_q <= 1'b0;
      perf_miss_q   <= 1'b0;
    end else begin
      perf_lookup_q <= s2_valid && s2_is_table && !fill_stall;
      perf_miss_q   <= s2_valid && s2_is_table && !s2_hit && !bypass && !fill_stall;
    end
  end

  assign perf_coef_lookup_o = perf_lookup_q;
  assign perf_coef_miss_o = perf_miss_q;

  // IDLE
  assign idle_o = !in_valid && !lookup_busy && !lookup_head_valid && !fill_busy && !out_slice_busy
               && !range_err_q && !fill_err_valid && !err_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // An elaboration $fatal is only a warning in a Verilator build with -Wno-fatal,
  // so the size check is repeated at time 0.
  initial
    assert (lines_legal(Cfg.CoefLines))
    else $fatal(1, "CoefLines is %0d, which is not legal", Cfg.CoefLines);

  initial
    assert (NumFills >= 1 && NumFills <= NumCoefFills)
    else $fatal(1, "NumFills is %0d, which is not legal", NumFills);

  initial
    assert (elem_legal(ElemWidth, BeatBits))
    else $fatal(1, "ElemWidth %0d with a %0d-bit beat is not legal", ElemWidth, BeatBits);

  property p_entry_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      entry_valid_i && !entry_ready_o |=> entry_valid_i && $stable(
        entry_i
    );
  endproperty
  assert property (p_entry_stable);

  property p_centry_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      centry_valid_o && !centry_ready_i |=> centry_valid_o && $stable(
        centry_o
    );
  endproperty
  assert property (p_centry_stable);

  property p_lookup_push_room;
    @(posedge clk_i) disable iff (!rst_ni) lookup_push |-> lookup_fifo_ready;
  endproperty
  assert property (p_lookup_push_room);

  property p_output_below_kill;
    @(posedge clk_i) disable iff (!rst_ni)
      lookup_head_valid && !head_drop |-> lookup_head.row < kill_row_i;
  endproperty
  assert property (p_output_below_kill);

  property p_idle_at_start;
    @(posedge clk_i) disable iff (!rst_ni) job_start_i |-> idle_o;
  endproperty
  assert property (p_idle_at_start);

  property p_err_code;
    @(posedge clk_i) disable iff (!rst_ni)
      err_o.valid |-> err_o.code inside {StatusTableRange, StatusTableSlverr, StatusTableDecerr};
  endproperty
  assert property (p_err_code);

  // A pending entry carries no value, and any other entry no fill number
  property p_pending_shape;
    @(posedge clk_i) disable iff (!rst_ni)
      lookup_push |-> lookup_out.pending ? lookup_out.is_table && (lookup_out.coef == '0)
                                         : (lookup_out.fill == '0) && !lookup_out.fill_gen;
  endproperty
  assert property (p_pending_shape);

  // A pending entry at the head holds a busy register of its own allocation
  property p_head_holds_fill;
    @(posedge clk_i) disable iff (!rst_ni)
      lookup_head_valid && lookup_head.pending
        |-> (u_fill.state_q[lookup_head.fill] != FillIdle)
         && (u_fill.gen_q[lookup_head.fill] == lookup_head.fill_gen)
         && (u_fill.count_q[lookup_head.fill] != '0);
  endproperty
  assert property (p_head_holds_fill);

  // Lookup order: entries leave the FIFO head in the order S2 pushed them, and
  // the ones not dropped there reach centry_o in the same order.
  coef_out_t pushed_q     [$];
  coef_out_t passed_q     [$];
  coef_out_t pushed_front;
  coef_out_t passed_front;
  logic      pushed_empty;
  logic      passed_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q.delete();
      passed_q.delete();
    end else begin
      if (lookup_head_valid && lookup_head_ready) begin
        void'(pushed_q.pop_front());
        if (!head_drop) begin
          passed_q.push_back(lookup_head);
        end
      end
      if (centry_valid_o && centry_ready_i) begin
        void'(passed_q.pop_front());
      end
      if (lookup_push && lookup_fifo_ready) begin
        pushed_q.push_back(lookup_out);
      end
    end
  end

  always_comb begin
    pushed_empty = (pushed_q.size() == 0);
    passed_empty = (passed_q.size() == 0);
    pushed_front = pushed_empty ? '0 : pushed_q[0];
    passed_front = passed_empty ? '0 : passed_q[0];
  end

  property p_head_order;
    @(posedge clk_i) disable iff (!rst_ni)
      lookup_head_valid |-> !pushed_empty && (lookup_head == pushed_front);
  endproperty
  assert property (p_head_order);

  property p_lookup_order;
    @(posedge clk_i) disable iff (!rst_ni)
      centry_valid_o |-> !passed_empty && (out_entry == passed_front);
  endproperty
  assert property (p_lookup_order);
`endif

endmodule
