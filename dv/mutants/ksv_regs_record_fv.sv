// Proof that the job queue output still holds the running job when its completion record is written.
module ksv_regs_record_fv
  import ksv_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input apb_req_t   apb_req_i,
  input ksv_err_t   struct_err_i,
  input ksv_err_t   coef_err_i,
  input ksv_err_t   gather_err_i,
  input ksv_err_t   acc_err_i,
  input logic [4:0] idle_i,
  input row_t       acc_head_i,
  input ksv_check_t check_i,
  input logic [7:0] perf_i
);

  // DUT
  apb_rsp_t apb_rsp;
  logic     irq;
  ksv_job_t job;
  logic     job_start;
  row_t     kill_row;
  logic     abort;

  ksv_regs u_regs (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .apb_req_i          (apb_req_i),
    .apb_rsp_o          (apb_rsp),
    .irq_o              (irq),
    .job_o              (job),
    .job_start_o        (job_start),
    .kill_row_o         (kill_row),
    .abort_o            (abort),
    .struct_err_i       (struct_err_i),
    .coef_err_i         (coef_err_i),
    .gather_err_i       (gather_err_i),
    .acc_err_i          (acc_err_i),
    .struct_idle_i      (idle_i[0]),
    .coef_idle_i        (idle_i[1]),
    .gather_idle_i      (idle_i[2]),
    .acc_idle_i         (idle_i[3]),
    .out_idle_i         (idle_i[4]),
    .acc_head_i         (acc_head_i),
    .check_i            (check_i),
    .perf_nonzero_i     (perf_i[0]),
    .perf_wit_read_i    (perf_i[1]),
    .perf_cache_lookup_i(perf_i[2]),
    .perf_cache_hit_i   (perf_i[3]),
    .perf_cache_merge_i (perf_i[4]),
    .perf_coef_lookup_i (perf_i[5]),
    .perf_coef_miss_i   (perf_i[6]),
    .perf_out_stall_i   (perf_i[7])
  );

  // RESET
  // Reset is applied in the first cycle and is free afterwards.
  logic started_q;

  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (started_q || !rst_ni);
  end

  // PROPERTY
  always_comb begin
    if (rst_ni && u_regs.u_seq.record_valid_o) begin
      assert (u_regs.u_seq.desc_i.job_id == u_regs.u_seq.job_q.desc.job_id);
    end
    if (rst_ni) begin
      cover (u_regs.u_seq.record_valid_o);
    end
  end

endmodule
