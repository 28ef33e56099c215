// Layout wrapper of ksv_regs in a reduced configuration of the full or lite build.
module ksv_regs_pnr
  import ksv_pkg::*;
  import ksv_regs_pkg::*;
#(
    parameter bit Lite = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic irq_o,
    output ksv_job_t job_o,
    output logic job_start_o,
    output row_t kill_row_o,
    output logic abort_o,
    input ksv_err_t struct_err_i,
    input ksv_err_t coef_err_i,
    input ksv_err_t gather_err_i,
    input ksv_err_t acc_err_i,
    input logic struct_idle_i,
    input logic coef_idle_i,
    input logic gather_idle_i,
    input logic acc_idle_i,
    input logic out_idle_i,
    input row_t acc_head_i,
    input ksv_check_t check_i,
    input logic perf_nonzero_i,
    input logic perf_wit_read_i,
    input logic perf_cache_lookup_i,
    input logic perf_cache_hit_i,
    input logic perf_cache_merge_i,
    input logic perf_coef_lookup_i,
    input logic perf_coef_miss_i,
    input logic perf_out_stall_i
);

  function automatic ksv_cfg_t layout_cfg(ksv_cfg_t build_cfg);
    ksv_cfg_t cfg = build_cfg;
    cfg.NumContexts = 2;
    return cfg;
  endfunction

  localparam ksv_cfg_t Cfg = layout_cfg(Lite ? KsvLiteCfg : KsvFullCfg);

  ksv_regs #(
      .Cfg(Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .irq_o(irq_o),
      .job_o(job_o),
      .job_start_o(job_start_o),
      .kill_row_o(kill_row_o),
      .abort_o(abort_o),
      .struct_err_i(struct_err_i),
      .coef_err_i(coef_err_i),
      .gather_err_i(gather_err_i),
      .acc_err_i(acc_err_i),
      .struct_idle_i(struct_idle_i),
      .coef_idle_i(coef_idle_i),
      .gather_idle_i(gather_idle_i),
      .acc_idle_i(acc_idle_i),
      .out_idle_i(out_idle_i),
      .acc_head_i(acc_head_i),
      .check_i(check_i),
      .perf_nonzero_i(perf_nonzero_i),
      .perf_wit_read_i(perf_wit_read_i),
      .perf_cache_lookup_i(perf_cache_lookup_i),
      .perf_cache_hit_i(perf_cache_hit_i),
      .perf_cache_merge_i(perf_cache_merge_i),
      .perf_coef_lookup_i(perf_coef_lookup_i),
      .perf_coef_miss_i(perf_coef_miss_i),
      .perf_out_stall_i(perf_out_stall_i)
  );

endmodule
