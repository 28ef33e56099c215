// Formal harness of the gather tag pool: every tag is read once and consumed once.
module ksv_fv_tags
  import ksv_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [       2:0] witness_len_i,
  input logic [       2:0] kill_row_i,
  input logic [       1:0] entry_row_i,
  input matrix_e           entry_matrix_i,
  input logic [       2:0] entry_column_i,
  input logic              entry_is_table_i,
  input logic              entry_valid_i,
  input logic              ar_ready_i,
  input logic              r_valid_i,
  input logic [TagBits-1:0] r_id_i,
  input logic [       1:0] r_resp_i,
  input logic              small_credit_i,
  input logic              mont_credit_i
);

  localparam ksv_cfg_t Cfg = '{
    NumTags:           4,
    NumOpenRows:       4,
    Lanes:             2,
    StructBursts:      2,
    CoefLines:         4,
    WitnessCacheLines: 4,
    OutDepth:          4,
    JobDepth:          2,
    NumContexts:       1,
    ElemWidth:         8,
    WitnessCache:      1'b0,
    SatChecker:        1'b0
  };
  localparam int unsigned Tags = Cfg.NumTags;
  localparam int unsigned TagIdxBits = $clog2(Tags);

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
  logic [TagIdxBits-1:0]                 ar_tag;
  logic [TagIdxBits-1:0]                 r_tag;

  assign alloc     = u_gather.u_tags.alloc_i;
  assign alloc_tag = u_gather.u_tags.cand_tag_o;
  assign done      = u_gather.u_tags.done_i;
  assign done_tag  = u_gather.u_tags.done_tag_i;
  assign ar_fire   = axi_req.ar_valid && ar_ready_i;
  assign ar_tag    = axi_req.ar.id[TagIdxBits-1:0];
  assign r_tag     = r_id_i[TagIdxBits-1:0];

  // SHADOW STATE
  logic [Tags-1:0] owned_q;      // allocated, not yet dispatched or discarded
  logic [Tags-1:0] in_flight_q;  // read issued, not yet returned
  logic [Tags-1:0] returned_q;   // read returned, not yet dispatched or discarded
  logic [     6:0] small_out_q;  // products held by the small intake model
  logic [     6:0] mont_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q     <= '0;
      in_flight_q <= '0;
      returned_q  <= '0;
      small_out_q <= '0;
      mont_out_q  <= '0;
    end else begin
      for (int t = 0; t < Tags; t++) begin
        if (alloc && alloc_tag == TagIdxBits'(t)) begin
          owned_q[t] <= 1'b1;
        end else if ((done[0] && done_tag[0] == TagIdxBits'(t)) ||
                     (done[1] && done_tag[1] == TagIdxBits'(t))) begin
          owned_q[t] <= 1'b0;
        end

        if (ar_fire && ar_tag == TagIdxBits'(t)) begin
          in_flight_q[t] <= 1'b1;
        end else if (r_valid_i && r_tag == TagIdxBits'(t)) begin
          in_flight_q[t] <= 1'b0;
        end

        if (r_valid_i && r_tag == TagIdxBits'(t)) begin
          returned_q[t] <= 1'b1;
        end else if ((done[0] && done_tag[0] == TagIdxBits'(t)) ||
                     (done[1] && done_tag[1] == TagIdxBits'(t))) begin
          returned_q[t] <= 1'b0;
        end
      end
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
      assume (!r_valid_i || (r_id_i < TagBits'(Tags) && in_flight_q[r_tag]));
      assume (!small_credit_i || small_out_q != '0);
      assume (!mont_credit_i || mont_out_q != '0);
    end
  end

  // INVARIANTS
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!alloc || !owned_q[alloc_tag]);
      assert (!ar_fire || (owned_q[ar_tag] && !in_flight_q[ar_tag] && !returned_q[ar_tag]));
      assert (!ar_fire || axi_req.ar.id < TagBits'(Tags));
      assert (!done[0] || (owned_q[done_tag[0]] && returned_q[done_tag[0]]));
      assert (!done[1] || (owned_q[done_tag[1]] && returned_q[done_tag[1]]));
      assert (!(&done) || done_tag[0] != done_tag[1]);
      assert ((in_flight_q & returned_q) == '0);
      assert (((in_flight_q | returned_q) & ~owned_q) == '0);
      assert (!idle || owned_q == '0);
    end
  end

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (in_flight_q == '1);
      cover (&done);
      cover (owned_q == '1 && ar_fire);
    end
  end

  // CONCURRENT FORM
`ifdef VERILATOR
  property p_alloc_free_tag;
    @(posedge clk_i) disable iff (!rst_ni) alloc |-> !owned_q[alloc_tag];
  endproperty
  assert property (p_alloc_free_tag);

  property p_read_once;
    @(posedge clk_i) disable iff (!rst_ni)
      ar_fire |-> owned_q[ar_tag] && !in_flight_q[ar_tag] && !returned_q[ar_tag];
  endproperty
  assert property (p_read_once);

  property p_small_consumed_once;
    @(posedge clk_i) disable iff (!rst_ni)
      done[0] |-> owned_q[done_tag[0]] && returned_q[done_tag[0]];
  endproperty
  assert property (p_small_consumed_once);

  property p_mont_consumed_once;
    @(posedge clk_i) disable iff (!rst_ni)
      done[1] |-> owned_q[done_tag[1]] && returned_q[done_tag[1]];
  endproperty
  assert property (p_mont_consumed_once);

  property p_done_distinct;
    @(posedge clk_i) disable iff (!rst_ni) &done |-> done_tag[0] != done_tag[1];
  endproperty
  assert property (p_done_distinct);

  property p_idle_owns_nothing;
    @(posedge clk_i) disable iff (!rst_ni) idle |-> owned_q == '0;
  endproperty
  assert property (p_idle_owns_nothing);

  cover property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q == '1);
  cover property (@(posedge clk_i) disable iff (!rst_ni) &done);
`endif

endmodule
