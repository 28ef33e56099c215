// Witness gather: tags, port 1 reads, witness cache and dispatch to both multipliers.
module ksv_gather
  import ksv_pkg::*;
#(
    parameter ksv_cfg_t    Cfg            = KsvFullCfg,
    parameter int unsigned RamFlopMaxBits = 4096,                   // largest RAM built from flops
    parameter type         axi_req_t      = ksv_pkg::axi_rd_req_t,
    parameter type         axi_rsp_t      = ksv_pkg::axi_rd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    // Only the witness base and length of the job are used here.
    input ksv_job_t job_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     job_start_i,
    input row_t     kill_row_i,

    // verilator lint_off UNUSEDSIGNAL
    // Coefficient bits above ElemWidth are zero in a reduced build.
    input  ksv_centry_t centry_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        centry_valid_i,
    output logic        centry_ready_o,

    input  ksv_fill_result_t       fill_result_i,
    input  logic                   fill_result_valid_i,
    output logic             [1:0] fill_release_o,
    output fill_idx_t        [1:0] fill_release_id_o,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output logic          small_valid_o,
    output small_coef_t   small_coef_o,
    output elem_t         small_elem_o,
    output ksv_mul_meta_t small_meta_o,
    output logic          mont_valid_o,
    output elem_t         mont_coef_o,
    output elem_t         mont_elem_o,
    output ksv_mul_meta_t mont_meta_o,
    input  logic          small_credit_i,
    input  logic          mont_credit_i,

    output ksv_err_t err_o,
    output logic     idle_o,
    output logic     perf_wit_read_o,
    output logic     perf_cache_lookup_o,
    output logic     perf_cache_hit_o,
    output logic     perf_cache_merge_o
);

  localparam bit Cache = Cfg.WitnessCache;
  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned NumLines = Cfg.WitnessCacheLines / 2;
  localparam int unsigned TagIdxBits = $clog2(NumTags);
  localparam int unsigned LineBits = $clog2(NumLines);
  localparam int unsigned SelectLow = 1 << (LineBits / 2);
  localparam int unsigned SelectHigh = 1 << (LineBits - LineBits / 2);
  localparam int unsigned SmallPath = 0;
  localparam int unsigned MontPath = 1;

  // ELEMENT AND BEAT WIDTHS
  // An element takes ElemWidth/8 bytes rounded up to a power of two, at that
  // offset from the witness base, and a cache line is two elements. The beat
  // width comes from the bus type, so a narrower bus can be bound.
  localparam int unsigned ElemWidth = Cfg.ElemWidth;
  localparam int unsigned CoefWidth = (ElemWidth > SmallBits) ? ElemWidth : SmallBits;
  localparam int unsigned ElemOffBits = $clog2((ElemWidth + 7) / 8);
  localparam int unsigned SlotWidth = 8 << ElemOffBits;
  localparam int unsigned BeatBits = $bits(axi_rsp_i.r.data);
  localparam int unsigned SlotBits = $clog2(BeatBits / SlotWidth);
  localparam int unsigned LineWidth = 2 * ElemWidth;
  localparam int unsigned WitBits = Cache ? LineWidth : ElemWidth;

  if (BeatBits < 2 * SlotWidth || BeatBits != (SlotWidth << SlotBits)) begin : gen_bad_beat
    $fatal(1, "a beat of %0d bits does not hold two elements of %0d bits", BeatBits, ElemWidth);
  end

  typedef struct packed {
    row_t                 row;
    matrix_e              matrix;
    col_t                 column;
    logic                 is_table;
    logic                 pending;
    fill_idx_t            fill;
    logic                 fill_gen;
    logic [CoefWidth-1:0] coef;
  } entry_t;

  // INPUT SLICE
  entry_t entry_in;
  entry_t entry;
  logic   entry_valid;
  logic   entry_ready;

  assign entry_in = '{
          row: centry_i.row,
          matrix: centry_i.matrix,
          column: centry_i.column,
          is_table: centry_i.is_table,
          pending: centry_i.pending,
          fill: centry_i.fill,
          fill_gen: centry_i.fill_gen,
          coef: centry_i.coef[CoefWidth-1:0]
      };

  ksv_reg_slice #(
      .T(entry_t)
  ) u_in_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_i       (entry_in),
      .in_valid_i (centry_valid_i),
      .in_ready_o (centry_ready_o),
      .out_o      (entry),
      .out_valid_o(entry_valid),
      .out_ready_i(entry_ready)
  );

  // LOOKUP
  logic                       range_err;
  row_t                       range_row;
  logic                       lookup_release;
  fill_idx_t                  lookup_release_fill;
  logic                       cand_valid;
  logic      [TagIdxBits-1:0] cand_tag;
  logic                       alloc;
  logic                       alloc_primary;
  logic      [  LineBits-1:0] alloc_line;
  entry_t                     alloc_entry;
  logic                       count;
  logic      [TagIdxBits-1:0] count_tag;
  logic                       merge;
  logic      [TagIdxBits-1:0] merge_primary;
  logic                       issue;
  logic                       issue_ready;
  addr_t                      issue_addr;
  logic      [           2:0] issue_size;
  logic      [           1:0] hit_valid;
  logic      [           1:0] hit_ready;
  entry_t                     hit_entry;
  logic      [ ElemWidth-1:0] hit_elem;
  logic                       line_ret;
  logic                       line_ret_ok;
  logic      [  LineBits-1:0] line_ret_line;
  logic      [SelectHigh-1:0] line_ret_ok_high;
  logic      [SelectHigh-1:0] line_ret_fail_high;
  logic      [ SelectLow-1:0] line_ret_low;
  logic      [ LineWidth-1:0] line_ret_data;
  logic                       lookup_busy;
  logic                       perf_lookup;
  logic                       perf_hit;
  logic                       perf_merge;

  ksv_gather_lookup #(
      .Cache      (Cache),
      .NumTags    (NumTags),
      .NumLines   (NumLines),
      .ElemWidth  (ElemWidth),
      .ElemOffBits(ElemOffBits),
      .FlopMaxBits(RamFlopMaxBits),
      .entry_t    (entry_t)
  ) u_lookup (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .witness_base_i      (job_i.desc.witness_base),
      .witness_len_i       (job_i.desc.witness_len),
      .job_start_i         (job_start_i),
      .kill_row_i          (kill_row_i),
      .entry_i             (entry),
      .entry_valid_i       (entry_valid),
      .entry_ready_o       (entry_ready),
      .range_err_o         (range_err),
      .range_row_o         (range_row),
      .release_o           (lookup_release),
      .release_fill_o      (lookup_release_fill),
      .cand_valid_i        (cand_valid),
      .cand_tag_i          (cand_tag),
      .alloc_o             (alloc),
      .alloc_primary_o     (alloc_primary),
      .alloc_line_o        (alloc_line),
      .alloc_entry_o       (alloc_entry),
      .count_o             (count),
      .count_tag_o         (count_tag),
      .merge_o             (merge),
      .merge_primary_o     (merge_primary),
      .issue_ready_i       (issue_ready),
      .issue_o             (issue),
      .issue_addr_o        (issue_addr),
      .issue_size_o        (issue_size),
      .hit_valid_o         (hit_valid),
      .hit_ready_i         (hit_ready),
      .hit_entry_o         (hit_entry),
      .hit_elem_o          (hit_elem),
      .line_ret_i          (line_ret),
      .line_ret_ok_i       (line_ret_ok),
      .line_ret_line_i     (line_ret_line),
      .line_ret_ok_high_i  (line_ret_ok_high),
      .line_ret_fail_high_i(line_ret_fail_high),
      .line_ret_low_i      (line_ret_low),
      .line_ret_data_i     (line_ret_data),
      .perf_lookup_o       (perf_lookup),
      .perf_hit_o          (perf_hit),
      .perf_merge_o        (perf_merge),
      .busy_o              (lookup_busy)
  );

  // TAGS
  logic                                       beat_valid;
  logic      [TagIdxBits-1:0]                 beat_tag;
  logic                                       beat_table;
  logic      [  SlotBits-1:0]                 beat_slot;
  logic                                       beat_primary;
  logic      [  LineBits-1:0]                 beat_line;
  logic                                       beat_pending;
  fill_idx_t                                  beat_fill;
  logic                                       beat_gen;
  logic                                       ret;
  logic      [TagIdxBits-1:0]                 ret_tag;
  logic                                       ret_failed;
  logic                                       ret_decerr;
  logic                                       ret_pending;
  fill_idx_t                                  ret_fill;
  logic                                       ret_gen;
  logic      [           1:0]                 done;
  logic      [           1:0][TagIdxBits-1:0] done_tag;
  logic      [           1:0]                 done_waiter;
  logic      [           1:0][TagIdxBits-1:0] done_primary;
  logic      [   NumTags-1:0]                 data_valid;
  logic      [   NumTags-1:0]                 failed;
  logic      [   NumTags-1:0]                 decerr;
  logic      [   NumTags-1:0]                 tag_pending;
  fill_idx_t [   NumTags-1:0]                 tag_fill;
  logic      [   NumTags-1:0]                 tag_gen;
  logic                                       none_used;

  ksv_gather_tags #(
      .NumTags (NumTags),
      .LineBits(LineBits),
      .SlotBits(SlotBits)
  ) u_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cand_valid_o   (cand_valid),
      .cand_tag_o     (cand_tag),
      .alloc_i        (alloc),
      .alloc_table_i  (alloc_entry.is_table),
      .alloc_slot_i   (alloc_entry.column[SlotBits-1:0]),
      .alloc_primary_i(alloc_primary),
      .alloc_line_i   (alloc_line),
      .alloc_pending_i(alloc_entry.is_table && alloc_entry.pending),
      .alloc_fill_i   (alloc_entry.fill),
      .alloc_gen_i    (alloc_entry.fill_gen),
      .count_i        (count),
      .count_tag_i    (count_tag),
      .beat_valid_i   (beat_valid),
      .beat_tag_i     (beat_tag),
      .beat_table_o   (beat_table),
      .beat_slot_o    (beat_slot),
      .beat_primary_o (beat_primary),
      .beat_line_o    (beat_line),
      .beat_pending_o (beat_pending),
      .beat_fill_o    (beat_fill),
      .beat_gen_o     (beat_gen),
      .ret_i          (ret),
      .ret_tag_i      (ret_tag),
      .ret_failed_i   (ret_failed),
      .ret_decerr_i   (ret_decerr),
      .done_i         (done),
      .done_tag_i     (done_tag),
      .done_waiter_i  (done_waiter),
      .done_primary_i (done_primary),
      .data_valid_o   (data_valid),
      .failed_o       (failed),
      .decerr_o       (decerr),
      .pending_o      (tag_pending),
      .fill_o         (tag_fill),
      .gen_o          (tag_gen),
      .none_used_o    (none_used)
  );

  // ISSUE
  axi_ar_t ar;
  logic    ar_valid;
  logic    issue_idle;

  ksv_gather_issue #(
      .NumTags(NumTags)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_i        (issue),
      .issue_ready_o  (issue_ready),
      .issue_tag_i    (cand_tag),
      .issue_addr_i   (issue_addr),
      .issue_size_i   (issue_size),
      .ar_o           (ar),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (axi_rsp_i.ar_ready),
      .perf_wit_read_o(perf_wit_read_o),
      .idle_o         (issue_idle)
  );

  // Every read has its landing space in the witness RAM, so R is never held
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = 1'b1;
  end

  // RETURN
  logic [WitBits-1:0] wit_data;
  logic [        1:0] return_push;
  logic [        1:0] ready_push;
  logic               return_idle;

  ksv_gather_return #(
      .Cache    (Cache),
      .NumTags  (NumTags),
      .LineBits (LineBits),
      .ElemWidth(ElemWidth),
      .SlotWidth(SlotWidth),
      .BeatBits (BeatBits)
  ) u_return (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .r_id_i              (axi_rsp_i.r.id),
      .r_data_i            (axi_rsp_i.r.data),
      .r_resp_i            (axi_rsp_i.r.resp),
      .r_last_i            (axi_rsp_i.r.last),
      .r_valid_i           (axi_rsp_i.r_valid),
      .beat_valid_o        (beat_valid),
      .beat_tag_o          (beat_tag),
      .beat_table_i        (beat_table),
      .beat_slot_i         (beat_slot),
      .beat_primary_i      (beat_primary),
      .beat_line_i         (beat_line),
      .beat_pending_i      (beat_pending),
      .beat_fill_i         (beat_fill),
      .beat_gen_i          (beat_gen),
      .ret_o               (ret),
      .ret_tag_o           (ret_tag),
      .ret_failed_o        (ret_failed),
      .ret_decerr_o        (ret_decerr),
      .ret_pending_o       (ret_pending),
      .ret_fill_o          (ret_fill),
      .ret_gen_o           (ret_gen),
      .wit_data_o          (wit_data),
      .ready_push_o        (return_push),
      .line_ret_o          (line_ret),
      .line_ret_ok_o       (line_ret_ok),
      .line_ret_line_o     (line_ret_line),
      .line_ret_ok_high_o  (line_ret_ok_high),
      .line_ret_fail_high_o(line_ret_fail_high),
      .line_ret_low_o      (line_ret_low),
      .line_ret_data_o     (line_ret_data),
      .idle_o              (return_idle)
  );

  // FILL BUFFER
  // A pending tag whose read failed goes to the ready queue at once, to be
  // reported without waiting for its fill.
  logic                                   fill_check;
  logic                                   fill_ready;
  logic                                   woken_valid;
  logic [  TagIdxBits-1:0]                woken_tag;
  logic                                   woken_pop;
  logic [NumCoefFills-1:0]                buf_valid;
  logic [NumCoefFills-1:0]                buf_gen;
  logic [NumCoefFills-1:0]                buf_failed;
  logic [NumCoefFills-1:0][ElemWidth-1:0] buf_value;
  logic                                   fill_idle;

  assign fill_check = ret && ret_pending && !ret_failed;

  ksv_gather_fill #(
      .NumTags  (NumTags),
      .ElemWidth(ElemWidth)
  ) u_fill (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .job_start_i        (job_start_i),
      .fill_result_i      (fill_result_i),
      .fill_result_valid_i(fill_result_valid_i),
      .ret_i              (fill_check),
      .ret_tag_i          (ret_tag),
      .ret_fill_i         (ret_fill),
      .ret_gen_i          (ret_gen),
      .ret_ready_o        (fill_ready),
      .tag_fill_i         (tag_fill),
      .tag_gen_i          (tag_gen),
      .woken_valid_o      (woken_valid),
      .woken_tag_o        (woken_tag),
      .woken_pop_i        (woken_pop),
      .buf_valid_o        (buf_valid),
      .buf_gen_o          (buf_gen),
      .buf_failed_o       (buf_failed),
      .buf_value_o        (buf_value),
      .idle_o             (fill_idle)
  );

  assign ready_push[SmallPath] = return_push[SmallPath];
  assign ready_push[MontPath]  = return_push[MontPath] && !(fill_check && !fill_ready);

  // DISPATCH
  logic                      small_err;
  row_t                      small_err_row;
  status_e                   small_err_code;
  logic                      mont_err;
  row_t                      mont_err_row;
  status_e                   mont_err_code;
  logic                      small_idle;
  logic                      mont_idle;
  logic      [SmallBits-1:0] small_coef;
  logic      [ElemWidth-1:0] small_elem;
  logic      [ElemWidth-1:0] mont_coef;
  logic      [ElemWidth-1:0] mont_elem;
  logic                      small_woken_pop;
  logic                      small_release;
  fill_idx_t                 small_release_fill;
  logic                      mont_release;
  fill_idx_t                 mont_release_fill;

  ksv_gather_dispatch #(
      .Cache      (Cache),
      .NumTags    (NumTags),
      .ElemWidth  (ElemWidth),
      .CoefBits   (SmallBits),
      .Credits    (SmallIntakeDepth),
      .Interval   (1),
      .FlopMaxBits(RamFlopMaxBits),
      .entry_t    (entry_t)
  ) u_small_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_row_i     (kill_row_i),
      .ctx_wr_i       (alloc && !alloc_entry.is_table),
      .ctx_tag_i      (cand_tag),
      .ctx_entry_i    (alloc_entry),
      .wit_wr_i       (ret),
      .wit_tag_i      (ret_tag),
      .wit_data_i     (wit_data),
      .ready_push_i   (ready_push[SmallPath]),
      .ready_tag_i    (ret_tag),
      .woken_valid_i  (1'b0),
      .woken_tag_i    ('0),
      .woken_pop_o    (small_woken_pop),
      .merge_push_i   (merge && alloc && !alloc_entry.is_table),
      .merge_tag_i    (cand_tag),
      .merge_primary_i(merge_primary),
      .hit_push_i     (hit_valid[SmallPath] && hit_ready[SmallPath]),
      .hit_ready_o    (hit_ready[SmallPath]),
      .hit_entry_i    (hit_entry),
      .hit_elem_i     (hit_elem),
      .data_valid_i   (data_valid),
      .failed_i       (failed),
      .decerr_i       (decerr),
      .tag_pending_i  (tag_pending),
      .tag_fill_i     (tag_fill),
      .tag_gen_i      (tag_gen),
      .buf_valid_i    (buf_valid),
      .buf_gen_i      (buf_gen),
      .buf_failed_i   (buf_failed),
      .buf_value_i    (buf_value),
      .done_o         (done[SmallPath]),
      .done_tag_o     (done_tag[SmallPath]),
      .done_waiter_o  (done_waiter[SmallPath]),
      .done_primary_o (done_primary[SmallPath]),
      .release_o      (small_release),
      .release_fill_o (small_release_fill),
      .err_o          (small_err),
      .err_row_o      (small_err_row),
      .err_code_o     (small_err_code),
      .mul_valid_o    (small_valid_o),
      .mul_coef_o     (small_coef),
      .mul_elem_o     (small_elem),
      .mul_meta_o     (small_meta_o),
      .credit_i       (small_credit_i),
      .idle_o         (small_idle)
  );

  assign small_coef_o = small_coef_t'(small_coef);
  assign small_elem_o = elem_t'(small_elem);

  ksv_gather_dispatch #(
      .Cache      (Cache),
      .NumTags    (NumTags),
      .ElemWidth  (ElemWidth),
      .CoefBits   (ElemWidth),
      .Credits    (MontIntakeDepth),
      .Interval   (2),
      .Fills      (1'b1),
      .FlopMaxBits(RamFlopMaxBits),
      .entry_t    (entry_t)
  ) u_mont_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_row_i     (kill_row_i),
      .ctx_wr_i       (alloc && alloc_entry.is_table),
      .ctx_tag_i      (cand_tag),
      .ctx_entry_i    (alloc_entry),
      .wit_wr_i       (ret),
      .wit_tag_i      (ret_tag),
      .wit_data_i     (wit_data),
      .ready_push_i   (ready_push[MontPath]),
      .ready_tag_i    (ret_tag),
      .woken_valid_i  (woken_valid),
      .woken_tag_i    (woken_tag),
      .woken_pop_o    (woken_pop),
      .merge_push_i   (merge && alloc && alloc_entry.is_table),
      .merge_tag_i    (cand_tag),
      .merge_primary_i(merge_primary),
      .hit_push_i     (hit_valid[MontPath] && hit_ready[MontPath]),
      .hit_ready_o    (hit_ready[MontPath]),
      .hit_entry_i    (hit_entry),
      .hit_elem_i     (hit_elem),
      .data_valid_i   (data_valid),
      .failed_i       (failed),
      .decerr_i       (decerr),
      .tag_pending_i  (tag_pending),
      .tag_fill_i     (tag_fill),
      .tag_gen_i      (tag_gen),
      .buf_valid_i    (buf_valid),
      .buf_gen_i      (buf_gen),
      .buf_failed_i   (buf_failed),
      .buf_value_i    (buf_value),
      .done_o         (done[MontPath]),
      .done_tag_o     (done_tag[MontPath]),
      .done_waiter_o  (done_waiter[MontPath]),
      .done_primary_o (done_primary[MontPath]),
      .release_o      (mont_release),
      .release_fill_o (mont_release_fill),
      .err_o          (mont_err),
      .err_row_o      (mont_err_row),
      .err_code_o     (mont_err_code),
      .mul_valid_o    (mont_valid_o),
      .mul_coef_o     (mont_coef),
      .mul_elem_o     (mont_elem),
      .mul_meta_o     (mont_meta_o),
      .credit_i       (mont_credit_i),
      .idle_o         (mont_idle)
  );

  assign mont_coef_o = elem_t'(mont_coef);
  assign mont_elem_o = elem_t'(mont_elem);

  // FILL RELEASES
  // Only the lookup and the ksv_mont dispatcher hold pending entries, so
  // each release port has exactly one source.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_release_o    <= '0;
      fill_release_id_o <= '0;
    end else begin
      fill_release_o    <= {mont_release, lookup_release};
      fill_release_id_o <= {mont_release_fill, lookup_release_fill};
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The small path never holds a pending entry.
  logic unused_small_fill;
  assign unused_small_fill = ^{small_woken_pop, small_release, small_release_fill};
  // verilator lint_on UNUSEDSIGNAL

  // ERROR REPORT
  // Up to three errors can meet in a cycle. Only the lowest row is kept,
  // because the job control records nothing but the lowest reported row.
  ksv_err_t err_range;
  ksv_err_t err_small;
  ksv_err_t err_mont;
  ksv_err_t err_first;
  ksv_err_t err_lowest;

  assign err_range = '{valid: range_err, row: range_row, code: StatusColumnRange};
  assign err_small = '{valid: small_err, row: small_err_row, code: small_err_code};
  assign err_mont  = '{valid: mont_err, row: mont_err_row, code: mont_err_code};

  function automatic ksv_err_t lower(ksv_err_t a, ksv_err_t b);
    if (!a.valid || (b.valid && b.row < a.row)) begin
      return b;
    end
    return a;
  endfunction

  assign err_first  = lower(err_range, err_small);
  assign err_lowest = lower(err_first, err_mont);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= err_lowest;
    end
  end

  // PERFORMANCE EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_cache_lookup_o <= 1'b0;
      perf_cache_hit_o    <= 1'b0;
      perf_cache_merge_o  <= 1'b0;
    end else begin
      perf_cache_lookup_o <= perf_lookup;
      perf_cache_hit_o    <= perf_hit;
      perf_cache_merge_o  <= perf_merge;
    end
  end

  // IDLE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_o <= 1'b0;
    end else begin
      idle_o <= none_used && !entry_valid && !lookup_busy && issue_idle && return_idle &&
                small_idle && mont_idle && fill_idle && !err_lowest.valid && !err_o.valid &&
                !lookup_release && !mont_release && (fill_release_o == '0);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // An elaboration $fatal is only a warning in a Verilator build with -Wno-fatal,
  // so the beat check is repeated at time 0.
  initial
    assert (BeatBits >= 2 * SlotWidth && BeatBits == (SlotWidth << SlotBits))
    else
      $fatal(1, "a beat of %0d bits does not hold two elements of %0d bits", BeatBits, ElemWidth);

  // verilator lint_off SYNCASYNCNET
  // The reset disables the checks below, which are not flops of the design.
  logic [NumTags-1:0] in_flight_q;
  logic               ar_fire;

  assign ar_fire = ar_valid && axi_rsp_i.ar_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      if (ar_fire) begin
        in_flight_q[ar.id[TagIdxBits-1:0]] <= 1'b1;
      end
      if (axi_rsp_i.r_valid) begin
        in_flight_q[axi_rsp_i.r.id[TagIdxBits-1:0]] <= 1'b0;
      end
    end
  end

  property p_arid_unique;
    @(posedge clk_i) disable iff (!rst_ni) ar_fire |-> !in_flight_q[ar.id[TagIdxBits-1:0]];
  endproperty
  assert property (p_arid_unique);

  property p_return_in_flight;
    @(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.r_valid |-> in_flight_q[axi_rsp_i.r.id[TagIdxBits-1:0]];
  endproperty
  assert property (p_return_in_flight);

  property p_ar_single_beat;
    @(posedge clk_i) disable iff (!rst_ni) ar_valid |-> ar.len == 8'd0;
  endproperty
  assert property (p_ar_single_beat);

  property p_idle_quiet;
    @(posedge clk_i) disable iff (!rst_ni) idle_o |-> !ar_valid && in_flight_q == '0;
  endproperty
  assert property (p_idle_quiet);

  // Entries carrying each fill number and generation, from the input to
  // their release
  logic [TagIdxBits+1:0] carried_q      [NumCoefFills][2];
  logic                  accept_pending;

  assign accept_pending = centry_valid_i && centry_ready_o && centry_i.is_table && centry_i.pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < NumCoefFills; f++) begin
        carried_q[f][0] <= '0;
        carried_q[f][1] <= '0;
      end
    end else begin
      for (int f = 0; f < NumCoefFills; f++) begin
        for (int g = 0; g < 2; g++) begin
          carried_q[f][g] <= carried_q[f][g] +
              (TagIdxBits+2)'(accept_pending && centry_i.fill == fill_idx_t'(f) &&
                              centry_i.fill_gen == 1'(g)) -
              (TagIdxBits+2)'(lookup_release && lookup_release_fill == fill_idx_t'(f) &&
                              alloc_entry.fill_gen == 1'(g)) -
              (TagIdxBits+2)'(mont_release && mont_release_fill == fill_idx_t'(f) &&
                              tag_gen[done_tag[MontPath]] == 1'(g));
        end
      end
    end
  end

  logic [TagIdxBits+1:0] release_same;

  assign release_same = (lookup_release && mont_release && lookup_release_fill == mont_release_fill &&
                         alloc_entry.fill_gen == tag_gen[done_tag[MontPath]]) ? 2 : 1;

  property p_release_carried_lookup;
    @(posedge clk_i) disable iff (!rst_ni)
      lookup_release |-> carried_q[lookup_release_fill][alloc_entry.fill_gen] >= release_same;
  endproperty
  assert property (p_release_carried_lookup);

  property p_release_carried_mont;
    @(posedge clk_i) disable iff (!rst_ni)
      mont_release |-> carried_q[mont_release_fill][tag_gen[done_tag[MontPath]]] >= release_same;
  endproperty
  assert property (p_release_carried_mont);

  property p_small_never_pending;
    @(posedge clk_i) disable iff (!rst_ni) !small_release && !small_woken_pop;
  endproperty
  assert property (p_small_never_pending);

  // A result may overwrite its buffer entry only when no entry of the
  // previous allocation of its number is left
  property p_result_after_release;
    @(posedge clk_i) disable iff (!rst_ni)
      fill_result_valid_i |-> carried_q[fill_result_i.fill][!fill_result_i.gen] == '0;
  endproperty
  assert property (p_result_after_release);

  logic carried_none;

  always_comb begin
    carried_none = 1'b1;
    for (int f = 0; f < NumCoefFills; f++) begin
      if (carried_q[f][0] != '0 || carried_q[f][1] != '0) begin
        carried_none = 1'b0;
      end
    end
  end

  // The idle flag is a cycle old, so an entry taken in the last cycle is
  // not yet in it
  logic accept_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_pending_q <= 1'b0;
    end else begin
      accept_pending_q <= accept_pending;
    end
  end

  property p_idle_released;
    @(posedge clk_i) disable iff (!rst_ni) idle_o && !accept_pending_q |-> carried_none;
  endproperty
  assert property (p_idle_released);

  property p_start_when_idle;
    @(posedge clk_i) disable iff (!rst_ni) job_start_i |-> none_used && !lookup_busy;
  endproperty
  assert property (p_start_when_idle);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
