// Synthesis wrapper of ksv_top with concrete bus types and flat ports.
module ksv_top_syn
  import ksv_pkg::*;
#(
    parameter bit Lite = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic [  ApbAddrBits-1:0] paddr_i,
    input  logic [              2:0] pprot_i,
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [  ApbDataBits-1:0] pwdata_i,
    input  logic [ApbDataBits/8-1:0] pstrb_i,
    output logic [  ApbDataBits-1:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    output logic                     irq_o,

    // AXI4 read manager 0
    output logic [  AxiIdBits-1:0] m0_arid_o,
    output logic [   AddrBits-1:0] m0_araddr_o,
    output logic [            7:0] m0_arlen_o,
    output logic [            2:0] m0_arsize_o,
    output logic [            1:0] m0_arburst_o,
    output logic [            3:0] m0_arcache_o,
    output logic [            2:0] m0_arprot_o,
    output logic                   m0_arvalid_o,
    input  logic                   m0_arready_i,
    input  logic [  AxiIdBits-1:0] m0_rid_i,
    input  logic [AxiDataBits-1:0] m0_rdata_i,
    input  logic [            1:0] m0_rresp_i,
    input  logic                   m0_rlast_i,
    input  logic                   m0_rvalid_i,
    output logic                   m0_rready_o,

    // AXI4 read manager 1
    output logic [  AxiIdBits-1:0] m1_arid_o,
    output logic [   AddrBits-1:0] m1_araddr_o,
    output logic [            7:0] m1_arlen_o,
    output logic [            2:0] m1_arsize_o,
    output logic [            1:0] m1_arburst_o,
    output logic [            3:0] m1_arcache_o,
    output logic [            2:0] m1_arprot_o,
    output logic                   m1_arvalid_o,
    input  logic                   m1_arready_i,
    input  logic [  AxiIdBits-1:0] m1_rid_i,
    input  logic [AxiDataBits-1:0] m1_rdata_i,
    input  logic [            1:0] m1_rresp_i,
    input  logic                   m1_rlast_i,
    input  logic                   m1_rvalid_i,
    output logic                   m1_rready_o,

    // AXI4-Stream managers
    output logic [AxisDataBits-1:0] sa_tdata_o,
    output logic [AxisUserBits-1:0] sa_tuser_o,
    output logic                    sa_tlast_o,
    output logic                    sa_tvalid_o,
    input  logic                    sa_tready_i,
    output logic [AxisDataBits-1:0] sb_tdata_o,
    output logic [AxisUserBits-1:0] sb_tuser_o,
    output logic                    sb_tlast_o,
    output logic                    sb_tvalid_o,
    input  logic                    sb_tready_i,
    output logic [AxisDataBits-1:0] sc_tdata_o,
    output logic [AxisUserBits-1:0] sc_tuser_o,
    output logic                    sc_tlast_o,
    output logic                    sc_tvalid_o,
    input  logic                    sc_tready_i
);

  localparam ksv_cfg_t Cfg = Lite ? KsvLiteCfg : KsvFullCfg;

  apb_req_t    apb_req;
  apb_rsp_t    apb_rsp;
  axi_rd_req_t axi0_req;
  axi_rd_rsp_t axi0_rsp;
  axi_rd_req_t axi1_req;
  axi_rd_rsp_t axi1_rsp;
  axis_req_t   axis_a_req;
  axis_rsp_t   axis_a_rsp;
  axis_req_t   axis_b_req;
  axis_rsp_t   axis_b_rsp;
  axis_req_t   axis_c_req;
  axis_rsp_t   axis_c_rsp;

  // APB4
  assign apb_req.paddr     = paddr_i;
  assign apb_req.pprot     = pprot_i;
  assign apb_req.psel      = psel_i;
  assign apb_req.penable   = penable_i;
  assign apb_req.pwrite    = pwrite_i;
  assign apb_req.pwdata    = pwdata_i;
  assign apb_req.pstrb     = pstrb_i;
  assign prdata_o          = apb_rsp.prdata;
  assign pready_o          = apb_rsp.pready;
  assign pslverr_o         = apb_rsp.pslverr;

  // PORT 0
  assign m0_arid_o         = axi0_req.ar.id;
  assign m0_araddr_o       = axi0_req.ar.addr;
  assign m0_arlen_o        = axi0_req.ar.len;
  assign m0_arsize_o       = axi0_req.ar.size;
  assign m0_arburst_o      = axi0_req.ar.burst;
  assign m0_arcache_o      = axi0_req.ar.cache;
  assign m0_arprot_o       = axi0_req.ar.prot;
  assign m0_arvalid_o      = axi0_req.ar_valid;
  assign m0_rready_o       = axi0_req.r_ready;
  assign axi0_rsp.ar_ready = m0_arready_i;
  assign axi0_rsp.r.id     = m0_rid_i;
  assign axi0_rsp.r.data   = m0_rdata_i;
  assign axi0_rsp.r.resp   = m0_rresp_i;
  assign axi0_rsp.r.last   = m0_rlast_i;
  assign axi0_rsp.r_valid  = m0_rvalid_i;

  // PORT 1
  assign m1_arid_o         = axi1_req.ar.id;
  assign m1_araddr_o       = axi1_req.ar.addr;
  assign m1_arlen_o        = axi1_req.ar.len;
  assign m1_arsize_o       = axi1_req.ar.size;
  assign m1_arburst_o      = axi1_req.ar.burst;
  assign m1_arcache_o      = axi1_req.ar.cache;
  assign m1_arprot_o       = axi1_req.ar.prot;
  assign m1_arvalid_o      = axi1_req.ar_valid;
  assign m1_rready_o       = axi1_req.r_ready;
  assign axi1_rsp.ar_ready = m1_arready_i;
  assign axi1_rsp.r.id     = m1_rid_i;
  assign axi1_rsp.r.data   = m1_rdata_i;
  assign axi1_rsp.r.resp   = m1_rresp_i;
  assign axi1_rsp.r.last   = m1_rlast_i;
  assign axi1_rsp.r_valid  = m1_rvalid_i;

  // STREAMS
  assign sa_tdata_o        = axis_a_req.tdata;
  assign sa_tuser_o        = axis_a_req.tuser;
  assign sa_tlast_o        = axis_a_req.tlast;
  assign sa_tvalid_o       = axis_a_req.tvalid;
  assign axis_a_rsp.tready = sa_tready_i;
  assign sb_tdata_o        = axis_b_req.tdata;
  assign sb_tuser_o        = axis_b_req.tuser;
  assign sb_tlast_o        = axis_b_req.tlast;
  assign sb_tvalid_o       = axis_b_req.tvalid;
  assign axis_b_rsp.tready = sb_tready_i;
  assign sc_tdata_o        = axis_c_req.tdata;
  assign sc_tuser_o        = axis_c_req.tuser;
  assign sc_tlast_o        = axis_c_req.tlast;
  assign sc_tvalid_o       = axis_c_req.tvalid;
  assign axis_c_rsp.tready = sc_tready_i;

  ksv_top #(
      .Cfg       (Cfg),
      .apb_req_t (apb_req_t),
      .apb_rsp_t (apb_rsp_t),
      .axi_req_t (axi_rd_req_t),
      .axi_rsp_t (axi_rd_rsp_t),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_top (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .irq_o       (irq_o),
      .axi0_req_o  (axi0_req),
      .axi0_rsp_i  (axi0_rsp),
      .axi1_req_o  (axi1_req),
      .axi1_rsp_i  (axi1_rsp),
      .axis_a_req_o(axis_a_req),
      .axis_a_rsp_i(axis_a_rsp),
      .axis_b_req_o(axis_b_req),
      .axis_b_rsp_i(axis_b_rsp),
      .axis_c_req_o(axis_c_req),
      .axis_c_rsp_i(axis_c_rsp)
  );

endmodule
