// Layout wrapper of ksv_coef_lookup as it sits in the ksv_coef layout.
module ksv_coef_lookup_pnr
  import ksv_pkg::*;
  import ksv_coef_pkg::*;
  import ksv_layout_pkg::*;
#(
    parameter bit Lite = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  job_start_i,
    input addr_t table_base_i,
    input row_t  kill_row_i,

    input  coef_in_t in_entry_i,
    input  logic     in_valid_i,
    output logic     in_ready_o,

    input logic [CoefLookupCountBits-1:0] out_free_i,
    input logic                           hold_i,

    input  logic                                             wr_req_i,
    input  table_idx_t                                       wr_index_i,
    input  logic       [coef_layout_cfg(Lite).ElemWidth-1:0] wr_data_i,
    output logic                                             wr_done_o,

    output logic range_err_o,
    output row_t range_err_row_o,

    output logic       s1_table_o,
    output table_idx_t s1_index_o,

    output logic                                             s2_valid_o,
    output coef_meta_t                                       s2_entry_o,
    output logic                                             s2_is_table_o,
    output table_idx_t                                       s2_index_o,
    output logic                                             s2_hit_o,
    output logic       [coef_layout_cfg(Lite).ElemWidth-1:0] s2_coef_o,
    output addr_t                                            s2_addr_o,
    output logic                                             busy_o
);

  localparam ksv_cfg_t Cfg = coef_layout_cfg(Lite);

  ksv_coef_lookup #(
      .OutCountBits(CoefLookupCountBits),
      .Sets        (coef_lookup_sets(Lite)),
      .ElemWidth   (Cfg.ElemWidth)
  ) u_module (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (job_start_i),
      .table_base_i   (table_base_i),
      .kill_row_i     (kill_row_i),
      .in_entry_i     (in_entry_i),
      .in_valid_i     (in_valid_i),
      .in_ready_o     (in_ready_o),
      .out_free_i     (out_free_i),
      .hold_i         (hold_i),
      .wr_req_i       (wr_req_i),
      .wr_index_i     (wr_index_i),
      .wr_data_i      (wr_data_i),
      .wr_done_o      (wr_done_o),
      .range_err_o    (range_err_o),
      .range_err_row_o(range_err_row_o),
      .s1_table_o     (s1_table_o),
      .s1_index_o     (s1_index_o),
      .s2_valid_o     (s2_valid_o),
      .s2_entry_o     (s2_entry_o),
      .s2_is_table_o  (s2_is_table_o),
      .s2_index_o     (s2_index_o),
      .s2_hit_o       (s2_hit_o),
      .s2_coef_o      (s2_coef_o),
      .s2_addr_o      (s2_addr_o),
      .busy_o         (busy_o)
  );

endmodule
