// Struct-port ksv_top around the synthesized ksv_top_syn netlist, for the top-level testbench.
module ksv_top
  import ksv_pkg::*;
#(
  parameter ksv_cfg_t Cfg = KsvFullCfg
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  input  apb_req_t    apb_req_i,
  output apb_rsp_t    apb_rsp_o,
  output logic        irq_o,

  output axi_rd_req_t axi0_req_o,
  input  axi_rd_rsp_t axi0_rsp_i,
  output axi_rd_req_t axi1_req_o,
  input  axi_rd_rsp_t axi1_rsp_i,

  output axis_req_t   axis_a_req_o,
  input  axis_rsp_t   axis_a_rsp_i,
  output axis_req_t   axis_b_req_o,
  input  axis_rsp_t   axis_b_rsp_i,
  output axis_req_t   axis_c_req_o,
  input  axis_rsp_t   axis_c_rsp_i
);

  // The netlist was synthesized for one build and has lost its parameter, so Cfg only
  // tells the testbench which build it drives. It must match the netlist.
  ksv_top_syn u_syn (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),

    // APB4
    .paddr_i      (apb_req_i.paddr),
    .pprot_i      (apb_req_i.pprot),
    .psel_i       (apb_req_i.psel),
    .penable_i    (apb_req_i.penable),
    .pwrite_i     (apb_req_i.pwrite),
    .pwdata_i     (apb_req_i.pwdata),
    .pstrb_i      (apb_req_i.pstrb),
    .prdata_o     (apb_rsp_o.prdata),
    .pready_o     (apb_rsp_o.pready),
    .pslverr_o    (apb_rsp_o.pslverr),
    .irq_o        (irq_o),

    // PORT 0
    .m0_arid_o    (axi0_req_o.ar.id),
    .m0_araddr_o  (axi0_req_o.ar.addr),
    .m0_arlen_o   (axi0_req_o.ar.len),
    .m0_arsize_o  (axi0_req_o.ar.size),
    .m0_arburst_o (axi0_req_o.ar.burst),
    .m0_arcache_o (axi0_req_o.ar.cache),
    .m0_arprot_o  (axi0_req_o.ar.prot),
    .m0_arvalid_o (axi0_req_o.ar_valid),
    .m0_arready_i (axi0_rsp_i.ar_ready),
    .m0_rid_i     (axi0_rsp_i.r.id),
    .m0_rdata_i   (axi0_rsp_i.r.data),
    .m0_rresp_i   (axi0_rsp_i.r.resp),
    .m0_rlast_i   (axi0_rsp_i.r.last),
    .m0_rvalid_i  (axi0_rsp_i.r_valid),
    .m0_rready_o  (axi0_req_o.r_ready),

    // PORT 1
    .m1_arid_o    (axi1_req_o.ar.id),
    .m1_araddr_o  (axi1_req_o.ar.addr),
    .m1_arlen_o   (axi1_req_o.ar.len),
    .m1_arsize_o  (axi1_req_o.ar.size),
    .m1_arburst_o (axi1_req_o.ar.burst),
    .m1_arcache_o (axi1_req_o.ar.cache),
    .m1_arprot_o  (axi1_req_o.ar.prot),
    .m1_arvalid_o (axi1_req_o.ar_valid),
    .m1_arready_i (axi1_rsp_i.ar_ready),
    .m1_rid_i     (axi1_rsp_i.r.id),
    .m1_rdata_i   (axi1_rsp_i.r.data),
    .m1_rresp_i   (axi1_rsp_i.r.resp),
    .m1_rlast_i   (axi1_rsp_i.r.last),
    .m1_rvalid_i  (axi1_rsp_i.r_valid),
    .m1_rready_o  (axi1_req_o.r_ready),

    // STREAMS
    .sa_tdata_o   (axis_a_req_o.tdata),
    .sa_tuser_o   (axis_a_req_o.tuser),
    .sa_tlast_o   (axis_a_req_o.tlast),
    .sa_tvalid_o  (axis_a_req_o.tvalid),
    .sa_tready_i  (axis_a_rsp_i.tready),
    .sb_tdata_o   (axis_b_req_o.tdata),
    .sb_tuser_o   (axis_b_req_o.tuser),
    .sb_tlast_o   (axis_b_req_o.tlast),
    .sb_tvalid_o  (axis_b_req_o.tvalid),
    .sb_tready_i  (axis_b_rsp_i.tready),
    .sc_tdata_o   (axis_c_req_o.tdata),
    .sc_tuser_o   (axis_c_req_o.tuser),
    .sc_tlast_o   (axis_c_req_o.tlast),
    .sc_tvalid_o  (axis_c_req_o.tvalid),
    .sc_tready_i  (axis_c_rsp_i.tready)
  );

endmodule
