// Layout wrapper of ksv_coef in a reduced configuration of the full or lite build.
module ksv_coef_pnr
  import ksv_pkg::*;
  import ksv_layout_pkg::*;
#(
    parameter bit Lite = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input ksv_job_t job_i,
    input logic job_start_i,
    input row_t kill_row_i,
    input ksv_entry_t entry_i,
    input logic entry_valid_i,
    output logic entry_ready_o,
    output axi_rd_req_t axi_req_o,
    input axi_rd_rsp_t axi_rsp_i,
    output ksv_centry_t centry_o,
    output logic centry_valid_o,
    input logic centry_ready_i,
    output ksv_fill_result_t fill_result_o,
    output logic fill_result_valid_o,
    input logic [1:0] fill_release_i,
    input fill_idx_t [1:0] fill_release_id_i,
    output ksv_err_t err_o,
    output logic idle_o,
    output logic perf_coef_lookup_o,
    output logic perf_coef_miss_o
);

  localparam ksv_cfg_t Cfg = coef_layout_cfg(Lite);

  ksv_coef #(
      .Cfg(Cfg),
      .RamFlopMaxBits(CoefRamFlopMaxBits),
      .NumFills(CoefFills),
      .axi_req_t(axi_rd_req_t),
      .axi_rsp_t(axi_rd_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_i(job_i),
      .job_start_i(job_start_i),
      .kill_row_i(kill_row_i),
      .entry_i(entry_i),
      .entry_valid_i(entry_valid_i),
      .entry_ready_o(entry_ready_o),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .centry_o(centry_o),
      .centry_valid_o(centry_valid_o),
      .centry_ready_i(centry_ready_i),
      .fill_result_o(fill_result_o),
      .fill_result_valid_o(fill_result_valid_o),
      .fill_release_i(fill_release_i),
      .fill_release_id_i(fill_release_id_i),
      .err_o(err_o),
      .idle_o(idle_o),
      .perf_coef_lookup_o(perf_coef_lookup_o),
      .perf_coef_miss_o(perf_coef_miss_o)
  );

endmodule
