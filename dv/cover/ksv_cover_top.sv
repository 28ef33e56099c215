module ksv_cover_top (
  input logic clk_i,
  input logic rst_ni,
  input logic port0_ar_held,
  input logic port1_ar_held,
  input logic port0_both
);

  // READ PORT BACKPRESSURE
  cov_port0_ar_held: cover property (@(posedge clk_i) disable iff (!rst_ni) port0_ar_held);
  cov_port1_ar_held: cover property (@(posedge clk_i) disable iff (!rst_ni) port1_ar_held);
  cov_port0_contention: cover property (@(posedge clk_i) disable iff (!rst_ni) port0_both);

endmodule

bind ksv_top ksv_cover_top u_cover (
  .clk_i        (clk_i),
  .rst_ni       (rst_n),
  .port0_ar_held(axi0_req_o.ar_valid && !axi0_rsp_i.ar_ready),
  .port1_ar_held(axi1_req_o.ar_valid && !axi1_rsp_i.ar_ready),
  .port0_both   (struct_axi_req.ar_valid && coef_axi_req.ar_valid)
);
