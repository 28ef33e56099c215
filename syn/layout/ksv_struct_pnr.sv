// Layout wrapper of ksv_struct in a reduced configuration of the full or lite build.
module ksv_struct_pnr
  import ksv_pkg::*;
#(
    parameter  bit          Lite     = 1'b0,
    localparam int unsigned BeatBits = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input ksv_job_t job_i,
    input logic job_start_i,
    input row_t kill_row_i,
    output axi_rd_req_t axi_req_o,
    input logic axi_ar_ready_i,
    input logic [AxiIdBits-1:0] axi_r_id_i,
    input logic [BeatBits-1:0] axi_r_data_i,
    input logic [1:0] axi_r_resp_i,
    input logic axi_r_last_i,
    input logic axi_r_valid_i,
    output ksv_row_open_t row_open_o,
    output logic row_open_valid_o,
    input logic row_open_ready_i,
    output ksv_count_t count_o,
    output logic count_valid_o,
    output ksv_entry_t entry_o,
    output logic entry_valid_o,
    input logic entry_ready_i,
    output ksv_err_t err_o,
    output logic idle_o,
    output logic perf_nonzero_o
);

  function automatic ksv_cfg_t layout_cfg(ksv_cfg_t build_cfg);
    ksv_cfg_t cfg = build_cfg;
    cfg.StructBursts = 8;
    cfg.NumOpenRows  = 64;
    return cfg;
  endfunction

  localparam ksv_cfg_t Cfg = layout_cfg(Lite ? KsvLiteCfg : KsvFullCfg);

  // NARROW PORT 0
  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [BeatBits-1:0]  data;
    logic [1:0]           resp;
    logic                 last;
  } narrow_r_t;

  typedef struct packed {
    logic      ar_ready;
    narrow_r_t r;
    logic      r_valid;
  } narrow_rsp_t;

  narrow_rsp_t axi_rsp;

  assign axi_rsp.ar_ready = axi_ar_ready_i;
  assign axi_rsp.r.id     = axi_r_id_i;
  assign axi_rsp.r.data   = axi_r_data_i;
  assign axi_rsp.r.resp   = axi_r_resp_i;
  assign axi_rsp.r.last   = axi_r_last_i;
  assign axi_rsp.r_valid  = axi_r_valid_i;

  ksv_struct #(
      .Cfg(Cfg),
      .axi_req_t(axi_rd_req_t),
      .axi_rsp_t(narrow_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_i(job_i),
      .job_start_i(job_start_i),
      .kill_row_i(kill_row_i),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp),
      .row_open_o(row_open_o),
      .row_open_valid_o(row_open_valid_o),
      .row_open_ready_i(row_open_ready_i),
      .count_o(count_o),
      .count_valid_o(count_valid_o),
      .entry_o(entry_o),
      .entry_valid_o(entry_valid_o),
      .entry_ready_i(entry_ready_i),
      .err_o(err_o),
      .idle_o(idle_o),
      .perf_nonzero_o(perf_nonzero_o)
  );

endmodule
