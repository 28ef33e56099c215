// Formal harness of the gather tag pool: every tag is read once and consumed once.
module ksv_fv_tags
  import ksv_pkg::*;
#(
  parameter bit Cache      = 1'b0,
  parameter bit Fills      = 1'b0,  // pending entries and fill results of numbers 0 and 1
  parameter bit Strengthen = 1'b1   // assertions that only serve the induction
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [       3:0] witness_len_i,
  input logic [       2:0] kill_row_i,
  input logic [       1:0] entry_row_i,
  input matrix_e           entry_matrix_i,
  input logic [       3:0] entry_column_i,
  input logic              entry_is_table_i,
  input logic              entry_pending_i,
  input logic              entry_fill_i,
  input logic              entry_gen_i,     // generation of an entry that is not pending
  input logic              entry_valid_i,
  input logic              ar_ready_i,
  input logic              r_valid_i,
  input logic [TagBits-1:0] r_id_i,
  input logic [       1:0] r_resp_i,
  input logic              small_credit_i,
  input logic              mont_credit_i,
  input logic [       1:0] fill_alloc_i,    // ksv_coef allocates number 0 or 1
  input logic              fill_first_gen_i,
  input logic              fill_valid_i,
  input logic              fill_number_i,
  input logic              fill_failed_i
);

  localparam ksv_cfg_t Cfg = '{
    NumTags:           4,
    NumOpenRows:       4,
    Lanes:             2,
    StructBursts:      2,
    CoefLines:         4,
    WitnessCacheLines: 8,
    OutDepth:          4,
    JobDepth:          2,
    NumContexts:       1,
    ElemWidth:         256,  // the pending reads are checked for ARSIZE 5
    WitnessCache:      Cache,
    SatChecker:        1'b0
  };
  localparam int unsigned Tags = Cfg.NumTags;
  localparam int unsigned TagIdxBits = $clog2(Tags);
  localparam int unsigned Sources = (Cache ? 3 : 1) + 32'(Fills);
  // A woken tag can leave a cycle before the wake and reaches the head
  // register a cycle after it, so fills add 2 cycles.
  localparam int unsigned Bound = 2 * Sources * Tags + (Fills ? 2 : 0);

  // DUT
  ksv_job_t      job;
  ksv_centry_t   centry;
  logic          centry_ready;
  axi_rd_req_t   axi_req;
  axi_rd_rsp_t   axi_rsp;
  logic          small_valid;
  small_coef_t   small_coef;
  elem_t         small_elem;
  ksv_mul_meta_t small_meta;
  logic          mont_valid;
  elem_t         mont_coef;
  elem_t         mont_elem;
  ksv_mul_meta_t mont_meta;
  ksv_err_t      err;
  logic          idle;
  logic          perf_wit_read;
  logic          perf_cache_lookup;
  logic          perf_cache_hit;
  logic          perf_cache_merge;
  ksv_fill_result_t fill_result;
  logic [1:0]       fill_release;
  fill_idx_t [1:0]  fill_release_id;

  // Fill register state of ksv_coef for numbers 0 and 1
  logic [1:0] number_live_q;  // allocated at least once
  logic [1:0] number_gen_q;
  logic [1:0] number_sent_q;  // result of the present allocation sent
  logic [1:0] number_failed_q;
  logic [3:0] number_carried_q [2];  // entries taken by ksv_gather and not released

  // Distinct nonzero values per number and generation, so that a
  // coefficient of the wrong allocation shows at the ksv_mont output.
  function automatic elem_t fill_value(logic number, logic gen);
    return elem_t'({number, gen, 1'b1});
  endfunction

  // Data fields are tied off and rows, columns and lengths narrowed, because
  // the unreset RAM words would otherwise stay in the cone of every check.
  always_comb begin
    job                  = '0;
    job.desc.witness_len = wit_len_t'(witness_len_i);
    centry               = '0;
    centry.row           = row_t'(entry_row_i);
    centry.matrix        = entry_matrix_i;
    centry.column        = col_t'(entry_column_i);
    centry.is_table      = entry_is_table_i;
    centry.pending       = entry_pending_i;
    centry.fill          = fill_idx_t'(entry_fill_i);
    centry.fill_gen      = entry_pending_i ? number_gen_q[entry_fill_i] : entry_gen_i;
    fill_result          = '0;
    fill_result.fill     = fill_idx_t'(fill_number_i);
    fill_result.gen      = number_gen_q[fill_number_i];
    fill_result.failed   = fill_failed_i;
    fill_result.value    = fill_value(fill_number_i, number_gen_q[fill_number_i]);
    axi_rsp              = '0;
    axi_rsp.ar_ready     = ar_ready_i;
    axi_rsp.r_valid      = r_valid_i;
    axi_rsp.r.id         = r_id_i;
    axi_rsp.r.resp       = r_resp_i;
    axi_rsp.r.last       = 1'b1;
  end

  ksv_gather #(
    .Cfg      (Cfg),
    .axi_req_t(axi_rd_req_t),
    .axi_rsp_t(axi_rd_rsp_t)
  ) u_gather (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .job_i              (job),
    .job_start_i        (1'b0),
    .kill_row_i         (row_t'(kill_row_i)),
    .centry_i           (centry),
    .centry_valid_i     (entry_valid_i),
    .centry_ready_o     (centry_ready),
    .fill_result_i      (fill_result),
    .fill_result_valid_i(fill_valid_i),
    .fill_release_o     (fill_release),
    .fill_release_id_o  (fill_release_id),
    .axi_req_o          (axi_req),
    .axi_rsp_i          (axi_rsp),
    .small_valid_o      (small_valid),
    .small_coef_o       (small_coef),
    .small_elem_o       (small_elem),
    .small_meta_o       (small_meta),
    .mont_valid_o       (mont_valid),
    .mont_coef_o        (mont_coef),
    .mont_elem_o        (mont_elem),
    .mont_meta_o        (mont_meta),
    .small_credit_i     (small_credit_i),
    .mont_credit_i      (mont_credit_i),
    .err_o              (err),
    .idle_o             (idle),
    .perf_wit_read_o    (perf_wit_read),
    .perf_cache_lookup_o(perf_cache_lookup),
    .perf_cache_hit_o   (perf_cache_hit),
    .perf_cache_merge_o (perf_cache_merge)
  );

  // TAG EVENTS
  logic                                  alloc;
  logic [TagIdxBits-1:0]                 alloc_tag;
  logic [           1:0]                 done;
  logic [           1:0][TagIdxBits-1:0] done_tag;
  logic                                  ar_fire;
  logic [TagIdxBits-1:0]                 r_tag;

  assign alloc     = u_gather.alloc;
  assign alloc_tag = u_gather.cand_tag;
  assign done      = u_gather.done;
  assign done_tag  = u_gather.done_tag;
  assign ar_fire   = axi_req.ar_valid && ar_ready_i;
  assign r_tag     = r_id_i[TagIdxBits-1:0];

  // CHECKER
  ksv_fv_gather_check #(
    .NumTags (Tags),
    .Cache   (Cache),
    .Bound   (Bound),
    .CoefBits(8)
  ) u_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .job_start_i    (1'b0),
    .accept_i       (entry_valid_i && centry_ready),
    .accept_entry_i (centry),
    .alloc_i        (alloc),
    .alloc_tag_i    (alloc_tag),
    .alloc_waiter_i (u_gather.merge),
    .alloc_primary_i(u_gather.merge_primary),
    .alloc_entry_i  (u_gather.alloc_entry),
    .count_i        (u_gather.count),
    .count_tag_i    (u_gather.count_tag),
    .ar_fire_i      (ar_fire),
    .ar_id_i        (axi_req.ar.id),
    .ar_size_i      (axi_req.ar.size),
    .r_valid_i      (r_valid_i),
    .r_id_i         (r_id_i),
    .r_resp_i       (r_resp_i),
    .fill_valid_i   (fill_valid_i),
    .fill_result_i  (fill_result),
    .wait_i         (u_gather.fill_check && !u_gather.fill_ready),
    .wait_tag_i     (u_gather.ret_tag),
    .wake_i         (u_gather.u_fill.match),
    .release_i      (fill_release),
    .release_fill_i (fill_release_id),
    .mont_valid_i   (mont_valid),
    .mont_coef_i    (mont_coef),
    .done_i         (done),
    .done_tag_i     (done_tag),
    .done_waiter_i  (u_gather.done_waiter),
    .done_primary_i (u_gather.done_primary),
    .path_i         (u_gather.u_tags.table_q),
    .credit_ok_i    ({u_gather.u_mont_dispatch.credit_ok, u_gather.u_small_dispatch.credit_ok}),
    .idle_i         (idle)
  );

  // ENVIRONMENT MODEL
  // Products held by the intake model, so credits return only for them
  logic [6:0] small_out_q;
  logic [6:0] mont_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      small_out_q <= '0;
      mont_out_q  <= '0;
    end else begin
      small_out_q <= small_out_q + 7'(small_valid) - 7'(small_credit_i);
      mont_out_q  <= mont_out_q + 7'(mont_valid) - 7'(mont_credit_i);
    end
  end

  // RESET
  // The run starts in reset and never returns to it, because the shadow
  // state does not model a reset under traffic.
`ifdef FORMAL
  logic started_q;

  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
  end
`endif

  // ENVIRONMENT
  logic        entry_hold_q;
  ksv_centry_t entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_hold_q <= 1'b0;
      entry_q      <= '0;
    end else begin
      entry_hold_q <= entry_valid_i && !centry_ready;
      entry_q      <= centry;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!entry_hold_q || (entry_valid_i && centry == entry_q));
      assume (!r_valid_i || (r_id_i < TagBits'(Tags) && u_check.in_flight_q[r_tag]));
      assume (!small_credit_i || small_out_q != '0);
      assume (!mont_credit_i || mont_out_q != '0);
    end
  end

  // FILL PROTOCOL OF KSV_COEF
  // A pending entry carries the present allocation of its number. A result
  // is sent once per allocation, before or after the entries. A number is
  // allocated again only when its result has been sent and every entry of
  // the allocation has been released, and no entry of it is being offered.
  // After a failed result only an entry already offered may still be taken.
  logic [1:0] release_count [2];
  logic [1:0] number_offered;
  logic [1:0] number_free;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      release_count[n] = 2'(fill_release[0] && fill_release_id[0] == fill_idx_t'(n)) +
                         2'(fill_release[1] && fill_release_id[1] == fill_idx_t'(n));
      number_offered[n] = entry_valid_i && entry_pending_i && entry_fill_i == 1'(n);
      number_free[n] = !number_live_q[n] ||
                       (number_sent_q[n] && !number_offered[n] &&
                        number_carried_q[n] == 4'(release_count[n]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      number_live_q   <= '0;
      number_gen_q    <= '0;
      number_sent_q   <= '0;
      number_failed_q <= '0;
      for (int n = 0; n < 2; n++) begin
        number_carried_q[n] <= '0;
      end
    end else begin
      for (int n = 0; n < 2; n++) begin
        number_carried_q[n] <= number_carried_q[n] - 4'(release_count[n]) +
                               4'(number_offered[n] && centry_ready);
        if (fill_alloc_i[n]) begin
          number_live_q[n]   <= 1'b1;
          number_gen_q[n]    <= number_live_q[n] ? !number_gen_q[n] : fill_first_gen_i;
          number_sent_q[n]   <= 1'b0;
          number_failed_q[n] <= 1'b0;
        end else if (fill_valid_i && fill_number_i == 1'(n)) begin
          number_sent_q[n]   <= 1'b1;
          number_failed_q[n] <= fill_failed_i;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (Fills || (!entry_pending_i && !fill_valid_i && fill_alloc_i == '0));
      assume (!entry_pending_i || entry_is_table_i);
      assume (!(entry_valid_i && entry_pending_i) || number_live_q[entry_fill_i]);
      assume (!(entry_valid_i && entry_pending_i && !entry_hold_q) ||
              !(number_sent_q[entry_fill_i] && number_failed_q[entry_fill_i]));
      assume (!fill_valid_i || (number_live_q[fill_number_i] && !number_sent_q[fill_number_i]));
      for (int n = 0; n < 2; n++) begin
        assume (!fill_alloc_i[n] || number_free[n]);
      end
    end
  end

  // FILL EVENTS
  // A discard by a failed fill is either of a tag that was waiting when the
  // failure arrived or of a tag whose read returned after it.
  logic [Tags-1:0] linked_q;
  logic            mont_failed;
  logic            mont_woken;
  logic            mont_read_ok;
  logic [     1:0] discard_woken_q;
  logic [     1:0] discard_late_q;
  logic [Tags-1:0] stale_q;  // waited while the buffer held the other generation
  logic            mont_number;

  assign mont_failed  = done[1] && u_check.pend_q[done_tag[1]] &&
                        u_check.fill_failed[done_tag[1]];
  assign mont_woken   = u_check.woken_q[done_tag[1]];
  assign mont_read_ok = !u_check.read_failed_q[done_tag[1]];
  assign mont_number  = u_check.fill_q[done_tag[1]][0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linked_q        <= '0;
      discard_woken_q <= '0;
      discard_late_q  <= '0;
      stale_q         <= '0;
    end else begin
      linked_q <= '0;
      if (alloc) begin
        stale_q[alloc_tag] <= 1'b0;
      end
      if (u_gather.fill_check && !u_gather.fill_ready) begin
        linked_q[u_gather.ret_tag] <= 1'b1;
        stale_q[u_gather.ret_tag]  <= u_gather.buf_valid[u_gather.ret_fill];
      end
      for (int n = 0; n < 2; n++) begin
        if (fill_alloc_i[n]) begin
          discard_woken_q[n] <= 1'b0;
          discard_late_q[n]  <= 1'b0;
        end else if (mont_failed && mont_number == 1'(n)) begin
          if (mont_woken) begin
            discard_woken_q[n] <= 1'b1;
          end
          if (!mont_woken && mont_read_ok) begin
            discard_late_q[n] <= 1'b1;
          end
        end
      end
    end
  end

  // REACHABILITY
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (u_check.in_flight_q == '1);
      cover (&done);
      cover (u_check.owned_q == '1 && ar_fire);
      cover (32'(u_check.age_q[0]) > Tags);
      if (Cache) begin
        cover (done[0] && u_gather.done_waiter[0]);
        cover (done[1] && u_gather.done_waiter[1]);
        cover (u_check.links_q[0] == 3'd2);
      end
      if (Fills) begin
        // a tag waiting on its fill, then dispatched after the wake
        cover (u_check.waiting_q != '0);
        cover (done[1] && mont_woken && !mont_failed);
        // the fill lands in the cycle the return checks the buffer, and in
        // the cycle after the link
        cover (u_gather.fill_check && u_gather.u_fill.arriving && !u_gather.u_fill.buffered);
        cover ((u_gather.u_fill.match & linked_q) != '0);
        // a failed fill discards a tag that had returned and one that had not
        cover (discard_woken_q[0] && discard_late_q[0]);
        // a reused number: the tag waits while the buffer holds the result of
        // the previous allocation, then leaves with its own
        cover (done[1] && stale_q[done_tag[1]] && !mont_failed);
      end
    end
  end
`else
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_check.in_flight_q == '1);
  cover property (@(posedge clk_i) disable iff (!rst_ni) &done);
  if (Fills) begin : gen_fill_cover
    cover property (@(posedge clk_i) disable iff (!rst_ni) u_check.waiting_q != '0);
    cover property (@(posedge clk_i) disable iff (!rst_ni)
                    u_gather.fill_check && u_gather.u_fill.arriving && !u_gather.u_fill.buffered);
    cover property (@(posedge clk_i) disable iff (!rst_ni)
                    (u_gather.u_fill.match & linked_q) != '0);
    cover property (@(posedge clk_i) disable iff (!rst_ni) discard_woken_q[0] && discard_late_q[0]);
    cover property (@(posedge clk_i) disable iff (!rst_ni)
                    done[1] && stale_q[done_tag[1]] && !mont_failed);
  end
`endif

  // STRENGTHENING
  // Relations between the shadow state and the tag pool, issue queue,
  // return register, fill buffer and dispatchers, so that k-induction
  // closes. They hold for the build without the witness cache only.
`ifdef FORMAL
  if (!Cache && Strengthen) begin : gen_induction
    localparam int unsigned QueueDepth = 4;
    localparam int unsigned PtrBits = 2;
    localparam int unsigned CountBits = 3;

    typedef logic [PtrBits-1:0] ptr_t;
    typedef logic [CountBits-1:0] count_t;
    typedef logic [TagIdxBits-1:0] tag_idx_t;

    function automatic logic in_window(ptr_t k, ptr_t rd, count_t count);
      return count_t'(ptr_t'(k - rd)) < count;
    endfunction

    function automatic logic pointers_agree(ptr_t wr, ptr_t rd, count_t count);
      return count <= count_t'(QueueDepth) && wr == ptr_t'(rd + ptr_t'(count));
    endfunction

    // Queue state by hierarchical reference
    ptr_t            ar_rd;
    ptr_t            ar_wr;
    count_t          ar_count;
    ptr_t            ready_rd  [2];
    ptr_t            ready_wr  [2];
    count_t          ready_count[2];
    logic            d1_valid  [2];
    tag_idx_t        d1_tag    [2];
    logic [TagBits-1:0] ar_id  [QueueDepth];
    tag_idx_t        ready_tag [2][QueueDepth];

    assign ar_rd    = u_gather.u_issue.u_ar_fifo.rd_ptr_q;
    assign ar_wr    = u_gather.u_issue.u_ar_fifo.wr_ptr_q;
    assign ar_count = u_gather.u_issue.u_ar_fifo.count_q;
    for (genvar k = 0; k < QueueDepth; k++) begin : gen_slot
      assign ar_id[k]        = u_gather.u_issue.u_ar_fifo.mem_q[k].id;
      assign ready_tag[0][k] = u_gather.u_small_dispatch.u_ready_fifo.mem_q[k];
      assign ready_tag[1][k] = u_gather.u_mont_dispatch.u_ready_fifo.mem_q[k];
    end
    assign ready_rd[0]    = u_gather.u_small_dispatch.u_ready_fifo.rd_ptr_q;
    assign ready_wr[0]    = u_gather.u_small_dispatch.u_ready_fifo.wr_ptr_q;
    assign ready_count[0] = u_gather.u_small_dispatch.u_ready_fifo.count_q;
    assign ready_rd[1]    = u_gather.u_mont_dispatch.u_ready_fifo.rd_ptr_q;
    assign ready_wr[1]    = u_gather.u_mont_dispatch.u_ready_fifo.wr_ptr_q;
    assign ready_count[1] = u_gather.u_mont_dispatch.u_ready_fifo.count_q;
    assign d1_valid[0]    = u_gather.u_small_dispatch.d1_valid_q;
    assign d1_tag[0]      = u_gather.u_small_dispatch.d1_tag_q;
    assign d1_valid[1]    = u_gather.u_mont_dispatch.d1_valid_q;
    assign d1_tag[1]      = u_gather.u_mont_dispatch.d1_tag_q;

    // Where each tag is
    logic [Tags-1:0]    live;
    logic [Tags-1:0][4:0] stages;
    logic [Tags-1:0][4:0] queued;
    logic [Tags-1:0][4:0] ar_queued;
    logic [Tags-1:0]    in_ret;
    logic [Tags-1:0][1:0][2:0] position;
    logic [Tags-1:0][1:0] in_ready;
    logic [Tags-1:0]    in_fill;   // waiting, woken or at the head of the woken tags
    logic [Tags-1:0]    own_buffered;
    logic [Tags-1:0]    own_arriving;
    logic [Tags-1:0][4:0] in_queue;
    logic [1:0][3:0]    carried;
    logic [Tags-1:0][2:0] woken_rank;  // woken pops that can still come first
    logic               woken_first;   // the arbiter serves a woken tag first

    always_comb begin
      for (int t = 0; t < Tags; t++) begin
        live[t]      = u_gather.u_tags.used_q[t] && !u_gather.u_tags.own_done_q[t];
        in_ret[t]    = u_gather.u_return.valid_q &&
                       u_gather.u_return.id_q[TagIdxBits-1:0] == TagIdxBits'(t);
        ar_queued[t] = '0;
        queued[t]    = '0;
        in_ready[t]  = '0;
        position[t]  = '0;
        for (int k = 0; k < QueueDepth; k++) begin
          if (in_window(ptr_t'(k), ar_rd, ar_count) && ar_id[k] == TagBits'(t)) begin
            ar_queued[t] = ar_queued[t] + 1'b1;
          end
          for (int p = 0; p < 2; p++) begin
            if (in_window(ptr_t'(k), ready_rd[p], ready_count[p]) &&
                ready_tag[p][k] == TagIdxBits'(t)) begin
              queued[t]      = queued[t] + 1'b1;
              in_ready[t][p] = 1'b1;
              position[t][p] = 3'(ptr_t'(ptr_t'(k) - ready_rd[p]));
            end
          end
        end
        for (int p = 0; p < 2; p++) begin
          if (d1_valid[p] && d1_tag[p] == TagIdxBits'(t)) begin
            queued[t] = queued[t] + 1'b1;
          end
        end
        in_fill[t] = u_gather.u_fill.wait_q[t] || u_gather.u_fill.woken_q[t] ||
                     (u_gather.u_fill.head_valid_q && u_gather.u_fill.head_q == TagIdxBits'(t));
        own_buffered[t] = u_gather.u_fill.buf_valid_q[u_gather.u_tags.fill_q[t]] &&
                          u_gather.u_fill.buf_gen_q[u_gather.u_tags.fill_q[t]] ==
                          u_gather.u_tags.gen_q[t];
        own_arriving[t] = u_gather.u_fill.arrive_q &&
                          u_gather.u_fill.arrival_q.fill == u_gather.u_tags.fill_q[t];
        in_queue[t] = queued[t] + 5'(in_fill[t]);
        stages[t] = ar_queued[t] + 5'(u_check.in_flight_q[t]) + 5'(in_ret[t]) + in_queue[t];
      end
      woken_first = u_gather.u_mont_dispatch.u_arb.mask_q[3] &&
                    !u_gather.u_mont_dispatch.u_arb.mask_q[1];
      for (int t = 0; t < Tags; t++) begin
        woken_rank[t] = 3'(u_gather.u_fill.head_valid_q &&
                           u_gather.u_fill.head_q != TagIdxBits'(t));
        for (int u = 0; u < Tags; u++) begin
          if (u != t &&
              !(u_gather.u_fill.head_valid_q && u_gather.u_fill.head_q == TagIdxBits'(u)) &&
              ((u_gather.u_fill.after_q[u] && !u_gather.u_fill.after_q[t]) ||
               (u_gather.u_fill.after_q[u] == u_gather.u_fill.after_q[t] && u < t))) begin
            woken_rank[t] = woken_rank[t] + 1'b1;
          end
        end
      end
      for (int n = 0; n < 2; n++) begin
        carried[n] = 4'(fill_release[0] && fill_release_id[0] == fill_idx_t'(n)) +
                     4'(fill_release[1] && fill_release_id[1] == fill_idx_t'(n)) +
                     4'(u_gather.u_in_slice.main_valid_q && u_gather.u_in_slice.main_q.pending &&
                        u_gather.u_in_slice.main_q.fill == fill_idx_t'(n)) +
                     4'(u_gather.u_in_slice.skid_valid_q && u_gather.u_in_slice.skid_q.pending &&
                        u_gather.u_in_slice.skid_q.fill == fill_idx_t'(n)) +
                     4'(u_gather.u_lookup.s1_valid_q && u_gather.u_lookup.s1_entry_q.pending &&
                        u_gather.u_lookup.s1_entry_q.fill == fill_idx_t'(n));
        for (int t = 0; t < Tags; t++) begin
          carried[n] = carried[n] + 4'(live[t] && u_gather.u_tags.pending_q[t] &&
                                       u_gather.u_tags.fill_q[t] == fill_idx_t'(n));
        end
      end
    end

    always @(posedge clk_i) begin
      if (rst_ni) begin
        if (!Fills) begin
          // no pending entries or fill results here, so no tag waits on one
          assert (!u_gather.u_in_slice.main_valid_q || !u_gather.u_in_slice.main_q.pending);
          assert (!u_gather.u_in_slice.skid_valid_q || !u_gather.u_in_slice.skid_q.pending);
          assert (!u_gather.u_lookup.s1_valid_q || !u_gather.u_lookup.s1_entry_q.pending);
          assert (!u_gather.u_return.valid_q || !u_gather.u_return.pending_q);
          assert (u_gather.u_tags.pending_q == '0);
          assert (fill_release == '0);
          assert (u_check.pend_q == '0 && u_check.waiting_q == '0 && u_check.woken_q == '0);
          assert (u_check.result_q == '0 && !u_check.arrival_q);
          assert (!u_check.coef_check_q && !u_check.discard_check_q && !u_check.release_expect_q);
          for (int f = 0; f < NumCoefFills; f++) begin
            assert (u_check.carried_q[f] == '0);
          end
          assert (number_live_q == '0);
          assert (!u_gather.u_fill.arrive_q);
          assert (u_gather.u_fill.wait_q == '0);
          assert (u_gather.u_fill.woken_q == '0);
          assert (!u_gather.u_fill.head_valid_q);
          assert (!u_gather.u_mont_dispatch.d1_pending_q);
        end else begin
          // entries and tags carry the present allocation of numbers 0 and 1
          assert (!u_gather.u_in_slice.main_valid_q || !u_gather.u_in_slice.main_q.pending ||
                  (u_gather.u_in_slice.main_q.is_table && u_gather.u_in_slice.main_q.fill < 2 &&
                   number_live_q[u_gather.u_in_slice.main_q.fill[0]] &&
                   u_gather.u_in_slice.main_q.fill_gen ==
                   number_gen_q[u_gather.u_in_slice.main_q.fill[0]]));
          assert (!u_gather.u_in_slice.skid_valid_q || !u_gather.u_in_slice.skid_q.pending ||
                  (u_gather.u_in_slice.skid_q.is_table && u_gather.u_in_slice.skid_q.fill < 2 &&
                   number_live_q[u_gather.u_in_slice.skid_q.fill[0]] &&
                   u_gather.u_in_slice.skid_q.fill_gen ==
                   number_gen_q[u_gather.u_in_slice.skid_q.fill[0]]));
          assert (!u_gather.u_lookup.s1_valid_q || !u_gather.u_lookup.s1_entry_q.pending ||
                  (u_gather.u_lookup.s1_entry_q.is_table && u_gather.u_lookup.s1_entry_q.fill < 2 &&
                   number_live_q[u_gather.u_lookup.s1_entry_q.fill[0]] &&
                   u_gather.u_lookup.s1_entry_q.fill_gen ==
                   number_gen_q[u_gather.u_lookup.s1_entry_q.fill[0]]));
          assert (!u_gather.u_in_slice.main_valid_q || u_gather.u_in_slice.main_q.fill < 2);
          assert (!u_gather.u_in_slice.skid_valid_q || u_gather.u_in_slice.skid_q.fill < 2);
          assert (!u_gather.u_lookup.s1_valid_q || u_gather.u_lookup.s1_entry_q.fill < 2);
          for (int k = 0; k < QueueDepth; k++) begin
            assert (!in_window(ptr_t'(k), ar_rd, ar_count) ||
                    !u_gather.u_tags.pending_q[ar_id[k][TagIdxBits-1:0]] ||
                    u_gather.u_issue.u_ar_fifo.mem_q[k].size == 3'd5);
          end
          assert ((u_gather.u_tags.data_valid_q & u_gather.u_tags.failed_q) == '0);
          assert ((u_gather.u_fill.wait_q & u_gather.u_fill.woken_q) == '0);
          assert (!u_gather.u_fill.head_valid_q ||
                  (!u_gather.u_fill.wait_q[u_gather.u_fill.head_q] &&
                   !u_gather.u_fill.woken_q[u_gather.u_fill.head_q]));
          assert (u_check.pend_q == u_gather.u_tags.pending_q);
          assert (u_check.fill_q == u_gather.u_tags.fill_q);
          assert (u_check.gen_q == u_gather.u_tags.gen_q);
          assert ((u_gather.u_tags.pending_q & ~u_gather.u_tags.table_q) == '0);
          for (int t = 0; t < Tags; t++) begin
            assert (u_gather.u_tags.fill_q[t] < 2);
            assert (!live[t] || !u_gather.u_tags.pending_q[t] ||
                    (number_live_q[u_gather.u_tags.fill_q[t][0]] &&
                     u_gather.u_tags.gen_q[t] == number_gen_q[u_gather.u_tags.fill_q[t][0]]));
            // the fill places hold pending tags with a good read
            assert (!in_fill[t] ||
                    (u_gather.u_tags.pending_q[t] && u_gather.u_tags.data_valid_q[t]));
            assert (u_check.waiting_q[t] == u_gather.u_fill.wait_q[t]);
            assert (!u_check.waiting_q[t] || !u_check.woken_q[t]);
            assert (!(in_fill[t] && !u_gather.u_fill.wait_q[t]) || u_check.woken_q[t]);
            assert (!u_gather.u_fill.wait_q[t] || !own_buffered[t]);
            assert (!(u_check.waiting_q[t] && u_check.filled[t]) ||
                    (own_arriving[t] && u_gather.u_fill.arrival_q.gen == u_gather.u_tags.gen_q[t]));
            // a tag past the fill check holds its own result, and no other
            // result of its number is on the way
            assert (!(live[t] && u_gather.u_tags.pending_q[t] && u_gather.u_tags.data_valid_q[t] &&
                      (queued[t] != '0 || (in_fill[t] && !u_gather.u_fill.wait_q[t]))) ||
                    (own_buffered[t] && !own_arriving[t]));
            assert (!(live[t] && (queued[t] != '0 || in_fill[t])) ||
                    u_check.read_failed_q[t] == u_gather.u_tags.failed_q[t]);
          end
          // fill results
          assert (u_check.arrival_q == u_gather.u_fill.arrive_q);
          assert (!u_gather.u_fill.arrive_q ||
                  (u_check.arrival_data_q.fill == u_gather.u_fill.arrival_q.fill &&
                   u_check.arrival_data_q.gen == u_gather.u_fill.arrival_q.gen &&
                   u_check.arrival_data_q.failed == u_gather.u_fill.arrival_q.failed &&
                   u_gather.u_fill.arrival_q.fill < 2 &&
                   u_gather.u_fill.arrival_q.value[7:0] ==
                   fill_value(u_gather.u_fill.arrival_q.fill[0],
                              u_gather.u_fill.arrival_q.gen)[7:0]));
          assert (!u_gather.u_fill.arrive_q ||
                  (number_live_q[u_gather.u_fill.arrival_q.fill[0]] &&
                   number_sent_q[u_gather.u_fill.arrival_q.fill[0]] &&
                   u_gather.u_fill.arrival_q.gen ==
                   number_gen_q[u_gather.u_fill.arrival_q.fill[0]] &&
                   !(u_gather.u_fill.buf_valid_q[u_gather.u_fill.arrival_q.fill] &&
                     u_gather.u_fill.buf_gen_q[u_gather.u_fill.arrival_q.fill] ==
                     u_gather.u_fill.arrival_q.gen)));
          for (int f = 0; f < NumCoefFills; f++) begin
            logic arriving;
            arriving = u_gather.u_fill.arrive_q && u_gather.u_fill.arrival_q.fill == fill_idx_t'(f);
            assert (u_check.result_q[f] == (u_gather.u_fill.buf_valid_q[f] || arriving));
            assert (f < 2 || !u_gather.u_fill.buf_valid_q[f]);
            assert (!arriving || (u_check.result_gen_q[f] == u_gather.u_fill.arrival_q.gen &&
                                  u_check.result_failed_q[f] == u_gather.u_fill.arrival_q.failed &&
                                  u_check.result_value_q[f] ==
                                  u_gather.u_fill.arrival_q.value[7:0]));
            assert (arriving || !u_gather.u_fill.buf_valid_q[f] ||
                    (u_check.result_gen_q[f] == u_gather.u_fill.buf_gen_q[f] &&
                     u_check.result_failed_q[f] == u_gather.u_fill.buf_failed_q[f] &&
                     u_check.result_value_q[f] == u_gather.u_fill.buf_value_q[f][7:0]));
            assert (!u_check.result_q[f] ||
                    u_check.result_value_q[f] == fill_value(1'(f), u_check.result_gen_q[f])[7:0]);
          end
          for (int n = 0; n < 2; n++) begin
            assert (number_live_q[n] || (!u_check.result_q[n] && carried[n] == '0));
            assert (!number_live_q[n] || number_sent_q[n] ==
                    (u_check.result_q[n] && u_check.result_gen_q[n] == number_gen_q[n]));
            assert (!(number_live_q[n] && number_sent_q[n]) ||
                    u_check.result_failed_q[n] == number_failed_q[n]);
            assert (number_carried_q[n] == carried[n]);
            assert (u_check.carried_q[n] == 5'(carried[n]));
            assert (carried[n] == '0 || u_check.carried_gen_q[n] == number_gen_q[n]);
          end
          for (int f = 2; f < NumCoefFills; f++) begin
            assert (u_check.carried_q[f] == '0);
          end
          // return register and ksv_mont dispatch register
          assert (!u_gather.u_return.valid_q ||
                  (u_gather.u_return.pending_q ==
                   u_gather.u_tags.pending_q[u_gather.u_return.id_q[TagIdxBits-1:0]] &&
                   u_gather.u_return.fill_q ==
                   u_gather.u_tags.fill_q[u_gather.u_return.id_q[TagIdxBits-1:0]] &&
                   u_gather.u_return.gen_q ==
                   u_gather.u_tags.gen_q[u_gather.u_return.id_q[TagIdxBits-1:0]]));
          assert (!d1_valid[1] ||
                  (u_gather.u_mont_dispatch.d1_pending_q == u_gather.u_tags.pending_q[d1_tag[1]] &&
                   u_gather.u_mont_dispatch.d1_fill_q == u_gather.u_tags.fill_q[d1_tag[1]] &&
                   u_gather.u_mont_dispatch.d1_gen_q == u_gather.u_tags.gen_q[d1_tag[1]]));
          for (int p = 0; p < 2; p++) begin
            assert (!d1_valid[p] || (p == 0 ? u_gather.u_small_dispatch.d1_failed_q :
                                              u_gather.u_mont_dispatch.d1_failed_q) ==
                    u_gather.u_tags.failed_q[d1_tag[p]]);
          end
          assert (!(d1_valid[1] && u_gather.u_mont_dispatch.d1_source_q == 2'd3) ||
                  u_check.woken_q[d1_tag[1]]);
          assert (!u_gather.u_return.valid_q ||
                  u_check.read_failed_q[u_gather.u_return.id_q[TagIdxBits-1:0]] ==
                  u_gather.u_return.resp_q[1]);
          for (int t = 0; t < Tags; t++) begin
            assert (!(live[t] && u_check.woken_q[t]) ||
                    (in_fill[t] && !u_gather.u_fill.wait_q[t]) ||
                    (d1_valid[1] && d1_tag[1] == TagIdxBits'(t) &&
                     u_gather.u_mont_dispatch.d1_source_q == 2'd3));
          end
          // an idle report is a cycle old
          assert (!idle || (!u_gather.u_in_slice.skid_valid_q && !u_gather.u_lookup.s1_valid_q &&
                            fill_release == '0 &&
                            (!u_gather.u_in_slice.main_valid_q ||
                             !u_gather.u_in_slice.main_q.pending || u_check.accept_pending_q)));
        end
        // tag pool
        assert ((u_gather.u_tags.used_q & ~u_gather.u_tags.busy_q) == '0);
        assert (!u_gather.u_tags.cand_valid_q ||
                (u_gather.u_tags.busy_q[u_gather.u_tags.cand_q] &&
                 !u_gather.u_tags.used_q[u_gather.u_tags.cand_q]));
        for (int t = 0; t < Tags; t++) begin
          assert (!(u_gather.u_tags.busy_q[t] && !u_gather.u_tags.used_q[t]) ||
                  (u_gather.u_tags.cand_valid_q && u_gather.u_tags.cand_q == TagIdxBits'(t)));
          assert (u_gather.u_tags.refs_q[t] == '0);
          // one place per live tag, none for the others
          assert (stages[t] == 5'(live[t]));
          assert (u_check.owned_q[t] == live[t]);
          assert (!u_check.waiter_q[t]);
          assert (u_check.links_q[t] == '0);
          assert (u_check.returned_q[t] == (in_ret[t] || in_queue[t] != '0));
          assert (!live[t] || u_check.read_q[t] == (ar_queued[t] == '0));
          assert (!live[t] || ((u_gather.u_tags.data_valid_q[t] || u_gather.u_tags.failed_q[t]) ==
                               (in_queue[t] != '0)));
          assert (!in_ready[t][0] || !u_gather.u_tags.table_q[t]);
          assert (!in_ready[t][1] || u_gather.u_tags.table_q[t]);
          assert (!(d1_valid[0] && d1_tag[0] == TagIdxBits'(t)) || !u_gather.u_tags.table_q[t]);
          assert (!(d1_valid[1] && d1_tag[1] == TagIdxBits'(t)) || u_gather.u_tags.table_q[t]);
          // progress: age plus the work ahead stays within the bound
          assert (!in_ret[t] || u_check.age_q[t] == '0);
          assert (u_check.returned_q[t] || u_check.age_q[t] == '0);
          if (Fills) begin
            // ready and woken tags take turns at the ksv_mont dispatcher
            assert (!in_ready[t][1] ||
                    32'(u_check.age_q[t]) + 4 * 32'(position[t][1]) + 2 * 32'(woken_first) +
                    32'(u_gather.u_mont_dispatch.gen_interval.wait_q) <= 4 * Tags - 1);
            assert (!u_gather.u_fill.woken_q[t] ||
                    32'(u_check.age_q[t]) + 4 * 32'(woken_rank[t]) + 2 - 2 * 32'(woken_first) +
                    32'(u_gather.u_mont_dispatch.gen_interval.wait_q) + 1 <= Bound - 1);
            assert (!(u_gather.u_fill.head_valid_q && u_gather.u_fill.head_q == TagIdxBits'(t)) ||
                    32'(u_check.age_q[t]) + 2 - 2 * 32'(woken_first) +
                    32'(u_gather.u_mont_dispatch.gen_interval.wait_q) <= Bound - 1);
            assert (!u_gather.u_fill.wait_q[t] || u_check.age_q[t] == '0);
            assert (!(d1_valid[1] && d1_tag[1] == TagIdxBits'(t)) ||
                    32'(u_check.age_q[t]) <= Bound);
            assert (!in_ready[t][0] ||
                    32'(u_check.age_q[t]) + 32'(position[t][0]) <= Tags - 1);
            assert (!(d1_valid[0] && d1_tag[0] == TagIdxBits'(t)) || 32'(u_check.age_q[t]) <= Tags);
          end else begin
            assert (!in_ready[t][0] ||
                    32'(u_check.age_q[t]) + 32'(position[t][0]) <= Tags - 1);
            assert (!in_ready[t][1] ||
                    32'(u_check.age_q[t]) + 2 * 32'(position[t][1]) +
                    32'(u_gather.u_mont_dispatch.gen_interval.wait_q) <= 2 * Tags - 1);
            assert (!(d1_valid[0] && d1_tag[0] == TagIdxBits'(t)) || 32'(u_check.age_q[t]) <= Tags);
            assert (!(d1_valid[1] && d1_tag[1] == TagIdxBits'(t)) ||
                    32'(u_check.age_q[t]) <= 2 * Tags);
          end
        end
        assert (!Fills || u_gather.u_mont_dispatch.u_arb.mask_q inside {4'b1111, 4'b1100, 4'b0000});
        for (int t = 0; t < Tags; t++) begin
          assert (!Fills || !u_gather.u_fill.head_valid_q ||
                  u_gather.u_fill.after_q[t] == (TagIdxBits'(t) > u_gather.u_fill.head_q));
        end
        // queues
        assert (pointers_agree(ar_wr, ar_rd, ar_count));
        assert (pointers_agree(ready_wr[0], ready_rd[0], ready_count[0]));
        assert (pointers_agree(ready_wr[1], ready_rd[1], ready_count[1]));
        for (int k = 0; k < QueueDepth; k++) begin
          assert (!in_window(ptr_t'(k), ar_rd, ar_count) || ar_id[k] < TagBits'(Tags));
        end
        assert (!u_gather.u_return.valid_q || u_gather.u_return.id_q < TagBits'(Tags));
        assert (!u_gather.u_return.valid_q || u_gather.u_return.table_q ==
                u_gather.u_tags.table_q[u_gather.u_return.id_q[TagIdxBits-1:0]]);
        assert (!u_gather.u_lookup.s1_counted_q);
        // dispatchers
        assert (!d1_valid[0] || u_gather.u_small_dispatch.d1_source_q == 2'd1);
        assert (!d1_valid[1] || u_gather.u_mont_dispatch.d1_source_q == 2'd1 ||
                (Fills && u_gather.u_mont_dispatch.d1_source_q == 2'd3));
        assert (d1_valid[1] == (u_gather.u_mont_dispatch.gen_interval.wait_q != '0));
        assert (u_gather.u_small_dispatch.credit_count >= 6'(d1_valid[0]));
        assert (u_gather.u_mont_dispatch.credit_count >= 6'(d1_valid[1]));
        assert (32'(u_gather.u_small_dispatch.credit_count) + 32'(small_valid) + 32'(small_out_q) ==
                SmallIntakeDepth);
        assert (32'(u_gather.u_mont_dispatch.credit_count) + 32'(mont_valid) + 32'(mont_out_q) ==
                MontIntakeDepth);
        assert (!idle || u_gather.u_tags.used_q == '0);
      end
    end
  end
`endif

endmodule
