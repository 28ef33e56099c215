// Synthesis wrapper of ksv_ntt_regs in the shipped or the test configuration.
module ksv_ntt_regs_syn
  import ksv_ntt_pkg::*;
#(
    parameter bit Test = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input ksv_pkg::apb_req_t apb_req_i,
    output ksv_pkg::apb_rsp_t apb_rsp_o,
    output logic irq_o,
    output ksv_ntt_job_t job_o,
    output logic job_valid_o,
    input logic job_ready_i,
    output logic abort_o,
    input ksv_ntt_record_t record_i,
    input logic record_valid_i,
    input ksv_ntt_perf_t perf_i
);

  localparam ksv_ntt_cfg_t Cfg = Test ? KsvNttTestCfg : KsvNttCfg;

  ksv_ntt_regs #(
      .Cfg      (Cfg),
      .apb_req_t(ksv_pkg::apb_req_t),
      .apb_rsp_t(ksv_pkg::apb_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .irq_o(irq_o),
      .job_o(job_o),
      .job_valid_o(job_valid_o),
      .job_ready_i(job_ready_i),
      .abort_o(abort_o),
      .record_i(record_i),
      .record_valid_i(record_valid_i),
      .perf_i(perf_i)
  );

endmodule
