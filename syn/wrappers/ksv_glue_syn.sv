// Synthesis wrapper of the logic of ksv_top outside its units.
module ksv_glue_syn
  import ksv_pkg::*;
#(
    // The glue is the same in both builds; the parameter keeps every run alike
    /* verilator lint_off UNUSEDPARAM */
    parameter bit Lite = 1'b0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        rst_no,
    input  axi_rd_req_t struct_req_i,
    output axi_rd_rsp_t struct_rsp_o,
    input  axi_rd_req_t coef_req_i,
    output axi_rd_rsp_t coef_rsp_o,
    output axi_rd_req_t axi_req_o,
    input  axi_rd_rsp_t axi_rsp_i
);

  ksv_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

  ksv_axi_rd_mux #(
      .axi_req_t(axi_rd_req_t),
      .axi_rsp_t(axi_rd_rsp_t)
  ) u_port0_mux (
      .clk_i       (clk_i),
      .rst_ni      (rst_no),
      .struct_req_i(struct_req_i),
      .struct_rsp_o(struct_rsp_o),
      .coef_req_i  (coef_req_i),
      .coef_rsp_o  (coef_rsp_o),
      .axi_req_o   (axi_req_o),
      .axi_rsp_i   (axi_rsp_i)
  );

endmodule
