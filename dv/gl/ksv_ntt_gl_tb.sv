// Reset test from X and single-pass transform case of ksv_ntt_top_syn, for the netlist in Icarus.
`timescale 1ns / 1ps

module ksv_ntt_gl_tb;

  // Icarus cannot read the packages, so the port widths are repeated here. The runner fails
  // on any port width warning.
  localparam int ApbAddrBits = 12;
  localparam int ApbDataBits = 32;
  localparam int AxiIdBits = 8;
  localparam int AddrBits = 64;
  localparam int AxiDataBits = 512;
  localparam int AxiStrbBits = AxiDataBits / 8;

  localparam int ResetCycles = 16;
  localparam int MaxOps = 4096;
  localparam int MaxLines = 4096;
  localparam int QueueDepth = 256;  // bursts in flight per channel
  localparam int DrainCycles = 200;
  localparam int ErrorLimit = 20;
  localparam int NumControl = 9;

  // CASE FILES
  string case_dir;
  logic [47:0] ops[MaxOps];
  logic [575:0] image[MaxLines];
  logic [575:0] expect_lines[MaxLines];
  logic [31:0] sizes[5];
  bit written[MaxLines];
  int num_ops;
  int num_lines;
  int num_expect;
  int latency;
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
  // The reset starts unknown like every flop, so it has no initial value.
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
  logic arready = 1'b0;
  logic [AxiIdBits-1:0] rid = '0;
  logic [AxiDataBits-1:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;
  logic rvalid = 1'b0;
  logic awready = 1'b0;
  logic wready = 1'b0;
  logic [AxiIdBits-1:0] bid = '0;
  logic [1:0] bresp = '0;
  logic bvalid = 1'b0;

  // DUT OUTPUTS
  wire [ApbDataBits-1:0] prdata_w;
  wire pready_w;
  wire pslverr_w;
  wire irq_w;
  wire [AxiIdBits-1:0] arid_w;
  wire [AddrBits-1:0] araddr_w;
  wire [7:0] arlen_w;
  wire [2:0] arsize_w;
  wire [1:0] arburst_w;
  wire [3:0] arcache_w;
  wire [2:0] arprot_w;
  wire arvalid_w;
  wire rready_w;
  wire [AxiIdBits-1:0] awid_w;
  wire [AddrBits-1:0] awaddr_w;
  wire [7:0] awlen_w;
  wire [2:0] awsize_w;
  wire [1:0] awburst_w;
  wire [3:0] awcache_w;
  wire [2:0] awprot_w;
  wire awvalid_w;
  wire [AxiDataBits-1:0] wdata_w;
  wire [AxiStrbBits-1:0] wstrb_w;
  wire wlast_w;
  wire wvalid_w;
  wire bready_w;

  // SAMPLED OUTPUTS
  logic [ApbDataBits-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [AxiIdBits-1:0] arid;
  logic [AddrBits-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic rready;
  logic [AxiIdBits-1:0] awid;
  logic [AddrBits-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic [AxiDataBits-1:0] wdata;
  logic [AxiStrbBits-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;

  // DUT
`ifdef KSV_GATE_LEVEL
  ksv_ntt_top_syn u_dut (
`else
  ksv_ntt_top_syn #(.Test(1'b1)) u_dut (
`endif
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .paddr_i  (paddr),
    .pprot_i  (pprot),
    .psel_i   (psel),
    .penable_i(penable),
    .pwrite_i (pwrite),
    .pwdata_i (pwdata),
    .pstrb_i  (pstrb),
    .prdata_o (prdata_w),
    .pready_o (pready_w),
    .pslverr_o(pslverr_w),
    .irq_o    (irq_w),
    .arid_o   (arid_w),
    .araddr_o (araddr_w),
    .arlen_o  (arlen_w),
    .arsize_o (arsize_w),
    .arburst_o(arburst_w),
    .arcache_o(arcache_w),
    .arprot_o (arprot_w),
    .arvalid_o(arvalid_w),
    .arready_i(arready),
    .rid_i    (rid),
    .rdata_i  (rdata),
    .rresp_i  (rresp),
    .rlast_i  (rlast),
    .rvalid_i (rvalid),
    .rready_o (rready_w),
    .awid_o   (awid_w),
    .awaddr_o (awaddr_w),
    .awlen_o  (awlen_w),
    .awsize_o (awsize_w),
    .awburst_o(awburst_w),
    .awcache_o(awcache_w),
    .awprot_o (awprot_w),
    .awvalid_o(awvalid_w),
    .awready_i(awready),
    .wdata_o  (wdata_w),
    .wstrb_o  (wstrb_w),
    .wlast_o  (wlast_w),
    .wvalid_o (wvalid_w),
    .wready_i (wready),
    .bid_i    (bid),
    .bresp_i  (bresp),
    .bvalid_i (bvalid),
    .bready_o (bready_w)
  );

  // IMAGES
  // Both images are sorted by line address, so a look-up is a binary search. It returns the
  // index of the line, or -1.
  function automatic int find_line(input bit results, input logic [AddrBits-1:0] addr);
    logic [AddrBits-1:0] line;
    logic [AddrBits-1:0] at;
    int lo;
    int hi;
    int mid;
    line = {addr[AddrBits-1:6], 6'd0};
    lo = 0;
    hi = (results ? num_expect : num_lines) - 1;
    find_line = -1;
    while (lo <= hi) begin
      mid = (lo + hi) / 2;
      at = results ? expect_lines[mid][575:512] : image[mid][575:512];
      if (at == line) begin
        find_line = mid;
        lo = hi + 1;
      end else if (at < line) begin
        lo = mid + 1;
      end else begin
        hi = mid - 1;
      end
    end
  endfunction

  task automatic check_burst(input string side, input logic [AddrBits-1:0] addr, input logic [7:0] len,
                             input logic [2:0] size, input logic [1:0] burst, output bit burst_ok);
    logic [AddrBits-1:0] beats;
    beats = {56'd0, len} + 1;
    burst_ok = 1'b1;
    if (burst != 2'b01) begin
      fail($sformatf("%s: burst type %0d at %0h", side, burst, addr));
      burst_ok = 1'b0;
    end
    if (size != 3'd6) begin
      fail($sformatf("%s: size %0d at %0h", side, size, addr));
      burst_ok = 1'b0;
    end
    if (addr[5:0] != 0) begin
      fail($sformatf("%s: address %0h not on a line", side, addr));
      burst_ok = 1'b0;
    end
    if ({52'd0, addr[11:0]} + beats * 64 > 4096) begin
      fail($sformatf("%s: burst at %0h of %0d beats crosses 4 KiB", side, addr, len + 1));
      burst_ok = 1'b0;
    end
  endtask

  // READ RESPONDER
  // Bursts are answered in order, one beat per cycle, the first beat a fixed latency after
  // the AR handshake. ARREADY stays high.
  logic [AxiIdBits-1:0] rq_id[QueueDepth];
  logic [AddrBits-1:0] rq_addr[QueueDepth];
  logic [7:0] rq_len[QueueDepth];
  int rq_due[QueueDepth];
  int rq_head = 0;
  int rq_tail = 0;
  int rq_beat = 0;
  int reads = 0;
  int beats_read = 0;

  task automatic accept_ar();
    bit ok;
    check_burst("AR", araddr, arlen, arsize, arburst, ok);
    if (^{arid, araddr, arlen, arsize, arburst} === 1'bx) fail("unknown bits in an AR request");
    else if (rq_tail - rq_head >= QueueDepth) fail($sformatf("more than %0d reads in flight", QueueDepth));
    else if (ok) begin
      rq_id[rq_tail%QueueDepth] = arid;
      rq_addr[rq_tail%QueueDepth] = araddr;
      rq_len[rq_tail%QueueDepth] = arlen;
      rq_due[rq_tail%QueueDepth] = cycle + latency;
      rq_tail++;
      reads++;
    end
  endtask

  task automatic present_beat();
    int slot;
    int index;
    logic [AddrBits-1:0] addr;
    slot = rq_head % QueueDepth;
    if (rq_head != rq_tail && rq_due[slot] <= cycle) begin
      addr = rq_addr[slot] + 64 * rq_beat;
      index = find_line(1'b0, addr);
      if (index < 0) fail($sformatf("AR: line %0h is outside the source image", addr));
      rvalid = 1'b1;
      rid = rq_id[slot];
      rdata = index < 0 ? '0 : image[index][511:0];
      rresp = 2'b00;
      rlast = rq_beat == {24'd0, rq_len[slot]};
    end else begin
      rvalid = 1'b0;
      rid = '0;
      rdata = '0;
      rresp = 2'b00;
      rlast = 1'b0;
    end
  endtask

  task automatic take_beat();
    beats_read++;
    if (rlast) begin
      rq_head++;
      rq_beat = 0;
    end else begin
      rq_beat++;
    end
  endtask

  // WRITE RESPONDER
  // AWREADY and WREADY stay high. Every W beat is compared with the galois result of its
  // line, and B follows the last beat of a burst after the fixed latency.
  logic [AxiIdBits-1:0] wq_id[QueueDepth];
  logic [AddrBits-1:0] wq_addr[QueueDepth];
  logic [7:0] wq_len[QueueDepth];
  int wq_head = 0;
  int wq_tail = 0;
  int wq_beat = 0;
  logic [AxiIdBits-1:0] bq_id[QueueDepth];
  int bq_due[QueueDepth];
  int bq_head = 0;
  int bq_tail = 0;
  int writes = 0;
  int beats_written = 0;
  int lines_matched = 0;

  task automatic accept_aw();
    bit ok;
    check_burst("AW", awaddr, awlen, awsize, awburst, ok);
    if (^{awid, awaddr, awlen, awsize, awburst} === 1'bx) fail("unknown bits in an AW request");
    else if (wq_tail - wq_head >= QueueDepth) fail($sformatf("more than %0d writes in flight", QueueDepth));
    else if (ok) begin
      wq_id[wq_tail%QueueDepth] = awid;
      wq_addr[wq_tail%QueueDepth] = awaddr;
      wq_len[wq_tail%QueueDepth] = awlen;
      wq_tail++;
      writes++;
    end
  endtask

  task automatic take_w();
    int slot;
    int index;
    logic [AddrBits-1:0] addr;
    bit last;
    beats_written++;
    if (wq_head == wq_tail) begin
      fail("W beat with no AW waiting for it");
    end else begin
      slot = wq_head % QueueDepth;
      addr = wq_addr[slot] + 64 * wq_beat;
      last = wq_beat == {24'd0, wq_len[slot]};
      index = find_line(1'b1, addr);
      if (wlast !== last) fail($sformatf("W: WLAST %b on beat %0d of %0d at %0h", wlast, wq_beat + 1, wq_len[slot] + 1, addr));
      if (wstrb !== '1) fail($sformatf("W: WSTRB %h at %0h", wstrb, addr));
      if (index < 0) begin
        fail($sformatf("W: line %0h is outside the destination", addr));
      end else if (written[index]) begin
        fail($sformatf("W: line %0h written twice", addr));
      end else begin
        written[index] = 1'b1;
        if (wdata !== expect_lines[index][511:0]) begin
          fail($sformatf("W: line %0h is %h, galois gives %h", addr, wdata, expect_lines[index][511:0]));
        end else begin
          lines_matched++;
        end
      end
      if (last) begin
        if (bq_tail - bq_head >= QueueDepth) fail($sformatf("more than %0d responses in flight", QueueDepth));
        bq_id[bq_tail%QueueDepth] = wq_id[slot];
        bq_due[bq_tail%QueueDepth] = cycle + latency;
        bq_tail++;
        wq_head++;
        wq_beat = 0;
      end else begin
        wq_beat++;
      end
    end
  endtask

  task automatic present_b();
    int slot;
    slot = bq_head % QueueDepth;
    bvalid = bq_head != bq_tail && bq_due[slot] <= cycle;
    bid = bvalid ? bq_id[slot] : '0;
    bresp = 2'b00;
  endtask

  // APB HOST
  // One idle cycle, a setup cycle and an access phase per operation. The block has no wait
  // states, so PREADY must be high at once.
  localparam int ApbIdle = 0;
  localparam int ApbSetup = 1;
  localparam int ApbAccess = 2;
  int apb_state = ApbIdle;
  int op_index = 0;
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
  wire [NumControl-1:0] control = {
    pready_w, pslverr_w, irq_w, arvalid_w, rready_w, awvalid_w, wvalid_w, wlast_w, bready_w
  };

  string control_name[NumControl] = '{
    "pready_o", "pslverr_o", "irq_o", "arvalid_o", "rready_o", "awvalid_o", "wvalid_o", "wlast_o",
    "bready_o"
  };

  task automatic check_known();
    if (irq !== 1'b0 && irq !== 1'b1) fail($sformatf("irq_o %b", irq));
    if (arvalid !== 1'b0 && arvalid !== 1'b1) fail($sformatf("ARVALID %b", arvalid));
    if (awvalid !== 1'b0 && awvalid !== 1'b1) fail($sformatf("AWVALID %b", awvalid));
    if (wvalid !== 1'b0 && wvalid !== 1'b1) fail($sformatf("WVALID %b", wvalid));
    // The engine lowers RREADY while it cannot take a beat, so only its first reads need it high
    if (rready !== 1'b0 && rready !== 1'b1) fail($sformatf("RREADY %b", rready));
    if (reads == 0 && rready !== 1'b1) fail($sformatf("RREADY %b before the first read", rready));
    if (bready !== 1'b1) fail($sformatf("BREADY %b out of reset", bready));
  endtask

  task automatic sample_outputs();
    prdata = prdata_w;
    pready = pready_w;
    pslverr = pslverr_w;
    irq = irq_w;
    arid = arid_w;
    araddr = araddr_w;
    arlen = arlen_w;
    arsize = arsize_w;
    arburst = arburst_w;
    arvalid = arvalid_w;
    rready = rready_w;
    awid = awid_w;
    awaddr = awaddr_w;
    awlen = awlen_w;
    awsize = awsize_w;
    awburst = awburst_w;
    awvalid = awvalid_w;
    wdata = wdata_w;
    wstrb = wstrb_w;
    wlast = wlast_w;
    wvalid = wvalid_w;
    bready = bready_w;
  endtask

  // RESET TEST FROM X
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
  // Outputs are sampled a quarter cycle before it, and the models and inputs are updated a
  // quarter cycle after it.
  task automatic run_case();
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = ".";
    $readmemh({case_dir, "/sizes.hex"}, sizes);
    num_ops = sizes[0];
    num_lines = sizes[1];
    num_expect = sizes[2];
    latency = sizes[3];
    max_cycles = sizes[4];
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if (^{sizes[0], sizes[1], sizes[2], sizes[3], sizes[4]} === 1'bx || num_ops == 0 || num_ops > MaxOps ||
        num_lines == 0 || num_lines > MaxLines || num_expect == 0 || num_expect > MaxLines || latency < 1) begin
      $fatal(1, "TEST FAILED (%s/sizes.hex missing or out of range)", case_dir);
    end
    $readmemh({case_dir, "/apb.hex"}, ops, 0, num_ops - 1);
    $readmemh({case_dir, "/mem.hex"}, image, 0, num_lines - 1);
    $readmemh({case_dir, "/wr.hex"}, expect_lines, 0, num_expect - 1);
    if (^ops[num_ops-1] === 1'bx || ^image[num_lines-1] === 1'bx || ^expect_lines[num_expect-1] === 1'bx) begin
      $fatal(1, "TEST FAILED (a case file in %s is shorter than sizes.hex says)", case_dir);
    end
    for (int i = 0; i < num_expect; i++) written[i] = 1'b0;
    $display("case %s: %0d APB operations, %0d source lines, %0d result lines, latency %0d, watchdog %0d cycles",
             case_dir, num_ops, num_lines, num_expect, latency, max_cycles);

    // The step to 0 after time 0 is the falling edge that the asynchronous resets act on.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    arready = 1'b1;
    awready = 1'b1;
    wready = 1'b1;

    while (!done) begin
      @(negedge clk);
      #0.625 sample_outputs();
      @(posedge clk);
      #0.625;
      check_known();
      if (arvalid === 1'b1) accept_ar();
      if (rvalid && rready === 1'b1) take_beat();
      if (awvalid === 1'b1) accept_aw();
      if (wvalid === 1'b1) take_w();
      if (bvalid && bready === 1'b1) bq_head++;
      step_apb();
      cycle++;
      present_beat();
      present_b();
      if (op_index >= num_ops && cycle - last_op_cycle >= DrainCycles) done = 1'b1;
      if (cycle >= max_cycles) begin
        fail($sformatf("time-out after %0d cycles at APB operation %0d of %0d (%h), %0d of %0d result lines matched",
                       cycle, op_index, num_ops, ops[op_index], lines_matched, num_expect));
        done = 1'b1;
      end
    end

    // SUMMARY
    for (int i = 0; i < num_expect; i++) begin
      if (!written[i]) fail($sformatf("line %0h of the destination never written", expect_lines[i][575:512]));
    end
    if (rq_head != rq_tail) fail($sformatf("%0d reads not answered at the end", rq_tail - rq_head));
    if (wq_head != wq_tail) fail($sformatf("%0d writes without all their beats at the end", wq_tail - wq_head));
    if (bq_head != bq_tail) fail($sformatf("%0d write responses not taken at the end", bq_tail - bq_head));
    $display("%0d of %0d APB operations, %0d reads of %0d beats, %0d writes of %0d beats, %0d of %0d result lines match galois, %0d cycles after reset, %0d errors",
             op_index, num_ops, reads, beats_read, writes, beats_written, lines_matched, num_expect, cycle, errors);
    if (errors != 0) $fatal(1, "TEST FAILED (%0d errors)", errors);
    $display("TEST PASSED");
    $finish;
  endtask

  // MAIN
  // One image holds both checks, so that the netlist is compiled once. +xreset selects the
  // reset test and +case_dir the case.
  initial begin
    if ($test$plusargs("xreset")) run_xreset();
    else run_case();
  end

endmodule
