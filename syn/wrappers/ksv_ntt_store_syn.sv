// Synthesis wrapper of ksv_ntt_store in the shipped or the test configuration.
module ksv_ntt_store_syn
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
    output buf_idx_t rd_buffer_o,
    output logic [1:0] rd_en_o,
    output logic [1:0][T-1:0] rd_addr_o,
    input logic [1:0][W-1:0] rd_data_i,
    output logic [W-1:0] sc_elem_o,
    output ksv_ntt_st_meta_t sc_meta_o,
    output logic sc_valid_o,
    input logic sc_ready_i,
    input logic [W-1:0] sc_result_i,
    input ksv_ntt_st_meta_t sc_result_meta_i,
    input logic sc_result_valid_i,
    output logic sc_result_ready_o,
    output axi_wr_req_t axi_req_o,
    input axi_wr_rsp_t axi_rsp_i,
    output logic read_done_o,
    output buf_idx_t read_done_buffer_o,
    output logic aw_done_o,
    output logic acked_o,
    output ksv_ntt_event_t event_o,
    input logic abandon_i,
    output logic idle_o
);

  ksv_ntt_store #(
      .Cfg(Cfg),
      .axi_req_t(axi_wr_req_t),
      .axi_rsp_t(axi_wr_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cmd_i(cmd_i),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .rd_buffer_o(rd_buffer_o),
      .rd_en_o(rd_en_o),
      .rd_addr_o(rd_addr_o),
      .rd_data_i(rd_data_i),
      .sc_elem_o(sc_elem_o),
      .sc_meta_o(sc_meta_o),
      .sc_valid_o(sc_valid_o),
      .sc_ready_i(sc_ready_i),
      .sc_result_i(sc_result_i),
      .sc_result_meta_i(sc_result_meta_i),
      .sc_result_valid_i(sc_result_valid_i),
      .sc_result_ready_o(sc_result_ready_o),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .read_done_o(read_done_o),
      .read_done_buffer_o(read_done_buffer_o),
      .aw_done_o(aw_done_o),
      .acked_o(acked_o),
      .event_o(event_o),
      .abandon_i(abandon_i),
      .idle_o(idle_o)
  );

endmodule
