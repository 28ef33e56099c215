// Synthesis wrapper of ksv_ntt_top with concrete bus types and flat ports.
module ksv_ntt_top_syn
  import ksv_pkg::ApbAddrBits;
  import ksv_pkg::ApbDataBits;
  import ksv_pkg::apb_req_t;
  import ksv_pkg::apb_rsp_t;
  import ksv_pkg::axi_rd_req_t;
  import ksv_pkg::axi_rd_rsp_t;
  import ksv_ntt_pkg::*;
#(
    parameter bit Test = 1'b0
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

    // AXI4 read manager
    output logic [  AxiIdBits-1:0] arid_o,
    output logic [   AddrBits-1:0] araddr_o,
    output logic [            7:0] arlen_o,
    output logic [            2:0] arsize_o,
    output logic [            1:0] arburst_o,
    output logic [            3:0] arcache_o,
    output logic [            2:0] arprot_o,
    output logic                   arvalid_o,
    input  logic                   arready_i,
    input  logic [  AxiIdBits-1:0] rid_i,
    input  logic [AxiDataBits-1:0] rdata_i,
    input  logic [            1:0] rresp_i,
    input  logic                   rlast_i,
    input  logic                   rvalid_i,
    output logic                   rready_o,

    // AXI4 write manager
    output logic [  AxiIdBits-1:0] awid_o,
    output logic [   AddrBits-1:0] awaddr_o,
    output logic [            7:0] awlen_o,
    output logic [            2:0] awsize_o,
    output logic [            1:0] awburst_o,
    output logic [            3:0] awcache_o,
    output logic [            2:0] awprot_o,
    output logic                   awvalid_o,
    input  logic                   awready_i,
    output logic [AxiDataBits-1:0] wdata_o,
    output logic [AxiStrbBits-1:0] wstrb_o,
    output logic                   wlast_o,
    output logic                   wvalid_o,
    input  logic                   wready_i,
    input  logic [  AxiIdBits-1:0] bid_i,
    input  logic [            1:0] bresp_i,
    input  logic                   bvalid_i,
    output logic                   bready_o
);

  localparam ksv_ntt_cfg_t Cfg = Test ? KsvNttTestCfg : KsvNttCfg;

  apb_req_t    apb_req;
  apb_rsp_t    apb_rsp;
  axi_rd_req_t rd_req;
  axi_rd_rsp_t rd_rsp;
  axi_wr_req_t wr_req;
  axi_wr_rsp_t wr_rsp;

  // APB4
  assign apb_req.paddr   = paddr_i;
  assign apb_req.pprot   = pprot_i;
  assign apb_req.psel    = psel_i;
  assign apb_req.penable = penable_i;
  assign apb_req.pwrite  = pwrite_i;
  assign apb_req.pwdata  = pwdata_i;
  assign apb_req.pstrb   = pstrb_i;
  assign prdata_o        = apb_rsp.prdata;
  assign pready_o        = apb_rsp.pready;
  assign pslverr_o       = apb_rsp.pslverr;

  // READ PORT
  assign arid_o          = rd_req.ar.id;
  assign araddr_o        = rd_req.ar.addr;
  assign arlen_o         = rd_req.ar.len;
  assign arsize_o        = rd_req.ar.size;
  assign arburst_o       = rd_req.ar.burst;
  assign arcache_o       = rd_req.ar.cache;
  assign arprot_o        = rd_req.ar.prot;
  assign arvalid_o       = rd_req.ar_valid;
  assign rready_o        = rd_req.r_ready;
  assign rd_rsp.ar_ready = arready_i;
  assign rd_rsp.r.id     = rid_i;
  assign rd_rsp.r.data   = rdata_i;
  assign rd_rsp.r.resp   = rresp_i;
  assign rd_rsp.r.last   = rlast_i;
  assign rd_rsp.r_valid  = rvalid_i;

  // WRITE PORT
  assign awid_o          = wr_req.aw.id;
  assign awaddr_o        = wr_req.aw.addr;
  assign awlen_o         = wr_req.aw.len;
  assign awsize_o        = wr_req.aw.size;
  assign awburst_o       = wr_req.aw.burst;
  assign awcache_o       = wr_req.aw.cache;
  assign awprot_o        = wr_req.aw.prot;
  assign awvalid_o       = wr_req.aw_valid;
  assign wdata_o         = wr_req.w.data;
  assign wstrb_o         = wr_req.w.strb;
  assign wlast_o         = wr_req.w.last;
  assign wvalid_o        = wr_req.w_valid;
  assign bready_o        = wr_req.b_ready;
  assign wr_rsp.aw_ready = awready_i;
  assign wr_rsp.w_ready  = wready_i;
  assign wr_rsp.b.id     = bid_i;
  assign wr_rsp.b.resp   = bresp_i;
  assign wr_rsp.b_valid  = bvalid_i;

  ksv_ntt_top #(
      .Cfg         (Cfg),
      .apb_req_t   (apb_req_t),
      .apb_rsp_t   (apb_rsp_t),
      .axi_rd_req_t(axi_rd_req_t),
      .axi_rd_rsp_t(axi_rd_rsp_t),
      .axi_wr_req_t(axi_wr_req_t),
      .axi_wr_rsp_t(axi_wr_rsp_t)
  ) u_top (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .irq_o       (irq_o),
      .axi_rd_req_o(rd_req),
      .axi_rd_rsp_i(rd_rsp),
      .axi_wr_req_o(wr_req),
      .axi_wr_rsp_i(wr_rsp)
  );

endmodule
