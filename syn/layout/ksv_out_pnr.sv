// Layout wrapper of ksv_out in a reduced configuration of the full or lite build.
module ksv_out_pnr
  import ksv_pkg::*;
#(
    parameter bit Lite = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input ksv_job_t job_i,
    input logic job_start_i,
    input ksv_row_out_t row_i,
    input logic row_push_i,
    output logic row_room_o,
    output axis_req_t axis_a_req_o,
    input axis_rsp_t axis_a_rsp_i,
    output axis_req_t axis_b_req_o,
    input axis_rsp_t axis_b_rsp_i,
    output axis_req_t axis_c_req_o,
    input axis_rsp_t axis_c_rsp_i,
    output ksv_check_t check_o,
    output logic idle_o,
    output logic perf_out_stall_o
);

  function automatic ksv_cfg_t layout_cfg(ksv_cfg_t build_cfg);
    ksv_cfg_t cfg = build_cfg;
    // A buffered row is 65 bits at ElemWidth 32, so 64 rows is the least depth at which the
    // stream buffers stay in macros. That is twice the full depth.
    cfg.OutDepth = 64;
    cfg.ElemWidth = 32;
    return cfg;
  endfunction

  localparam ksv_cfg_t Cfg = layout_cfg(Lite ? KsvLiteCfg : KsvFullCfg);

  ksv_out #(
      .Cfg(Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_i(job_i),
      .job_start_i(job_start_i),
      .row_i(row_i),
      .row_push_i(row_push_i),
      .row_room_o(row_room_o),
      .axis_a_req_o(axis_a_req_o),
      .axis_a_rsp_i(axis_a_rsp_i),
      .axis_b_req_o(axis_b_req_o),
      .axis_b_rsp_i(axis_b_rsp_i),
      .axis_c_req_o(axis_c_req_o),
      .axis_c_rsp_i(axis_c_rsp_i),
      .check_o(check_o),
      .idle_o(idle_o),
      .perf_out_stall_o(perf_out_stall_o)
  );

endmodule
