// APB4 signals between the testbench host and ksv_regs.
interface tb_apb_if (
  input logic clk_i
);
  ksv_pkg::apb_req_t req;
  ksv_pkg::apb_rsp_t rsp;
endinterface
