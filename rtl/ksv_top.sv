// Kanazawa-SpMV top level: R1CS sparse matrix-vector engine.
module ksv_top
  import ksv_pkg::*;
#(
    parameter ksv_cfg_t Cfg        = KsvFullCfg,
    parameter type      apb_req_t  = ksv_pkg::apb_req_t,
    parameter type      apb_rsp_t  = ksv_pkg::apb_rsp_t,
    parameter type      axi_req_t  = ksv_pkg::axi_rd_req_t,
    parameter type      axi_rsp_t  = ksv_pkg::axi_rd_rsp_t,
    parameter type      axis_req_t = ksv_pkg::axis_req_t,
    parameter type      axis_rsp_t = ksv_pkg::axis_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    output axi_req_t axi0_req_o,
    input  axi_rsp_t axi0_rsp_i,
    output axi_req_t axi1_req_o,
    input  axi_rsp_t axi1_rsp_i,

    output axis_req_t axis_a_req_o,
    input  axis_rsp_t axis_a_rsp_i,
    output axis_req_t axis_b_req_o,
    input  axis_rsp_t axis_b_rsp_i,
    output axis_req_t axis_c_req_o,
    input  axis_rsp_t axis_c_rsp_i
);

  // RESET
  logic rst_n;

  ksv_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // JOB CONTROL
  ksv_job_t   job;
  logic       job_start;
  row_t       kill_row;
  logic       abort;
  row_t       acc_head;
  ksv_err_t   struct_err;
  ksv_err_t   coef_err;
  ksv_err_t   gather_err;
  ksv_err_t   acc_err;
  logic       struct_idle;
  logic       coef_idle;
  logic       gather_idle;
  logic       acc_idle;
  logic       out_idle;
  ksv_check_t check;

  // Performance events
  logic       perf_nonzero;
  logic       perf_wit_read;
  logic       perf_cache_lookup;
  logic       perf_cache_hit;
  logic       perf_cache_merge;
  logic       perf_coef_lookup;
  logic       perf_coef_miss;
  logic       perf_out_stall;

  ksv_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (apb_rsp_o),
      .irq_o              (irq_o),
      .job_o              (job),
      .job_start_o        (job_start),
      .kill_row_o         (kill_row),
      .abort_o            (abort),
      .struct_err_i       (struct_err),
      .coef_err_i         (coef_err),
      .gather_err_i       (gather_err),
      .acc_err_i          (acc_err),
      .struct_idle_i      (struct_idle),
      .coef_idle_i        (coef_idle),
      .gather_idle_i      (gather_idle),
      .acc_idle_i         (acc_idle),
      .out_idle_i         (out_idle),
      .acc_head_i         (acc_head),
      .check_i            (check),
      .perf_nonzero_i     (perf_nonzero),
      .perf_wit_read_i    (perf_wit_read),
      .perf_cache_lookup_i(perf_cache_lookup),
      .perf_cache_hit_i   (perf_cache_hit),
      .perf_cache_merge_i (perf_cache_merge),
      .perf_coef_lookup_i (perf_coef_lookup),
      .perf_coef_miss_i   (perf_coef_miss),
      .perf_out_stall_i   (perf_out_stall)
  );

  // PORT 0: STRUCTURE AND TABLE FILLS
  axi_req_t struct_axi_req;
  axi_rsp_t struct_axi_rsp;
  axi_req_t coef_axi_req;
  axi_rsp_t coef_axi_rsp;

  ksv_axi_rd_mux #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_port0_mux (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .struct_req_i(struct_axi_req),
      .struct_rsp_o(struct_axi_rsp),
      .coef_req_i  (coef_axi_req),
      .coef_rsp_o  (coef_axi_rsp),
      .axi_req_o   (axi0_req_o),
      .axi_rsp_i   (axi0_rsp_i)
  );

  // STRUCTURE FETCH
  ksv_row_open_t row_open;
  logic          row_open_valid;
  logic          row_open_ready;
  ksv_count_t    count;
  logic          count_valid;
  ksv_entry_t    entry;
  logic          entry_valid;
  logic          entry_ready;

  ksv_struct #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_struct (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .job_i           (job),
      .job_start_i     (job_start),
      .kill_row_i      (kill_row),
      .axi_req_o       (struct_axi_req),
      .axi_rsp_i       (struct_axi_rsp),
      .row_open_o      (row_open),
      .row_open_valid_o(row_open_valid),
      .row_open_ready_i(row_open_ready),
      .count_o         (count),
      .count_valid_o   (count_valid),
      .entry_o         (entry),
      .entry_valid_o   (entry_valid),
      .entry_ready_i   (entry_ready),
      .err_o           (struct_err),
      .idle_o          (struct_idle),
      .perf_nonzero_o  (perf_nonzero)
  );

  // COEFFICIENT DECODE
  ksv_centry_t            centry;
  logic                   centry_valid;
  logic                   centry_ready;
  ksv_fill_result_t       fill_result;
  logic                   fill_result_valid;
  logic             [1:0] fill_release;
  fill_idx_t        [1:0] fill_release_id;

  ksv_coef #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_coef (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .job_i              (job),
      .job_start_i        (job_start),
      .kill_row_i         (kill_row),
      .entry_i            (entry),
      .entry_valid_i      (entry_valid),
      .entry_ready_o      (entry_ready),
      .axi_req_o          (coef_axi_req),
      .axi_rsp_i          (coef_axi_rsp),
      .centry_o           (centry),
      .centry_valid_o     (centry_valid),
      .centry_ready_i     (centry_ready),
      .fill_result_o      (fill_result),
      .fill_result_valid_o(fill_result_valid),
      .fill_release_i     (fill_release),
      .fill_release_id_i  (fill_release_id),
      .err_o              (coef_err),
      .idle_o             (coef_idle),
      .perf_coef_lookup_o (perf_coef_lookup),
      .perf_coef_miss_o   (perf_coef_miss)
  );

  // WITNESS GATHER
  logic          small_in_valid;
  small_coef_t   small_in_coef;
  elem_t         small_in_elem;
  ksv_mul_meta_t small_in_meta;
  logic          mont_in_valid;
  elem_t         mont_in_coef;
  elem_t         mont_in_elem;
  ksv_mul_meta_t mont_in_meta;
  logic          small_credit;
  logic          mont_credit;

  ksv_gather #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_gather (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .job_i              (job),
      .job_start_i        (job_start),
      .kill_row_i         (kill_row),
      .centry_i           (centry),
      .centry_valid_i     (centry_valid),
      .centry_ready_o     (centry_ready),
      .fill_result_i      (fill_result),
      .fill_result_valid_i(fill_result_valid),
      .fill_release_o     (fill_release),
      .fill_release_id_o  (fill_release_id),
      .axi_req_o          (axi1_req_o),
      .axi_rsp_i          (axi1_rsp_i),
      .small_valid_o      (small_in_valid),
      .small_coef_o       (small_in_coef),
      .small_elem_o       (small_in_elem),
      .small_meta_o       (small_in_meta),
      .mont_valid_o       (mont_in_valid),
      .mont_coef_o        (mont_in_coef),
      .mont_elem_o        (mont_in_elem),
      .mont_meta_o        (mont_in_meta),
      .small_credit_i     (small_credit),
      .mont_credit_i      (mont_credit),
      .err_o              (gather_err),
      .idle_o             (gather_idle),
      .perf_wit_read_o    (perf_wit_read),
      .perf_cache_lookup_o(perf_cache_lookup),
      .perf_cache_hit_o   (perf_cache_hit),
      .perf_cache_merge_o (perf_cache_merge)
  );

  // MULTIPLIERS
  logic          small_out_valid;
  elem_t         small_out_value;
  ksv_mul_meta_t small_out_meta;
  logic          mont_out_valid;
  elem_t         mont_out_value;
  ksv_mul_meta_t mont_out_meta;

  ksv_small #(
      .ElemWidth(Cfg.ElemWidth),
      .meta_t   (ksv_mul_meta_t)
  ) u_small (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .in_valid_i  (small_in_valid),
      .coef_i      (small_in_coef),
      .elem_i      (small_in_elem[Cfg.ElemWidth-1:0]),
      .meta_i      (small_in_meta),
      .modulus_i   (job.ctx.modulus[Cfg.ElemWidth-1:0]),
      .barrett_mu_i(job.ctx.barrett_mu),
      .nbits_i     (job.ctx.nbits),
      .out_valid_o (small_out_valid),
      .result_o    (small_out_value[Cfg.ElemWidth-1:0]),
      .meta_o      (small_out_meta)
  );

  ksv_mont #(
      .ElemWidth(Cfg.ElemWidth),
      .meta_t   (ksv_mul_meta_t)
  ) u_mont (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (mont_in_valid),
      .a_i        (mont_in_coef[Cfg.ElemWidth-1:0]),
      .b_i        (mont_in_elem[Cfg.ElemWidth-1:0]),
      .addend_i   ('0),
      .meta_i     (mont_in_meta),
      .modulus_i  (job.ctx.modulus[Cfg.ElemWidth-1:0]),
      .ninv_i     (job.ctx.mont_ninv),
      .out_valid_o(mont_out_valid),
      .result_o   (mont_out_value[Cfg.ElemWidth-1:0]),
      .meta_o     (mont_out_meta)
  );

  if (Cfg.ElemWidth < ElemBits) begin : gen_narrow_products
    assign small_out_value[ElemBits-1:Cfg.ElemWidth] = '0;
    assign mont_out_value[ElemBits-1:Cfg.ElemWidth]  = '0;
  end

  // ACCUMULATION
  ksv_row_out_t row_out;
  logic         row_push;
  logic         row_room;

  ksv_acc #(
      .Cfg(Cfg)
  ) u_acc (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .job_i           (job),
      .job_start_i     (job_start),
      .kill_row_i      (kill_row),
      .abort_i         (abort),
      .row_open_i      (row_open),
      .row_open_valid_i(row_open_valid),
      .row_open_ready_o(row_open_ready),
      .count_i         (count),
      .count_valid_i   (count_valid),
      .small_valid_i   (small_out_valid),
      .small_value_i   (small_out_value),
      .small_meta_i    (small_out_meta),
      .mont_valid_i    (mont_out_valid),
      .mont_value_i    (mont_out_value),
      .mont_meta_i     (mont_out_meta),
      .small_credit_o  (small_credit),
      .mont_credit_o   (mont_credit),
      .row_o           (row_out),
      .row_push_o      (row_push),
      .row_room_i      (row_room),
      .head_o          (acc_head),
      .err_o           (acc_err),
      .idle_o          (acc_idle)
  );

  // OUTPUT STREAMS AND CHECKER
  ksv_out #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .job_i           (job),
      .job_start_i     (job_start),
      .row_i           (row_out),
      .row_push_i      (row_push),
      .row_room_o      (row_room),
      .axis_a_req_o    (axis_a_req_o),
      .axis_a_rsp_i    (axis_a_rsp_i),
      .axis_b_req_o    (axis_b_req_o),
      .axis_b_rsp_i    (axis_b_rsp_i),
      .axis_c_req_o    (axis_c_req_o),
      .axis_c_rsp_i    (axis_c_rsp_i),
      .check_o         (check),
      .idle_o          (out_idle),
      .perf_out_stall_o(perf_out_stall)
  );

endmodule
