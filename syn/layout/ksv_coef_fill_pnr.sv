// Layout wrapper of ksv_coef_fill as it sits in the ksv_coef layout.
module ksv_coef_fill_pnr
  import ksv_pkg::*;
  import ksv_coef_pkg::*;
  import ksv_layout_pkg::*;
#(
    parameter bit Lite = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                             miss_valid_i,
    input  logic                                             miss_any_i,
    input  table_idx_t                                       miss_index_i,
    input  row_t                                             miss_row_i,
    input  addr_t                                            miss_addr_i,
    output logic                                             bypass_o,
    output logic       [coef_layout_cfg(Lite).ElemWidth-1:0] bypass_data_o,
    output logic                                             pending_o,
    output fill_id_t                                         pending_id_o,
    output logic                                             pending_gen_o,
    output logic                                             drop_o,
    output logic                                             stall_o,

    input logic       s1_table_i,
    input table_idx_t s1_index_i,
    input logic       s2_table_i,
    input table_idx_t s2_index_i,

    input  fill_id_t head_fill_i,
    output logic     head_failed_o,
    input  logic     give_back_i,
    input  fill_id_t give_back_id_i,

    input logic     [1:0] release_i,
    input fill_id_t [1:0] release_id_i,

    output ksv_fill_result_t result_o,
    output logic             result_valid_o,

    output logic                                             wr_req_o,
    output table_idx_t                                       wr_index_o,
    output logic       [coef_layout_cfg(Lite).ElemWidth-1:0] wr_data_o,
    input  logic                                             wr_done_i,

    output axi_ar_t                        ar_o,
    output logic                           ar_valid_o,
    input  logic                           ar_ready_i,
    input  logic    [       AxiIdBits-1:0] r_id_i,
    input  logic    [CoefFillBeatBits-1:0] r_data_i,
    input  logic    [                 1:0] r_resp_i,
    input  logic                           r_last_i,
    input  logic                           r_valid_i,

    output logic    busy_o,
    output logic    err_valid_o,
    output row_t    err_row_o,
    output status_e err_code_o
);

  localparam ksv_cfg_t Cfg = coef_layout_cfg(Lite);

  ksv_coef_fill #(
      .HoldMax  (coef_fill_hold_max(Lite)),
      .ElemWidth(Cfg.ElemWidth),
      .BeatBits (CoefFillBeatBits)
  ) u_module (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .miss_valid_i  (miss_valid_i),
      .miss_any_i    (miss_any_i),
      .miss_index_i  (miss_index_i),
      .miss_row_i    (miss_row_i),
      .miss_addr_i   (miss_addr_i),
      .bypass_o      (bypass_o),
      .bypass_data_o (bypass_data_o),
      .pending_o     (pending_o),
      .pending_id_o  (pending_id_o),
      .pending_gen_o (pending_gen_o),
      .drop_o        (drop_o),
      .stall_o       (stall_o),
      .s1_table_i    (s1_table_i),
      .s1_index_i    (s1_index_i),
      .s2_table_i    (s2_table_i),
      .s2_index_i    (s2_index_i),
      .head_fill_i   (head_fill_i),
      .head_failed_o (head_failed_o),
      .give_back_i   (give_back_i),
      .give_back_id_i(give_back_id_i),
      .release_i     (release_i),
      .release_id_i  (release_id_i),
      .result_o      (result_o),
      .result_valid_o(result_valid_o),
      .wr_req_o      (wr_req_o),
      .wr_index_o    (wr_index_o),
      .wr_data_o     (wr_data_o),
      .wr_done_i     (wr_done_i),
      .ar_o          (ar_o),
      .ar_valid_o    (ar_valid_o),
      .ar_ready_i    (ar_ready_i),
      .r_id_i        (r_id_i),
      .r_data_i      (r_data_i),
      .r_resp_i      (r_resp_i),
      .r_last_i      (r_last_i),
      .r_valid_i     (r_valid_i),
      .busy_o        (busy_o),
      .err_valid_o   (err_valid_o),
      .err_row_o     (err_row_o),
      .err_code_o    (err_code_o)
  );

endmodule
