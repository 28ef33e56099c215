`timescale 1ns / 1ps

module ksv_gl_xreset;

  // Icarus cannot read ksv_pkg, so the port widths are repeated here. The runner fails on
  // any port width warning, so a change in the package cannot pass unnoticed.
  localparam int ApbAddrBits = 12;
  localparam int ApbDataBits = 32;
  localparam int AxiIdBits = 8;
  localparam int AddrBits = 64;
  localparam int AxiDataBits = 512;
  localparam int AxisDataBits = 256;
  localparam int AxisUserBits = 32;

  localparam int ResetCycles = 16;
  localparam int NumControl = 13;

  int unsigned check_cycles = 500;
  int unsigned cycle = 0;

  // CLOCK AND RESET
  // The reset starts unknown like every flop, and its step to 0 is the falling edge that
  // the asynchronous resets act on.
  logic clk = 1'b0;
  logic rst_n = 1'bx;

  always #1.25 clk = ~clk;

  // IDLE INPUTS
  logic [ApbAddrBits-1:0] paddr = '0;
  logic [2:0] pprot = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbDataBits-1:0] pwdata = '0;
  logic [ApbDataBits/8-1:0] pstrb = '0;
  logic arready = 1'b0;
  logic [AxiIdBits-1:0] rid = '0;
  logic [AxiDataBits-1:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;
  logic rvalid = 1'b0;
  logic tready = 1'b0;

  // OUTPUTS
  wire [ApbDataBits-1:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire [AxiIdBits-1:0] m0_arid;
  wire [AddrBits-1:0] m0_araddr;
  wire [7:0] m0_arlen;
  wire [2:0] m0_arsize;
  wire [1:0] m0_arburst;
  wire [3:0] m0_arcache;
  wire [2:0] m0_arprot;
  wire m0_arvalid;
  wire m0_rready;
  wire [AxiIdBits-1:0] m1_arid;
  wire [AddrBits-1:0] m1_araddr;
  wire [7:0] m1_arlen;
  wire [2:0] m1_arsize;
  wire [1:0] m1_arburst;
  wire [3:0] m1_arcache;
  wire [2:0] m1_arprot;
  wire m1_arvalid;
  wire m1_rready;
  wire [AxisDataBits-1:0] sa_tdata;
  wire [AxisUserBits-1:0] sa_tuser;
  wire sa_tlast;
  wire sa_tvalid;
  wire [AxisDataBits-1:0] sb_tdata;
  wire [AxisUserBits-1:0] sb_tuser;
  wire sb_tlast;
  wire sb_tvalid;
  wire [AxisDataBits-1:0] sc_tdata;
  wire [AxisUserBits-1:0] sc_tuser;
  wire sc_tlast;
  wire sc_tvalid;

  // DUT
  ksv_top_syn u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .paddr_i     (paddr),
    .pprot_i     (pprot),
    .psel_i      (psel),
    .penable_i   (penable),
    .pwrite_i    (pwrite),
    .pwdata_i    (pwdata),
    .pstrb_i     (pstrb),
    .prdata_o    (prdata),
    .pready_o    (pready),
    .pslverr_o   (pslverr),
    .irq_o       (irq),
    .m0_arid_o   (m0_arid),
    .m0_araddr_o (m0_araddr),
    .m0_arlen_o  (m0_arlen),
    .m0_arsize_o (m0_arsize),
    .m0_arburst_o(m0_arburst),
    .m0_arcache_o(m0_arcache),
    .m0_arprot_o (m0_arprot),
    .m0_arvalid_o(m0_arvalid),
    .m0_arready_i(arready),
    .m0_rid_i    (rid),
    .m0_rdata_i  (rdata),
    .m0_rresp_i  (rresp),
    .m0_rlast_i  (rlast),
    .m0_rvalid_i (rvalid),
    .m0_rready_o (m0_rready),
    .m1_arid_o   (m1_arid),
    .m1_araddr_o (m1_araddr),
    .m1_arlen_o  (m1_arlen),
    .m1_arsize_o (m1_arsize),
    .m1_arburst_o(m1_arburst),
    .m1_arcache_o(m1_arcache),
    .m1_arprot_o (m1_arprot),
    .m1_arvalid_o(m1_arvalid),
    .m1_arready_i(arready),
    .m1_rid_i    (rid),
    .m1_rdata_i  (rdata),
    .m1_rresp_i  (rresp),
    .m1_rlast_i  (rlast),
    .m1_rvalid_i (rvalid),
    .m1_rready_o (m1_rready),
    .sa_tdata_o  (sa_tdata),
    .sa_tuser_o  (sa_tuser),
    .sa_tlast_o  (sa_tlast),
    .sa_tvalid_o (sa_tvalid),
    .sa_tready_i (tready),
    .sb_tdata_o  (sb_tdata),
    .sb_tuser_o  (sb_tuser),
    .sb_tlast_o  (sb_tlast),
    .sb_tvalid_o (sb_tvalid),
    .sb_tready_i (tready),
    .sc_tdata_o  (sc_tdata),
    .sc_tuser_o  (sc_tuser),
    .sc_tlast_o  (sc_tlast),
    .sc_tvalid_o (sc_tvalid),
    .sc_tready_i (tready)
  );

  // CONTROL OUTPUTS
  wire [NumControl-1:0] control = {
    pready, pslverr, irq,
    m0_arvalid, m0_rready, m1_arvalid, m1_rready,
    sa_tvalid, sa_tlast, sb_tvalid, sb_tlast, sc_tvalid, sc_tlast
  };

  string name[NumControl] = '{
    "pready_o", "pslverr_o", "irq_o",
    "m0_arvalid_o", "m0_rready_o", "m1_arvalid_o", "m1_rready_o",
    "sa_tvalid_o", "sa_tlast_o", "sb_tvalid_o", "sb_tlast_o", "sc_tvalid_o", "sc_tlast_o"
  };

  int unsigned unknown[NumControl];
  int unsigned first[NumControl];

  task automatic check_outputs();
    for (int i = 0; i < NumControl; i++) begin
      if (control[NumControl-1-i] !== 1'b0 && control[NumControl-1-i] !== 1'b1) begin
        if (unknown[i] == 0) begin
          first[i] = cycle;
          $display("ERROR: %s is %b in cycle %0d after reset", name[i], control[NumControl-1-i], cycle);
        end
        unknown[i]++;
      end
    end
  endtask

  // MAIN
  // Outputs are sampled on the falling clock edge, half a cycle away from every flop update.
  initial begin
    int failed;
    void'($value$plusargs("cycles=%d", check_cycles));
    for (int i = 0; i < NumControl; i++) unknown[i] = 0;

    #1 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < check_cycles; cycle++) begin
      @(negedge clk);
      check_outputs();
    end

    failed = 0;
    for (int i = 0; i < NumControl; i++) begin
      if (unknown[i] != 0) begin
        failed++;
        $display("ERROR: %s unknown in %0d of %0d cycles, first in cycle %0d", name[i], unknown[i],
                 check_cycles, first[i]);
      end
    end
    $display("%0d control outputs checked over %0d cycles after %0d cycles of reset, %0d unknown",
             NumControl, check_cycles, ResetCycles, failed);
    if (failed != 0) $fatal(1, "TEST FAILED (%0d control outputs unknown)", failed);
    $display("TEST PASSED");
    $finish;
  end

endmodule
