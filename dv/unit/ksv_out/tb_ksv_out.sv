// Unit testbench of ksv_out: stream ordering, backpressure, TLAST and the checker.
module tb_ksv_out;
  import ksv_pkg::*;

`ifdef KSV_LITE
  localparam bit Lite = 1'b1;
`else
  localparam bit Lite = 1'b0;
`endif

  // TB_LAYOUT places the layout wrapper, and Cfg repeats the fields that it reduces
  function automatic ksv_cfg_t tb_cfg(ksv_cfg_t build_cfg);
    ksv_cfg_t cfg = build_cfg;
`ifdef TB_LAYOUT
    cfg.OutDepth  = 64;
    cfg.ElemWidth = 32;
`endif
    return cfg;
  endfunction

  localparam ksv_cfg_t    Cfg            = tb_cfg(Lite ? KsvLiteCfg : KsvFullCfg);
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned OutDepth       = Cfg.OutDepth;
  localparam int unsigned ElemWidth      = Cfg.ElemWidth;

  typedef logic [575:0] wide_t;

  // BLS12-381 scalar field order and a 64-bit prime, or at a reduced width 2^(W-1) - 1 and
  // 2^16 + 1
  localparam elem_t Bls12Order = 256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001;
  localparam elem_t Prime64    = 256'hffffffff00000001;
  localparam elem_t MainModulus  = (ElemWidth == ElemBits) ? Bls12Order :
                                   (elem_t'(1) << (ElemWidth - 1)) - 1;
  localparam elem_t SmallModulus = (ElemWidth == ElemBits) ? Prime64 : elem_t'(32'h0001_0001);
  // The element bits that the unit keeps. TDATA above them must be zero.
  localparam elem_t ElemMask = (ElemWidth == ElemBits) ? '1 : (elem_t'(1) << ElemWidth) - 1;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  ksv_job_t     job;
  logic         job_start;
  ksv_row_out_t row;
  logic         row_valid;
  logic         row_ready;
  axis_req_t    axis_req [3];
  axis_rsp_t    axis_rsp [3];
  ksv_check_t   check;
  logic         idle;
  logic         stall;

`ifdef TB_LAYOUT
  `define TB_OUT_DUT ksv_out_pnr #(.Lite(Lite))
`else
  `define TB_OUT_DUT ksv_out #(.Cfg(Cfg))
`endif

  `TB_OUT_DUT u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .job_i            (job),
    .job_start_i      (job_start),
    .row_i            (row),
    .row_push_i      (row_valid),
    .row_room_o      (row_ready),
    .axis_a_req_o     (axis_req[0]),
    .axis_a_rsp_i     (axis_rsp[0]),
    .axis_b_req_o     (axis_req[1]),
    .axis_b_rsp_i     (axis_rsp[1]),
    .axis_c_req_o     (axis_req[2]),
    .axis_c_rsp_i     (axis_rsp[2]),
    .check_o          (check),
    .idle_o           (idle),
    .perf_out_stall_o (stall)
  );

  // CHECKING
  int unsigned     errors = 0;
  int unsigned     checks = 0;
  longint unsigned cycle  = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void expect_true(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR @%0d: %s", cycle, what);
      end
    end
  endfunction

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  // REFERENCE ARITHMETIC
  function automatic elem_t mod_mul(elem_t a, elem_t b, elem_t p);  /*verilator no_inline_task*/
    wide_t x = wide_t'(a) * wide_t'(b);
    return elem_t'(x % wide_t'(p));
  endfunction

  function automatic elem_t to_mont(elem_t a, elem_t p);  /*verilator no_inline_task*/
    wide_t x = wide_t'(a) << ElemWidth;
    return elem_t'(x % wide_t'(p));
  endfunction

  function automatic logic [63:0] neg_inverse(elem_t p);
    logic [63:0] x = 64'd1;
    for (int i = 0; i < 7; i++) begin
      x = x * (64'd2 - p[63:0] * x);
    end
    return -x;
  endfunction

  function automatic elem_t random_below(elem_t p);  /*verilator no_inline_task*/
    wide_t x = '0;
    for (int i = 0; i < 10; i++) begin
      x = {x[543:0], 32'($urandom)};
    end
    return elem_t'(x % wide_t'(p));
  endfunction

  // STIMULUS AND EXPECTATION
  ksv_row_out_t rows [$];          // rows the source releases, in order
  bit           row_fails [$];     // the row is not satisfied
  int unsigned  sent;              // rows accepted by the DUT
  int unsigned  got [3];           // rows received per stream
  int unsigned  valid_percent = 100;
  int unsigned  ready_percent [3] = '{100, 100, 100};
  bit           hold [3] = '{1'b0, 1'b0, 1'b0};
  int unsigned  stall_cycles = 0;
  int unsigned  stall_pulses = 0;
  bit           held_prev [3];
  axis_req_t    req_prev [3];
  row_t         num_rows;
  bit           source_on = 1'b0;
  longint unsigned first_accept;
  longint unsigned last_accept;

  // Build the rows of a job. fail_percent of them get a wrong Cz, and a few
  // have zero operands.
  task automatic make_rows(input int unsigned count, input elem_t p, input bit mont,
                           input int unsigned fail_percent);
    source_on = 1'b0;
    rows.delete();
    row_fails.delete();
    for (int unsigned r = 0; r < count; r++) begin
      ksv_row_out_t x;
      elem_t        a;
      elem_t        b;
      elem_t        c;
      bit           bad;
      a   = ($urandom_range(0, 19) == 0) ? '0 : random_below(p);
      b   = ($urandom_range(0, 19) == 0) ? '0 : random_below(p);
      c   = mod_mul(a, b, p);
      bad = ($urandom_range(0, 99) < fail_percent);
      if (bad) begin
        elem_t delta = ($urandom_range(0, 3) == 0) ? elem_t'(1) : random_below(p);
        if (delta == '0) begin
          delta = elem_t'(1);
        end
        c = elem_t'((wide_t'(c) + wide_t'(delta)) % wide_t'(p));
      end
      x.row = row_t'(r);
      x.az  = mont ? to_mont(a, p) : a;
      x.bz  = mont ? to_mont(b, p) : b;
      x.cz  = mont ? to_mont(c, p) : c;
      rows.push_back(x);
      row_fails.push_back(bad);
    end
  endtask

  task automatic start_job(input row_t n, input elem_t p, input bit mont, input bit check_en);
    @(negedge clk);
    source_on            = 1'b0;
    job                  = '0;
    job.desc.num_rows    = n;
    job.desc.mont_domain = mont;
    job.desc.check_en    = check_en;
    job.desc.job_id      = 16'($urandom);
    job.ctx.modulus      = p;
    job.ctx.mont_ninv    = neg_inverse(p);
    num_rows             = n;
    sent                 = 0;
    got                  = '{0, 0, 0};
    first_accept         = 0;
    last_accept          = 0;
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    source_on = 1'b1;
    $display("@%0d: job of %0d rows, %0d released, %s domain, check %b", cycle, n, rows.size(),
             mont ? "Montgomery" : "standard", check_en);
  endtask

  // Everything is driven and sampled on the falling edge. A handshake seen
  // there takes place at the next rising edge.
  always @(negedge clk) begin
    if (rst_n && !job_start) begin
      // Source. Like ksv_acc it offers a row only while ready is high, and
      // it need not offer the same row again in the next cycle.
      if (row_valid) begin
        expect_true(row_ready_q, "row offered while row_room_o was low");
        sent++;
      end
      row_valid = source_on && (sent < rows.size()) && row_ready &&
                  ($urandom_range(0, 99) < valid_percent);
      if (row_valid) begin
        row = rows[sent];
      end

      // Sinks
      for (int s = 0; s < 3; s++) begin
        logic valid_before;
        if (held_prev[s]) begin
          expect_true(axis_req[s].tvalid && axis_req[s].tdata == req_prev[s].tdata &&
                      axis_req[s].tuser == req_prev[s].tuser &&
                      axis_req[s].tlast == req_prev[s].tlast,
                      $sformatf("stream %0d dropped or changed a transfer under backpressure", s));
        end
        valid_before = axis_req[s].tvalid;
        axis_rsp[s].tready = !hold[s] && ($urandom_range(0, 99) < ready_percent[s]);
        #1;
        expect_true(axis_req[s].tvalid === valid_before,
                    $sformatf("stream %0d TVALID follows TREADY in the same cycle", s));
        held_prev[s] = axis_req[s].tvalid && !axis_rsp[s].tready;
        req_prev[s]  = axis_req[s];
        if (axis_req[s].tvalid && axis_rsp[s].tready) begin
          elem_t want;
          expect_true(got[s] < sent + 1, $sformatf("stream %0d sends an extra row", s));
          want = (s == 0) ? rows[got[s]].az : (s == 1) ? rows[got[s]].bz : rows[got[s]].cz;
          want &= ElemMask;
          expect_true(axis_req[s].tuser == AxisUserBits'(got[s]),
                      $sformatf("stream %0d TUSER %0d, expected %0d", s, axis_req[s].tuser,
                                got[s]));
          expect_true(axis_req[s].tdata == want,
                      $sformatf("stream %0d row %0d has wrong TDATA", s, got[s]));
          expect_true(axis_req[s].tlast == (row_t'(got[s]) == num_rows - 1),
                      $sformatf("stream %0d row %0d TLAST %b", s, got[s], axis_req[s].tlast));
          got[s]++;
        end
      end

      // Stall counter and idle
      if ((axis_req[0].tvalid && !axis_rsp[0].tready) ||
          (axis_req[1].tvalid && !axis_rsp[1].tready) ||
          (axis_req[2].tvalid && !axis_rsp[2].tready)) begin
        stall_cycles++;
      end
      if (stall) begin
        stall_pulses++;
      end
      if (sent != got[0] || sent != got[1] || sent != got[2]) begin
        expect_true(!idle, "idle_o high with rows in a stream buffer");
      end
    end
  end

  // Ready as seen by the source at its handshake
  logic row_ready_q;

  always @(negedge clk) begin
    #4;
    row_ready_q = row_ready;
    if (row_valid && row_ready) begin
      if (first_accept == 0) begin
        first_accept = cycle;
      end
      last_accept = cycle;
    end
  end

  task automatic wait_done(input int unsigned limit);
    int unsigned i;
    for (i = 0; i < limit; i++) begin
      @(negedge clk);
      if (sent == rows.size() && got[0] == sent && got[1] == sent && got[2] == sent && idle) begin
        break;
      end
    end
    expect_true(i < limit, $sformatf("job not drained: sent %0d of %0d, got %0d %0d %0d, idle %b",
                                     sent, rows.size(), got[0], got[1], got[2], idle));
    repeat (4) @(negedge clk);
    expect_true(idle, "idle_o low after the job drained");
  endtask

  // Expected checker result over the released rows
  task automatic expect_check(input bit check_en);
    int first = -1;
    for (int r = 0; r < rows.size(); r++) begin
      if (row_fails[r] && first < 0) begin
        first = r;
      end
    end
    if (Lite || !check_en || first < 0) begin
      expect_true(check.valid == 1'b0,
                  $sformatf("check_o reports row %0d, expected no failure", check.row));
    end else begin
      expect_true(check.valid && check.row == row_t'(first),
                  $sformatf("check_o %b row %0d, expected row %0d", check.valid, check.row,
                            first));
    end
  endtask

  // TESTS
  task automatic run_job(input int unsigned n, input int unsigned released, input elem_t p,
                         input bit mont, input bit check_en, input int unsigned fail_percent);
    make_rows(released, p, mont, fail_percent);
    start_job(row_t'(n), p, mont, check_en);
    wait_done(20 * released + 400);
    expect_check(check_en);
  endtask

  task automatic test_random();
    valid_percent = 70;
    ready_percent = '{60, 80, 40};
    run_job(300, 300, MainModulus, 1'b1, 1'b1, 0);
    run_job(300, 300, MainModulus, 1'b0, 1'b1, 0);
    // At a reduced ElemWidth every bit of the rows is random above the element, which the
    // streams must send as zero and the checker must ignore
    if (ElemWidth < ElemBits) begin
      make_rows(300, MainModulus, 1'b0, 0);
      foreach (rows[r]) begin
        rows[r].az = random_below('1);
        rows[r].bz = random_below('1);
        rows[r].cz = random_below('1);
      end
      start_job(300, MainModulus, 1'b0, 1'b0);
      wait_done(20 * 300 + 400);
      expect_check(1'b0);
      for (int k = 0; k < 2; k++) begin
        make_rows(300, MainModulus, k[0], 5);
        foreach (rows[r]) begin
          rows[r].az |= random_below('1) & ~ElemMask;
          rows[r].bz |= random_below('1) & ~ElemMask;
          rows[r].cz |= random_below('1) & ~ElemMask;
        end
        start_job(300, MainModulus, k[0], 1'b1);
        wait_done(20 * 300 + 400);
        expect_check(1'b1);
      end
    end
    expect_true(stall_pulses == stall_cycles,
                $sformatf("perf_out_stall_o pulsed %0d times in %0d stall cycles", stall_pulses,
                          stall_cycles));
    expect_true(stall_cycles > 0, "no stall cycle under backpressure");
  endtask

  // Enough rows for stream A to run OutDepth ahead of B after filling its own buffer
  localparam int unsigned HoldRows = 3 * OutDepth + 4;

  task automatic test_hold();
    hold = '{1'b1, 1'b0, 1'b0};
    make_rows(HoldRows, MainModulus, 1'b1, 0);
    start_job(HoldRows, MainModulus, 1'b1, 1'b1);
    repeat (400) @(negedge clk);
    expect_true(got[0] == 0 && sent == OutDepth && got[1] == OutDepth && got[2] == OutDepth,
                $sformatf("with stream A held: sent %0d, got %0d %0d %0d", sent, got[0], got[1],
                          got[2]));
    expect_true(!row_ready, "row_room_o high with stream A full");
    expect_true(stall_pulses >= 350, "perf_out_stall_o low while stream A is held");
    hold = '{1'b0, 1'b1, 1'b0};
    repeat (400) @(negedge clk);
    expect_true(got[0] - got[1] == OutDepth,
                $sformatf("stream A ran %0d rows ahead of B, expected %0d", got[0] - got[1],
                          OutDepth));
    hold = '{1'b0, 1'b0, 1'b0};
    wait_done(2000);
    expect_check(1'b1);
  endtask

  // Cz values whose p - Cz borrows across 64-bit pieces or meets equal
  // pieces. Az = 1 (in the job's domain) and Bz = Cz hold, Cz + 1 fails.
  task automatic make_edge_rows(input elem_t p, input bit mont, input bit with_failures);
    elem_t values [$];
    elem_t one;
    source_on = 1'b0;
    rows.delete();
    row_fails.delete();
    one = mont ? to_mont(elem_t'(1), p) : elem_t'(1);
    values = '{elem_t'(0), elem_t'(1), elem_t'(2), p - 1, p - 2};
    for (int k = 1; k < 4; k++) begin
      elem_t piece = elem_t'(1) << (64 * k);
      values.push_back(piece);
      values.push_back(piece - 1);
      values.push_back(p + 1 - piece);
      values.push_back(p - piece);
      values.push_back(p & ~(piece - 1));
    end
    foreach (values[i]) begin
      if (values[i] < p) begin
        ksv_row_out_t x;
        x.row = row_t'(rows.size());
        x.az  = one;
        x.bz  = values[i];
        x.cz  = values[i];
        rows.push_back(x);
        row_fails.push_back(1'b0);
      end
    end
    if (with_failures) begin
      foreach (values[i]) begin
        if (values[i] < p) begin
          ksv_row_out_t x;
          x.row = row_t'(rows.size());
          x.az  = one;
          x.bz  = values[i];
          x.cz  = elem_t'((wide_t'(values[i]) + 1) % wide_t'(p));
          rows.push_back(x);
          row_fails.push_back(1'b1);
        end
      end
    end
  endtask

  task automatic test_check(input bit mont, input elem_t p);
    valid_percent = 90;
    ready_percent = '{90, 90, 90};
    // Rows that all hold, then rows with failures
    run_job(200, 200, p, mont, 1'b1, 0);
    run_job(200, 200, p, mont, 1'b1, 5);
    run_job(200, 200, p, mont, 1'b1, 50);
    // A failure on row 0 and on the last row only
    for (int k = 0; k < 2; k++) begin
      int unsigned bad_row = (k == 0) ? 0 : 49;
      make_rows(50, p, mont, 0);
      rows[bad_row].cz      = elem_t'((wide_t'(rows[bad_row].cz) + 1) % wide_t'(p));
      row_fails[bad_row]    = 1'b1;
      start_job(50, p, mont, 1'b1);
      wait_done(2000);
      expect_check(1'b1);
    end
    // Piece boundaries of p - Cz, all passing, then with failures after them
    for (int k = 0; k < 2; k++) begin
      make_edge_rows(p, mont, k == 1);
      start_job(row_t'(rows.size()), p, mont, 1'b1);
      wait_done(2000);
      expect_check(1'b1);
    end
    // The checker off for the job
    run_job(100, 100, p, mont, 1'b0, 50);
  endtask

  task automatic test_killed();
    // 500 rows, only 120 released: no TLAST, the checker still finishes
    run_job(500, 120, MainModulus, 1'b0, 1'b1, 3);
    // Nothing released at all, and N = 0
    run_job(500, 0, MainModulus, 1'b1, 1'b1, 0);
    run_job(0, 0, MainModulus, 1'b0, 1'b1, 0);
  endtask

  // An aborted ksv_acc stops offering rows. With every stream held exactly
  // OutDepth rows have been taken, and they all leave.
  task automatic test_abort();
    hold = '{1'b1, 1'b1, 1'b1};
    make_rows(HoldRows, MainModulus, 1'b1, 5);
    start_job(HoldRows, MainModulus, 1'b1, 1'b1);
    repeat (400) @(negedge clk);
    expect_true(sent == OutDepth && got[0] == 0 && got[1] == 0 && got[2] == 0 && !row_ready,
                $sformatf("with every stream held: sent %0d, got %0d %0d %0d, ready %b", sent,
                          got[0], got[1], got[2], row_ready));
    source_on = 1'b0;
    rows      = rows[0:sent-1];
    row_fails = row_fails[0:sent-1];
    hold      = '{1'b0, 1'b0, 1'b0};
    wait_done(2000);
    expect_check(1'b1);
    // Every row taken before the source stops, so the last row carries TLAST
    valid_percent = 80;
    hold = '{1'b1, 1'b0, 1'b0};
    make_rows(OutDepth + 8, MainModulus, 1'b0, 5);
    start_job(OutDepth + 8, MainModulus, 1'b0, 1'b1);
    repeat (200) @(negedge clk);
    expect_true(sent == OutDepth, $sformatf("with stream A held: sent %0d", sent));
    hold = '{1'b0, 1'b0, 1'b0};
    wait_done(2000);
    source_on = 1'b0;
    expect_check(1'b1);
  endtask

  task automatic test_rate(input bit check_en);
    longint unsigned span;
    valid_percent = 100;
    ready_percent = '{100, 100, 100};
    run_job(400, 400, MainModulus, 1'b0, check_en, 0);
    span = last_accept - first_accept + 1;
    if (check_en && !Lite) begin
      $display("400 rows admitted in %0d cycles with the checker", span);
    end else begin
      $display("400 rows admitted in %0d cycles without the checker", span);
    end
    if (check_en && !Lite) begin
      expect_true(span <= 2 * 400 + 40, $sformatf("400 checked rows took %0d cycles", span));
    end else begin
      expect_true(span <= 400 + 4, $sformatf("400 rows took %0d cycles", span));
    end
  endtask

  // Random odd moduli from 2 bits to the widest the multiplier takes, in both domains
  task automatic test_check_moduli();
    for (int k = 0; k < 6; k++) begin
      int unsigned bits;
      elem_t       p;
      bits = (k == 0) ? 2 : (k == 1) ? ElemWidth - 1 : $urandom_range(ElemWidth - 1, 2);
      p    = random_below('1) & ((elem_t'(1) << bits) - 1);
      p[bits-1] = 1'b1;
      p[0]      = 1'b1;
      $display("modulus %0h of %0d bits", p, bits);
      test_check(k[0], p);
    end
  endtask

  // MAIN
  initial begin
    string name;
    // The reset falls after time 0, so the asynchronous reset sees an edge
    // whatever the random initial value of every flop is.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    job       = '0;
    job_start = 1'b0;
    row       = '0;
    row_valid = 1'b0;
    row_ready_q = 1'b0;
    for (int s = 0; s < 3; s++) begin
      axis_rsp[s]  = '0;
      held_prev[s] = 1'b0;
    end
    if (!$value$plusargs("case=%s", name)) begin
      name = "random";
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    expect_true(idle && !check.valid, "idle_o low or check_o set after reset");
`ifdef TB_LAYOUT
    expect_true(u_dut.Cfg == Cfg, "the layout wrapper binds another configuration than Cfg");
`endif
    $display("OutDepth %0d, ElemWidth %0d", OutDepth, ElemWidth);

    case (name)
      "random":      test_random();
      "hold":        test_hold();
      "check_mont":  test_check(1'b1, MainModulus);
      "check_std":   test_check(1'b0, MainModulus);
      "check_small": begin
        test_check(1'b1, SmallModulus);
        test_check(1'b0, SmallModulus);
      end
      "check_moduli": test_check_moduli();
      "killed":      test_killed();
      "abort":       test_abort();
      "rate":        test_rate(1'b0);
      "rate_check":  test_rate(1'b1);
      default: begin
        $display("ERROR: unknown case %s", name);
        errors++;
      end
    endcase

    $display("%0d checks, %0d errors (%s build, case %s)", checks, errors, Lite ? "lite" : "full",
             name);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
