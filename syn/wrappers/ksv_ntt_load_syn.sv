// Synthesis wrapper of ksv_ntt_load in the shipped or the test configuration.
module ksv_ntt_load_syn
  import ksv_ntt_pkg::*;
#(
    parameter bit Test = 1'b0,

    localparam ksv_ntt_cfg_t Cfg = Test ? KsvNttTestCfg : KsvNttCfg,
    localparam int unsigned  T   = Cfg.TileLog,
    localparam int unsigned  W   = Cfg.ElemWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input ksv_ntt_xfer_cmd_t cmd_i,
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    output ksv_pkg::axi_rd_req_t axi_req_o,
    input ksv_pkg::axi_rd_rsp_t axi_rsp_i,
    output buf_idx_t wr_buffer_o,
    output logic [1:0] wr_en_o,
    output logic [1:0][T-1:0] wr_addr_o,
    output logic [1:0][W-1:0] wr_data_o,
    output logic [W-1:0] sc_elem_o,
    output ksv_ntt_ld_meta_t sc_meta_o,
    output logic sc_valid_o,
    input logic sc_ready_i,
    input logic [W-1:0] sc_result_i,
    input ksv_ntt_ld_meta_t sc_result_meta_i,
    input logic sc_result_valid_i,
    output logic sc_result_ready_o,
    output logic done_o,
    output buf_idx_t done_buffer_o,
    output ksv_ntt_event_t event_o,
    input logic abandon_i,
    output logic idle_o
);

  ksv_ntt_load #(
      .Cfg(Cfg),
      .axi_req_t(ksv_pkg::axi_rd_req_t),
      .axi_rsp_t(ksv_pkg::axi_rd_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cmd_i(cmd_i),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .wr_buffer_o(wr_buffer_o),
      .wr_en_o(wr_en_o),
      .wr_addr_o(wr_addr_o),
      .wr_data_o(wr_data_o),
      .sc_elem_o(sc_elem_o),
      .sc_meta_o(sc_meta_o),
      .sc_valid_o(sc_valid_o),
      .sc_ready_i(sc_ready_i),
      .sc_result_i(sc_result_i),
      .sc_result_meta_i(sc_result_meta_i),
      .sc_result_valid_i(sc_result_valid_i),
      .sc_result_ready_o(sc_result_ready_o),
      .done_o(done_o),
      .done_buffer_o(done_buffer_o),
      .event_o(event_o),
      .abandon_i(abandon_i),
      .idle_o(idle_o)
  );

endmodule
