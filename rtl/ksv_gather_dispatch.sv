// Gather dispatcher for one multiplier path, with its own RAM copies and queues.
module ksv_gather_dispatch
  import ksv_pkg::*;
#(
    parameter bit Cache = 1'b1,
    parameter int unsigned NumTags = 256,
    parameter int unsigned ElemWidth = ElemBits,
    parameter int unsigned CoefBits = ElemBits,
    parameter int unsigned Credits = 32,
    parameter int unsigned Interval = 1,  // cycles between dispatches
    parameter int unsigned HitDepth = 4,
    parameter bit Fills = 1'b0,  // takes pending coefficients
    parameter int unsigned FlopMaxBits = 4096,
    parameter type entry_t = ksv_centry_t,
    localparam int unsigned TagIdxBits = $clog2(NumTags),
    localparam int unsigned WitBits = Cache ? 2 * ElemWidth : ElemWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input row_t kill_row_i,

    // Context write of a tag of this path
    input logic                    ctx_wr_i,
    input logic   [TagIdxBits-1:0] ctx_tag_i,
    // verilator lint_off UNUSEDSIGNAL
    // The context keeps column bit 0 and the coefficient bits of this path.
    input entry_t                  ctx_entry_i,
    // verilator lint_on UNUSEDSIGNAL

    // Witness write of every return
    input logic                  wit_wr_i,
    input logic [TagIdxBits-1:0] wit_tag_i,
    input logic [   WitBits-1:0] wit_data_i,

    // Tags whose own read returned
    input logic                  ready_push_i,
    input logic [TagIdxBits-1:0] ready_tag_i,

    // Pending tags woken by their fill
    input  logic                  woken_valid_i,
    input  logic [TagIdxBits-1:0] woken_tag_i,
    output logic                  woken_pop_o,

    // Waiters linked to a primary
    input logic                  merge_push_i,
    input logic [TagIdxBits-1:0] merge_tag_i,
    input logic [TagIdxBits-1:0] merge_primary_i,

    // Hits with their element
    input  logic                   hit_push_i,
    output logic                   hit_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // A hit carries its element, so only row, matrix and coefficient are kept.
    input  entry_t                 hit_entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic   [ElemWidth-1:0] hit_elem_i,

    // Data state of every tag
    input logic [NumTags-1:0] data_valid_i,
    input logic [NumTags-1:0] failed_i,
    input logic [NumTags-1:0] decerr_i,

    // Fill state of every tag and the fill buffer
    // verilator lint_off UNUSEDSIGNAL
    // Only the dispatcher of table coefficients reads them.
    input logic      [     NumTags-1:0]                tag_pending_i,
    input fill_idx_t [     NumTags-1:0]                tag_fill_i,
    input logic      [     NumTags-1:0]                tag_gen_i,
    input logic      [NumCoefFills-1:0]                buf_valid_i,
    input logic      [NumCoefFills-1:0]                buf_gen_i,
    input logic      [NumCoefFills-1:0]                buf_failed_i,
    input logic      [NumCoefFills-1:0][ElemWidth-1:0] buf_value_i,
    // verilator lint_on UNUSEDSIGNAL

    // Tag done
    output logic                  done_o,
    output logic [TagIdxBits-1:0] done_tag_o,
    output logic                  done_waiter_o,
    output logic [TagIdxBits-1:0] done_primary_o,

    // Fill release of a pending tag dispatched or discarded
    output logic      release_o,
    output fill_idx_t release_fill_o,

    // Witness error report
    output logic    err_o,
    output row_t    err_row_o,
    output status_e err_code_o,

    // Multiplier
    output logic                          mul_valid_o,
    output logic          [ CoefBits-1:0] mul_coef_o,
    output logic          [ElemWidth-1:0] mul_elem_o,
    output ksv_mul_meta_t                 mul_meta_o,
    input  logic                          credit_i,

    output logic idle_o
);

  localparam int unsigned CreditBits = $clog2(Credits + 1);

  typedef enum logic [1:0] {
    SourceHit   = 2'd0,
    SourceReady = 2'd1,
    SourceMerge = 2'd2,
    SourceWoken = 2'd3
  } source_e;

  typedef struct packed {
    row_t                row;
    matrix_e             matrix;
    logic                half;
    logic [CoefBits-1:0] coef;
  } context_t;

  typedef struct packed {
    logic [TagIdxBits-1:0] waiter;
    logic [TagIdxBits-1:0] primary;
  } merge_t;

  typedef struct packed {
    row_t                 row;
    matrix_e              matrix;
    logic [CoefBits-1:0]  coef;
    logic [ElemWidth-1:0] elem;
  } hit_t;

  // QUEUES
  logic   [TagIdxBits-1:0] ready_head;
  logic                    ready_valid;
  logic                    ready_pop;
  logic                    ready_in_ready;
  merge_t                  merge_head;
  logic                    merge_valid;
  logic                    merge_pop;
  logic                    merge_in_ready;
  hit_t                    hit_head;
  logic                    hit_valid;
  logic                    hit_pop;

  // The ready queue holds every tag at most once, so it never fills.
  ksv_fifo #(
      .T    (logic [TagIdxBits-1:0]),
      .Depth(NumTags)
  ) u_ready_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_i       (ready_tag_i),
      .in_valid_i (ready_push_i),
      .in_ready_o (ready_in_ready),
      .out_o      (ready_head),
      .out_valid_o(ready_valid),
      .out_ready_i(ready_pop),
      // verilator lint_off PINCONNECTEMPTY
      // The fill level is not needed, the queue is sized never to overflow.
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  if (Cache) begin : gen_cache_queues
    hit_t hit_in;

    assign hit_in = '{
            row: hit_entry_i.row,
            matrix: hit_entry_i.matrix,
            coef: hit_entry_i.coef[CoefBits-1:0],
            elem: hit_elem_i
        };

    ksv_fifo #(
        .T    (merge_t),
        .Depth(NumTags)
    ) u_merge_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_i       ('{waiter: merge_tag_i, primary: merge_primary_i}),
        .in_valid_i (merge_push_i),
        .in_ready_o (merge_in_ready),
        .out_o      (merge_head),
        .out_valid_o(merge_valid),
        .out_ready_i(merge_pop),
        // verilator lint_off PINCONNECTEMPTY
        // The fill level is not needed, ready and full flags suffice.
        .count_o    ()
        // verilator lint_on PINCONNECTEMPTY
    );

    ksv_fifo #(
        .T    (hit_t),
        .Depth(HitDepth)
    ) u_hit_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_i       (hit_in),
        .in_valid_i (hit_push_i),
        .in_ready_o (hit_ready_o),
        .out_o      (hit_head),
        .out_valid_o(hit_valid),
        .out_ready_i(hit_pop),
        // verilator lint_off PINCONNECTEMPTY
        // The fill level is not needed, ready and full flags suffice.
        .count_o    ()
        // verilator lint_on PINCONNECTEMPTY
    );
  end else begin : gen_no_cache_queues
    assign merge_head     = '0;
    assign merge_valid    = 1'b0;
    assign merge_in_ready = 1'b1;
    assign hit_head       = '0;
    assign hit_valid      = 1'b0;
    assign hit_ready_o    = 1'b0;

    // verilator lint_off UNUSEDSIGNAL
    // Waiter and hit inputs have no reader without the cache.
    logic unused_queues;
    assign unused_queues = ^{merge_tag_i, merge_primary_i, hit_elem_i};
    // verilator lint_on UNUSEDSIGNAL
  end

  // ARBITRATION
  logic      [           3:0] request;
  logic      [           3:0] grant;
  logic                       grant_valid;
  logic                       pop;
  logic                       credit_ok;
  logic                       interval_ok;
  logic                       credit_avail;
  logic                       credit_full;
  logic      [CreditBits-1:0] credit_count;
  logic                       take;

  logic                       d1_valid_q;
  source_e                    d1_source_q;
  logic      [TagIdxBits-1:0] d1_tag_q;
  logic      [TagIdxBits-1:0] d1_primary_q;
  logic                       d1_failed_q;
  logic                       d1_decerr_q;
  hit_t                       d1_hit_q;
  logic                       d1_pending_q;
  fill_idx_t                  d1_fill_q;
  logic                       d1_gen_q;

  logic      [TagIdxBits-1:0] read_tag;
  logic      [TagIdxBits-1:0] data_tag;

  // A waiter is eligible once its primary's read has returned
  assign request[SourceHit] = hit_valid;
  assign request[SourceReady] = ready_valid;
  assign request[SourceMerge] = merge_valid &&
                                (data_valid_i[merge_head.primary] || failed_i[merge_head.primary]);
  assign request[SourceWoken] = Fills && woken_valid_i;

  // The credit of an entry in the dispatch register is not taken yet
  assign credit_ok = credit_count > CreditBits'(d1_valid_q);
  assign pop = grant_valid && credit_ok && interval_ok;

  assign hit_pop = pop && grant[SourceHit];
  assign ready_pop = pop && grant[SourceReady];
  assign merge_pop = pop && grant[SourceMerge];
  assign woken_pop_o = pop && grant[SourceWoken];

  assign read_tag = grant[SourceMerge] ? merge_head.waiter :
                    grant[SourceWoken] ? woken_tag_i : ready_head;
  assign data_tag = grant[SourceMerge] ? merge_head.primary :
                    grant[SourceWoken] ? woken_tag_i : ready_head;

  ksv_rr_arb #(
      .N(4)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (request),
      .accept_i(pop),
      .gnt_o   (grant),
      .valid_o (grant_valid)
  );

  if (Interval > 1) begin : gen_interval
    logic [$clog2(Interval)-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (pop) begin
        wait_q <= $clog2(Interval)'(Interval - 1);
      end else if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
    end

    assign interval_ok = (wait_q == '0);
  end else begin : gen_every_cycle
    assign interval_ok = 1'b1;
  end

  // RAM COPIES
  context_t               ctx_rd;
  logic     [WitBits-1:0] wit_rd;
  context_t               ctx_wr;

  assign ctx_wr = '{
          row: ctx_entry_i.row,
          matrix: ctx_entry_i.matrix,
          half: ctx_entry_i.column[0],
          coef: ctx_entry_i.coef[CoefBits-1:0]
      };

  ksv_ram_1r1w #(
      .Depth      (NumTags),
      .Width      ($bits(context_t)),
      .FlopMaxBits(FlopMaxBits)
  ) u_context_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ctx_wr_i),
      .wr_addr_i(ctx_tag_i),
      .wr_data_i(ctx_wr),
      .rd_en_i  (pop && !grant[SourceHit]),
      .rd_addr_i(read_tag),
      .rd_data_o(ctx_rd)
  );

  ksv_ram_1r1w #(
      .Depth      (NumTags),
      .Width      (WitBits),
      .FlopMaxBits(FlopMaxBits)
  ) u_witness_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wit_wr_i),
      .wr_addr_i(wit_tag_i),
      .wr_data_i(wit_data_i),
      .rd_en_i  (pop && !grant[SourceHit]),
      .rd_addr_i(data_tag),
      .rd_data_o(wit_rd)
  );

  // DISPATCH REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q   <= 1'b0;
      d1_source_q  <= SourceHit;
      d1_tag_q     <= '0;
      d1_primary_q <= '0;
      d1_failed_q  <= 1'b0;
      d1_decerr_q  <= 1'b0;
      d1_hit_q     <= '0;
      d1_pending_q <= 1'b0;
      d1_fill_q    <= '0;
      d1_gen_q     <= 1'b0;
    end else begin
      d1_valid_q <= pop;
      if (pop) begin
        d1_source_q  <= grant[SourceMerge] ? SourceMerge :
                        grant[SourceWoken] ? SourceWoken :
                        grant[SourceReady] ? SourceReady : SourceHit;
        d1_tag_q <= read_tag;
        d1_primary_q <= data_tag;
        d1_failed_q <= !grant[SourceHit] && failed_i[data_tag];
        d1_decerr_q <= decerr_i[data_tag];
        d1_hit_q <= hit_head;
        d1_pending_q <= Fills && !grant[SourceHit] && tag_pending_i[read_tag];
        d1_fill_q <= tag_fill_i[read_tag];
        d1_gen_q <= tag_gen_i[read_tag];
      end
    end
  end

  // DECIDE
  row_t    d1_row;
  matrix_e d1_matrix;
  logic [CoefBits-1:0] d1_coef;
  logic [ElemWidth-1:0] d1_elem;
  logic    d1_killed;
  logic    d1_from_tag;
  logic    d1_fill_failed;
  logic [CoefBits-1:0] d1_tag_coef;

  assign d1_from_tag    = (d1_source_q != SourceHit);
  assign d1_row         = d1_from_tag ? ctx_rd.row : d1_hit_q.row;
  assign d1_matrix      = d1_from_tag ? ctx_rd.matrix : d1_hit_q.matrix;
  assign d1_tag_coef    = d1_pending_q ? CoefBits'(buf_value_i[d1_fill_q]) : ctx_rd.coef;
  assign d1_coef        = d1_from_tag ? d1_tag_coef : d1_hit_q.coef;
  assign d1_fill_failed = d1_pending_q && buf_failed_i[d1_fill_q];
  assign d1_killed      = d1_row >= kill_row_i;

  if (Cache) begin : gen_half
    assign d1_elem = !d1_from_tag ? d1_hit_q.elem :
                     ctx_rd.half  ? wit_rd[WitBits-1:ElemWidth] : wit_rd[ElemWidth-1:0];
  end else begin : gen_whole
    assign d1_elem = d1_from_tag ? wit_rd : d1_hit_q.elem;

    // verilator lint_off UNUSEDSIGNAL
    // The witness RAM already holds the entry's own element.
    logic unused_half;
    assign unused_half = ctx_rd.half;
    // verilator lint_on UNUSEDSIGNAL
  end

  // A tag of a failed fill is discarded silently, ksv_coef reports the row
  assign take           = d1_valid_q && !d1_failed_q && !d1_killed && !d1_fill_failed;

  assign done_o         = d1_valid_q && d1_from_tag;
  assign done_tag_o     = d1_tag_q;
  assign done_waiter_o  = (d1_source_q == SourceMerge);
  assign done_primary_o = d1_primary_q;
  assign release_o      = done_o && d1_pending_q;
  assign release_fill_o = d1_fill_q;

  // A failed read is reported with the row of every entry that needed it,
  // so the lowest row among a primary and its waiters is among the reports.
  assign err_o          = d1_valid_q && d1_failed_q;
  assign err_row_o      = d1_row;
  assign err_code_o     = d1_decerr_q ? StatusWitnessDecerr : StatusWitnessSlverr;

  ksv_credit #(
      .Max(Credits)
  ) u_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (take),
      .give_i (credit_i),
      .avail_o(credit_avail),
      .full_o (credit_full),
      .count_o(credit_count)
  );

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_o <= 1'b0;
      mul_coef_o  <= '0;
      mul_elem_o  <= '0;
      mul_meta_o  <= '0;
    end else begin
      mul_valid_o <= take;
      if (take) begin
        mul_coef_o <= d1_coef;
        mul_elem_o <= d1_elem;
        mul_meta_o <= '{row: d1_row, matrix: d1_matrix};
      end
    end
  end

  assign idle_o = !ready_valid && !merge_valid && !hit_valid && !d1_valid_q && !mul_valid_o &&
                  credit_full;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_ready_never_full;
    @(posedge clk_i) disable iff (!rst_ni) ready_push_i |-> ready_in_ready;
  endproperty
  assert property (p_ready_never_full);

  property p_merge_never_full;
    @(posedge clk_i) disable iff (!rst_ni) merge_push_i |-> merge_in_ready;
  endproperty
  assert property (p_merge_never_full);

  property p_hit_push_ready;
    @(posedge clk_i) disable iff (!rst_ni) hit_push_i |-> hit_ready_o;
  endproperty
  assert property (p_hit_push_ready);

  property p_take_with_credit;
    @(posedge clk_i) disable iff (!rst_ni) take |-> credit_avail;
  endproperty
  assert property (p_take_with_credit);

  property p_interval;
    @(posedge clk_i) disable iff (!rst_ni) mul_valid_o && (Interval > 1) |=> !mul_valid_o;
  endproperty
  assert property (p_interval);

  property p_waiter_has_data;
    @(posedge clk_i) disable iff (!rst_ni)
      merge_pop |-> data_valid_i[merge_head.primary] || failed_i[merge_head.primary];
  endproperty
  assert property (p_waiter_has_data);

  property p_ready_has_data;
    @(posedge clk_i) disable iff (!rst_ni)
      ready_pop |-> data_valid_i[ready_head] || failed_i[ready_head];
  endproperty
  assert property (p_ready_has_data);

  // The buffer keeps this allocation's result until its tags are released
  property p_fill_held;
    @(posedge clk_i) disable iff (!rst_ni)
      d1_valid_q && d1_pending_q && !d1_failed_q |->
        buf_valid_i[d1_fill_q] && buf_gen_i[d1_fill_q] == d1_gen_q;
  endproperty
  assert property (p_fill_held);

  property p_woken_returned;
    @(posedge clk_i) disable iff (!rst_ni)
      woken_pop_o |-> data_valid_i[woken_tag_i] && tag_pending_i[woken_tag_i];
  endproperty
  assert property (p_woken_returned);

  property p_pending_path;
    @(posedge clk_i) disable iff (!rst_ni)
      pop && !grant[SourceHit] |-> Fills || !tag_pending_i[read_tag];
  endproperty
  assert property (p_pending_path);

  // One access per RAM port and cycle
  property p_ram_ports;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {hit_pop, ready_pop, merge_pop, woken_pop_o}
    );
  endproperty
  assert property (p_ram_ports);
`endif

endmodule
