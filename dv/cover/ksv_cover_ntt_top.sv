module ksv_cover_ntt_top (
  input logic clk_i,
  input logic rst_ni,
  input logic read_error,
  input logic write_error,
  input logic r_held,
  input logic w_held
);

  // PORT ERRORS IN ONE CYCLE
  cov_port_errors_same_cycle: cover property (@(posedge clk_i) disable iff (!rst_ni)
    read_error && write_error);

  // BACKPRESSURE AT THE PORTS
  cov_rready_low: cover property (@(posedge clk_i) disable iff (!rst_ni) r_held);
  cov_wready_low: cover property (@(posedge clk_i) disable iff (!rst_ni) w_held);

endmodule

bind ksv_ntt_top ksv_cover_ntt_top u_cover (
  .clk_i      (clk_i),
  .rst_ni     (rst_n),
  .read_error (axi_rd_rsp_i.r_valid && axi_rd_req_o.r_ready && axi_rd_rsp_i.r.resp[1]),
  .write_error(axi_wr_rsp_i.b_valid && axi_wr_req_o.b_ready && axi_wr_rsp_i.b.resp[1]),
  .r_held     (axi_rd_rsp_i.r_valid && !axi_rd_req_o.r_ready),
  .w_held     (axi_wr_req_o.w_valid && !axi_wr_rsp_i.w_ready)
);
