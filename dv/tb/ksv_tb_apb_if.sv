interface ksv_tb_apb_if (
  input logic clk
);
  ksv_pkg::apb_req_t req;
  ksv_pkg::apb_rsp_t rsp;
endinterface
