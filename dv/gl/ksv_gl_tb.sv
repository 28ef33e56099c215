// Reset test from X and top-level case test of ksv_top_syn, for the gate-level netlist in Icarus.
`timescale 1ns / 1ps

module ksv_gl_tb #(
  parameter bit Lite = 1'b1  // RTL runs only, the netlist has lost its parameter
);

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
  localparam int MaxOps = 4096;
  localparam int MaxLines = 16384;
  localparam int MaxBeats = 16384;
  localparam int QueueDepth = 1024;     // bursts in flight per port
  localparam int DrainCycles = 200;     // idle cycles after the last operation, for extra beats
  localparam int ErrorLimit = 20;
  localparam int NumControl = 13;

  // CASE FILES
  string case_dir;
  logic [47:0] ops[MaxOps];
  logic [575:0] image[MaxLines];
  logic [291:0] expect_a[MaxBeats];
  logic [291:0] expect_b[MaxBeats];
  logic [291:0] expect_c[MaxBeats];
  logic [31:0] sizes[8];
  int num_ops;
  int num_lines;
  int num_beats[3];
  int latency[2];
  int max_cycles;

  int errors = 0;
  int cycle = 0;
  bit done = 1'b0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= ErrorLimit) $fatal(1, "TEST FAILED (%0d errors, stopping)", errors);
  endtask

  // CLOCK AND RESET
  // In the reset test the reset starts unknown like every flop, so it is left without an
  // initial value.
  logic clk = 1'b0;
  logic rst_n;

  always #1.25 clk = ~clk;

  // DUT INPUTS
  logic [ApbAddrBits-1:0] paddr = '0;
  logic [2:0] pprot = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbDataBits-1:0] pwdata = '0;
  logic [ApbDataBits/8-1:0] pstrb = '0;
  logic arready[2];
  logic [AxiIdBits-1:0] rid[2];
  logic [AxiDataBits-1:0] rdata[2];
  logic [1:0] rresp[2];
  logic rlast[2];
  logic rvalid[2];
  logic tready = 1'b0;

  // DUT OUTPUTS
  wire [ApbDataBits-1:0] prdata_w;
  wire pready_w;
  wire pslverr_w;
  wire irq_w;
  wire [AxiIdBits-1:0] arid_w[2];
  wire [AddrBits-1:0] araddr_w[2];
  wire [7:0] arlen_w[2];
  wire [2:0] arsize_w[2];
  wire [1:0] arburst_w[2];
  wire [3:0] arcache_w[2];
  wire [2:0] arprot_w[2];
  wire arvalid_w[2];
  wire rready_w[2];
  wire [AxisDataBits-1:0] tdata_w[3];
  wire [AxisUserBits-1:0] tuser_w[3];
  wire tlast_w[3];
  wire tvalid_w[3];

  // SAMPLED OUTPUTS
  logic [ApbDataBits-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [AxiIdBits-1:0] arid[2];
  logic [AddrBits-1:0] araddr[2];
  logic [7:0] arlen[2];
  logic [2:0] arsize[2];
  logic [1:0] arburst[2];
  logic [3:0] arcache[2];
  logic [2:0] arprot[2];
  logic arvalid[2];
  logic rready[2];
  logic [AxisDataBits-1:0] tdata[3];
  logic [AxisUserBits-1:0] tuser[3];
  logic tlast[3];
  logic tvalid[3];

  // DUT
`ifdef KSV_GATE_LEVEL
  ksv_top_syn u_dut (
`else
  ksv_top_syn #(.Lite(Lite)) u_dut (
`endif
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .paddr_i     (paddr),
    .pprot_i     (pprot),
    .psel_i      (psel),
    .penable_i   (penable),
    .pwrite_i    (pwrite),
    .pwdata_i    (pwdata),
    .pstrb_i     (pstrb),
    .prdata_o    (prdata_w),
    .pready_o    (pready_w),
    .pslverr_o   (pslverr_w),
    .irq_o       (irq_w),
    .m0_arid_o   (arid_w[0]),
    .m0_araddr_o (araddr_w[0]),
    .m0_arlen_o  (arlen_w[0]),
    .m0_arsize_o (arsize_w[0]),
    .m0_arburst_o(arburst_w[0]),
    .m0_arcache_o(arcache_w[0]),
    .m0_arprot_o (arprot_w[0]),
    .m0_arvalid_o(arvalid_w[0]),
    .m0_arready_i(arready[0]),
    .m0_rid_i    (rid[0]),
    .m0_rdata_i  (rdata[0]),
    .m0_rresp_i  (rresp[0]),
    .m0_rlast_i  (rlast[0]),
    .m0_rvalid_i (rvalid[0]),
    .m0_rready_o (rready_w[0]),
    .m1_arid_o   (arid_w[1]),
    .m1_araddr_o (araddr_w[1]),
    .m1_arlen_o  (arlen_w[1]),
    .m1_arsize_o (arsize_w[1]),
    .m1_arburst_o(arburst_w[1]),
    .m1_arcache_o(arcache_w[1]),
    .m1_arprot_o (arprot_w[1]),
    .m1_arvalid_o(arvalid_w[1]),
    .m1_arready_i(arready[1]),
    .m1_rid_i    (rid[1]),
    .m1_rdata_i  (rdata[1]),
    .m1_rresp_i  (rresp[1]),
    .m1_rlast_i  (rlast[1]),
    .m1_rvalid_i (rvalid[1]),
    .m1_rready_o (rready_w[1]),
    .sa_tdata_o  (tdata_w[0]),
    .sa_tuser_o  (tuser_w[0]),
    .sa_tlast_o  (tlast_w[0]),
    .sa_tvalid_o (tvalid_w[0]),
    .sa_tready_i (tready),
    .sb_tdata_o  (tdata_w[1]),
    .sb_tuser_o  (tuser_w[1]),
    .sb_tlast_o  (tlast_w[1]),
    .sb_tvalid_o (tvalid_w[1]),
    .sb_tready_i (tready),
    .sc_tdata_o  (tdata_w[2]),
    .sc_tuser_o  (tuser_w[2]),
    .sc_tlast_o  (tlast_w[2]),
    .sc_tvalid_o (tvalid_w[2]),
    .sc_tready_i (tready)
  );

  // MEMORY IMAGE
  // The image is sorted by line address, so a read is a binary search.
  function automatic logic [AxiDataBits-1:0] read_line(input logic [AddrBits-1:0] addr);
    logic [AddrBits-1:0] line;
    int lo;
    int hi;
    int mid;
    line = {addr[AddrBits-1:6], 6'd0};
    lo = 0;
    hi = num_lines - 1;
    read_line = '0;
    while (lo <= hi) begin
      mid = (lo + hi) / 2;
      if (image[mid][575:512] == line) begin
        read_line = image[mid][511:0];
        lo = hi + 1;
      end else if (image[mid][575:512] < line) begin
        lo = mid + 1;
      end else begin
        hi = mid - 1;
      end
    end
  endfunction

  // READ RESPONDERS
  // Each port answers its bursts in order, one beat per cycle, the first beat a fixed latency
  // after the AR handshake. ARREADY stays high.
  logic [AxiIdBits-1:0] q_id[2][QueueDepth];
  logic [AddrBits-1:0] q_addr[2][QueueDepth];
  logic [7:0] q_len[2][QueueDepth];
  logic [2:0] q_size[2][QueueDepth];
  int q_due[2][QueueDepth];
  int q_head[2];
  int q_tail[2];
  int q_beat[2];
  int reads[2];
  int beats_read[2];

  task automatic accept_ar(input int p);
    logic [AddrBits-1:0] bytes;
    logic [AddrBits-1:0] beats;
    bytes = 1;
    bytes = bytes << arsize[p];
    beats = {56'd0, arlen[p]} + 1;
    if (^{arid[p], araddr[p], arlen[p], arsize[p], arburst[p], arcache[p], arprot[p]} === 1'bx) begin
      fail($sformatf("port %0d: unknown bits in an AR request", p));
    end
    if (arburst[p] != 2'b01) fail($sformatf("port %0d: ARBURST %0d", p, arburst[p]));
    if (arsize[p] != 5 && arsize[p] != 6) fail($sformatf("port %0d: ARSIZE %0d", p, arsize[p]));
    if ((araddr[p] & (bytes - 1)) != 0) begin
      fail($sformatf("port %0d: ARADDR %0h not aligned to ARSIZE %0d", p, araddr[p], arsize[p]));
    end
    if ((araddr[p] & 1023) + beats * bytes > 1024) begin
      fail($sformatf("port %0d: burst at %0h of %0d beats crosses 1 KiB", p, araddr[p], arlen[p] + 1));
    end
    if (q_tail[p] - q_head[p] >= QueueDepth) begin
      fail($sformatf("port %0d: more than %0d bursts in flight", p, QueueDepth));
    end else begin
      q_id[p][q_tail[p] % QueueDepth] = arid[p];
      q_addr[p][q_tail[p] % QueueDepth] = araddr[p];
      q_len[p][q_tail[p] % QueueDepth] = arlen[p];
      q_size[p][q_tail[p] % QueueDepth] = arsize[p];
      q_due[p][q_tail[p] % QueueDepth] = cycle + latency[p];
      q_tail[p]++;
      reads[p]++;
    end
  endtask

  // Drive the beat for the next cycle, or none
  task automatic present_beat(input int p);
    int slot;
    int len;
    logic [AddrBits-1:0] addr;
    slot = q_head[p] % QueueDepth;
    len = {24'd0, q_len[p][slot]};
    if (q_head[p] != q_tail[p] && q_due[p][slot] <= cycle) begin
      addr = {32'd0, q_beat[p]};
      addr = q_addr[p][slot] + (addr << q_size[p][slot]);
      rvalid[p] = 1'b1;
      rid[p] = q_id[p][slot];
      rdata[p] = read_line(addr);
      rresp[p] = 2'b00;
      rlast[p] = q_beat[p] == len;
    end else begin
      rvalid[p] = 1'b0;
      rid[p] = '0;
      rdata[p] = '0;
      rresp[p] = 2'b00;
      rlast[p] = 1'b0;
    end
  endtask

  task automatic take_beat(input int p);
    beats_read[p]++;
    if (rlast[p]) begin
      q_head[p]++;
      q_beat[p] = 0;
    end else begin
      q_beat[p]++;
    end
  endtask

  // STREAM SINKS
  int beats_seen[3];

  task automatic take_stream(input int s);
    logic [291:0] want;
    logic [291:0] got;
    got = {3'b000, tlast[s], tuser[s], tdata[s]};
    if (^got === 1'bx) fail($sformatf("stream %0d: unknown bits in beat %0d (%h)", s, beats_seen[s], got));
    if (beats_seen[s] >= num_beats[s]) begin
      fail($sformatf("stream %0d: beat %0d beyond the %0d expected, TUSER %0d TLAST %b %h", s,
                     beats_seen[s], num_beats[s], tuser[s], tlast[s], tdata[s]));
    end else begin
      want = s == 0 ? expect_a[beats_seen[s]] : s == 1 ? expect_b[beats_seen[s]] : expect_c[beats_seen[s]];
      if (got !== want) begin
        fail($sformatf("stream %0d beat %0d: TUSER %0d TLAST %b %h, expected TUSER %0d TLAST %b %h", s,
                       beats_seen[s], tuser[s], tlast[s], tdata[s], want[287:256], want[288], want[255:0]));
      end
    end
    beats_seen[s]++;
  endtask

  // APB HOST
  // One idle cycle, a setup cycle and an access phase per operation, as the reference
  // testbench drives them. The block has no wait states, so PREADY must be high at once.
  localparam int ApbIdle = 0;
  localparam int ApbSetup = 1;
  localparam int ApbAccess = 2;
  int apb_state = ApbIdle;
  int op_index = 0;
  int op_wait = 0;
  int last_op_cycle = 0;

  task automatic step_apb();
    logic [3:0] op;
    logic [11:0] addr;
    logic [31:0] data;
    {op, addr, data} = ops[op_index];

    if (apb_state == ApbAccess) begin
      if (pready !== 1'b1) fail($sformatf("APB %03h: PREADY %b in the access phase", addr, pready));
      if (pslverr !== 1'b0) fail($sformatf("APB %03h: PSLVERR %b", addr, pslverr));
      if (op == 1 && prdata !== data) fail($sformatf("APB read %03h: %h, expected %h", addr, prdata, data));
      psel = 1'b0;
      penable = 1'b0;
      apb_state = ApbIdle;
      op_index++;
      last_op_cycle = cycle;
    end else if (apb_state == ApbSetup) begin
      penable = 1'b1;
      apb_state = ApbAccess;
    end else if (op_index < num_ops) begin
      if (op == 2) begin
        if (irq === 1'b1) begin
          op_index++;
          last_op_cycle = cycle;
        end
      end else if (op == 3) begin
        if (irq !== 1'b0) fail($sformatf("irq_o %b after the DONE cause was cleared", irq));
        op_index++;
        last_op_cycle = cycle;
      end else begin
        psel = 1'b1;
        penable = 1'b0;
        paddr = addr;
        pwrite = op == 0;
        pwdata = op == 0 ? data : 32'h0;
        pstrb = op == 0 ? 4'hF : 4'h0;
        apb_state = ApbSetup;
      end
    end
  endtask

  // CONTROL OUTPUTS
  task automatic check_known();
    if (irq !== 1'b0 && irq !== 1'b1) fail($sformatf("irq_o %b", irq));
    for (int p = 0; p < 2; p++) begin
      if (arvalid[p] !== 1'b0 && arvalid[p] !== 1'b1) fail($sformatf("port %0d: ARVALID %b", p, arvalid[p]));
      if (rready[p] !== 1'b1) fail($sformatf("port %0d: RREADY %b out of reset", p, rready[p]));
    end
    for (int s = 0; s < 3; s++) begin
      if (tvalid[s] !== 1'b0 && tvalid[s] !== 1'b1) fail($sformatf("stream %0d: TVALID %b", s, tvalid[s]));
    end
  endtask

  task automatic sample_outputs();
    prdata = prdata_w;
    pready = pready_w;
    pslverr = pslverr_w;
    irq = irq_w;
    for (int p = 0; p < 2; p++) begin
      arid[p] = arid_w[p];
      araddr[p] = araddr_w[p];
      arlen[p] = arlen_w[p];
      arsize[p] = arsize_w[p];
      arburst[p] = arburst_w[p];
      arcache[p] = arcache_w[p];
      arprot[p] = arprot_w[p];
      arvalid[p] = arvalid_w[p];
      rready[p] = rready_w[p];
    end
    for (int s = 0; s < 3; s++) begin
      tdata[s] = tdata_w[s];
      tuser[s] = tuser_w[s];
      tlast[s] = tlast_w[s];
      tvalid[s] = tvalid_w[s];
    end
  endtask

  // RESET TEST FROM X
  wire [NumControl-1:0] control = {
    pready_w, pslverr_w, irq_w,
    arvalid_w[0], rready_w[0], arvalid_w[1], rready_w[1],
    tvalid_w[0], tlast_w[0], tvalid_w[1], tlast_w[1], tvalid_w[2], tlast_w[2]
  };

  string control_name[NumControl] = '{
    "pready_o", "pslverr_o", "irq_o",
    "m0_arvalid_o", "m0_rready_o", "m1_arvalid_o", "m1_rready_o",
    "sa_tvalid_o", "sa_tlast_o", "sb_tvalid_o", "sb_tlast_o", "sc_tvalid_o", "sc_tlast_o"
  };

  int unsigned unknown[NumControl];
  int unsigned first_unknown[NumControl];

  task automatic check_control(input int unsigned after);
    for (int i = 0; i < NumControl; i++) begin
      if (control[NumControl-1-i] !== 1'b0 && control[NumControl-1-i] !== 1'b1) begin
        if (unknown[i] == 0) begin
          first_unknown[i] = after;
          $display("ERROR: %s is %b in cycle %0d after reset", control_name[i], control[NumControl-1-i], after);
        end
        unknown[i]++;
      end
    end
  endtask

  // Every input stays idle and the reset stays unknown until it steps to 0. Outputs are
  // sampled on the falling clock edge, half a cycle away from every flop update.
  task automatic run_xreset();
    int unsigned check_cycles;
    int failed;
    check_cycles = 500;
    void'($value$plusargs("cycles=%d", check_cycles));
    for (int i = 0; i < NumControl; i++) unknown[i] = 0;

    #1 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned after = 0; after < check_cycles; after++) begin
      @(negedge clk);
      check_control(after);
    end

    failed = 0;
    for (int i = 0; i < NumControl; i++) begin
      if (unknown[i] != 0) begin
        failed++;
        $display("ERROR: %s unknown in %0d of %0d cycles, first in cycle %0d", control_name[i], unknown[i],
                 check_cycles, first_unknown[i]);
      end
    end
    $display("%0d control outputs checked over %0d cycles after %0d cycles of reset, %0d unknown",
             NumControl, check_cycles, ResetCycles, failed);
    if (failed != 0) $fatal(1, "TEST FAILED (%0d control outputs unknown)", failed);
    $display("TEST PASSED");
    $finish;
  endtask

  // CASE TEST
  // The netlist runs with zero delay, so the testbench never samples on the rising edge.
  // Outputs are sampled a quarter cycle before it, when the handshakes of that edge are
  // settled, and the models and inputs are updated a quarter cycle after it.
  task automatic run_case();
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = ".";
    $readmemh({case_dir, "/sizes.hex"}, sizes);
    num_ops = sizes[0];
    num_lines = sizes[1];
    for (int s = 0; s < 3; s++) num_beats[s] = sizes[2 + s];
    latency[0] = sizes[5];
    latency[1] = sizes[6];
    max_cycles = sizes[7];
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (^{sizes[0], sizes[1], sizes[2], sizes[3], sizes[4], sizes[5], sizes[6], sizes[7]} === 1'bx ||
        num_ops == 0 || num_ops > MaxOps || num_lines > MaxLines || num_beats[0] > MaxBeats ||
        num_beats[1] > MaxBeats || num_beats[2] > MaxBeats || latency[0] < 1 || latency[1] < 1) begin
      $fatal(1, "TEST FAILED (%s/sizes.hex missing or out of range)", case_dir);
    end
    $readmemh({case_dir, "/apb.hex"}, ops, 0, num_ops - 1);
    if (num_lines > 0) $readmemh({case_dir, "/mem.hex"}, image, 0, num_lines - 1);
    if (num_beats[0] > 0) $readmemh({case_dir, "/sa.hex"}, expect_a, 0, num_beats[0] - 1);
    if (num_beats[1] > 0) $readmemh({case_dir, "/sb.hex"}, expect_b, 0, num_beats[1] - 1);
    if (num_beats[2] > 0) $readmemh({case_dir, "/sc.hex"}, expect_c, 0, num_beats[2] - 1);
    if (^ops[num_ops - 1] === 1'bx || (num_lines > 0 && ^image[num_lines - 1] === 1'bx) ||
        (num_beats[0] > 0 && ^expect_a[num_beats[0] - 1] === 1'bx) ||
        (num_beats[1] > 0 && ^expect_b[num_beats[1] - 1] === 1'bx) ||
        (num_beats[2] > 0 && ^expect_c[num_beats[2] - 1] === 1'bx)) begin
      $fatal(1, "TEST FAILED (a case file in %s is shorter than sizes.hex says)", case_dir);
    end
    $display("case %s: %0d APB operations, %0d image lines, %0d/%0d/%0d beats expected, latency %0d/%0d, watchdog %0d cycles",
             case_dir, num_ops, num_lines, num_beats[0], num_beats[1], num_beats[2], latency[0],
             latency[1], max_cycles);

    // The step to 0 after time 0 is the falling edge that the asynchronous resets act on.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    for (int p = 0; p < 2; p++) arready[p] = 1'b1;
    tready = 1'b1;

    while (!done) begin
      @(negedge clk);
      #0.625 sample_outputs();
      @(posedge clk);
      #0.625;
      check_known();
      for (int p = 0; p < 2; p++) begin
        if (arvalid[p] === 1'b1) accept_ar(p);
        if (rvalid[p] && rready[p] === 1'b1) take_beat(p);
      end
      for (int s = 0; s < 3; s++) if (tvalid[s] === 1'b1) take_stream(s);
      step_apb();
      cycle++;
      for (int p = 0; p < 2; p++) present_beat(p);
      if (op_index >= num_ops && cycle - last_op_cycle >= DrainCycles) done = 1'b1;
      if (cycle >= max_cycles) begin
        fail($sformatf("time-out after %0d cycles at APB operation %0d of %0d (%h), %0d/%0d/%0d of %0d/%0d/%0d beats",
                       cycle, op_index, num_ops, ops[op_index], beats_seen[0], beats_seen[1], beats_seen[2],
                       num_beats[0], num_beats[1], num_beats[2]));
        done = 1'b1;
      end
    end

    // SUMMARY
    for (int s = 0; s < 3; s++) begin
      if (beats_seen[s] != num_beats[s]) fail($sformatf("stream %0d: %0d beats, expected %0d", s, beats_seen[s], num_beats[s]));
    end
    for (int p = 0; p < 2; p++) begin
      if (q_head[p] != q_tail[p]) fail($sformatf("port %0d: %0d bursts not answered at the end", p, q_tail[p] - q_head[p]));
    end
    $display("%0d of %0d APB operations, %0d/%0d/%0d stream beats, %0d/%0d reads of %0d/%0d beats, %0d cycles after reset, %0d errors",
             op_index, num_ops, beats_seen[0], beats_seen[1], beats_seen[2], reads[0], reads[1],
             beats_read[0], beats_read[1], cycle, errors);
    if (errors != 0) $fatal(1, "TEST FAILED (%0d errors)", errors);
    $display("TEST PASSED");
    $finish;
  endtask

  // MAIN
  // One image holds both checks, so that the netlist is compiled once. +xreset selects the
  // reset test and +case_dir the case.
  initial begin
    for (int p = 0; p < 2; p++) begin
      arready[p] = 1'b0;
      rid[p] = '0;
      rdata[p] = '0;
      rresp[p] = 2'b00;
      rlast[p] = 1'b0;
      rvalid[p] = 1'b0;
      q_head[p] = 0;
      q_tail[p] = 0;
      q_beat[p] = 0;
      reads[p] = 0;
      beats_read[p] = 0;
    end
    for (int s = 0; s < 3; s++) beats_seen[s] = 0;
    if ($test$plusargs("xreset")) run_xreset();
    else run_case();
  end

endmodule
