// Unit testbench of ksv_regs: generated register sweep and directed sequencing checks.
module tb_ksv_regs;
  import ksv_pkg::*;
  import ksv_reg_defs_pkg::*;
  import ksv_reg_sweep_pkg::*;
  import tb_apb_host_pkg::*;

`ifdef KSV_LITE
  localparam bit Lite = 1'b1;
`else
  localparam bit Lite = 1'b0;
`endif

  // TB_LAYOUT places the layout wrapper, and Cfg repeats the field that it reduces
  function automatic ksv_cfg_t tb_cfg(ksv_cfg_t build_cfg);
    ksv_cfg_t cfg = build_cfg;
`ifdef TB_LAYOUT
    cfg.NumContexts = 2;
`endif
    return cfg;
  endfunction

  localparam ksv_cfg_t    Cfg            = tb_cfg(Lite ? KsvLiteCfg : KsvFullCfg);
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned JobDepth       = 8;
  localparam int unsigned CmpDepth       = 8;
  localparam int unsigned NumContexts    = Cfg.NumContexts;

  // Contexts of the directed cases: one that a job names, another one, and one that no job
  // of the case names while it runs (2, 1 and 3 at four contexts)
  localparam int unsigned CtxNamed = (NumContexts > 2) ? 2 : 1;
  localparam int unsigned CtxOther = CtxNamed - 1;
  localparam int unsigned CtxFree  = (NumContexts > 3) ? 3 : CtxOther;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  tb_apb_if apb (.clk_i(clk));

  ksv_job_t   job;
  logic       job_start;
  row_t       kill_row;
  logic       abort;
  ksv_err_t   err [4];
  logic [4:0] idle;
  row_t       head;
  ksv_check_t check;
  logic [7:0] perf;
  logic       irq;

`ifdef TB_LAYOUT
  `define TB_REGS_DUT ksv_regs_pnr #(.Lite(Lite))
  `define TB_REGS_CORE u_dut.u_unit
`else
  `define TB_REGS_DUT ksv_regs #(.Cfg(Cfg))
  `define TB_REGS_CORE u_dut
`endif

  `TB_REGS_DUT u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .apb_req_i           (apb.req),
    .apb_rsp_o           (apb.rsp),
    .irq_o               (irq),
    .job_o               (job),
    .job_start_o         (job_start),
    .kill_row_o          (kill_row),
    .abort_o             (abort),
    .struct_err_i        (err[0]),
    .coef_err_i          (err[1]),
    .gather_err_i        (err[2]),
    .acc_err_i           (err[3]),
    .struct_idle_i       (idle[0]),
    .coef_idle_i         (idle[1]),
    .gather_idle_i       (idle[2]),
    .acc_idle_i          (idle[3]),
    .out_idle_i          (idle[4]),
    .acc_head_i          (head),
    .check_i             (check),
    .perf_nonzero_i      (perf[0]),
    .perf_wit_read_i     (perf[1]),
    .perf_cache_lookup_i (perf[2]),
    .perf_cache_hit_i    (perf[3]),
    .perf_cache_merge_i  (perf[4]),
    .perf_coef_lookup_i  (perf[5]),
    .perf_coef_miss_i    (perf[6]),
    .perf_out_stall_i    (perf[7])
  );

  // CHECKING
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void expect_true(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR @%0d: %s", cycle, what);
    end
  endfunction

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  // APB HELPERS
  tb_apb_host host;

  // One process makes every transfer and checks its response, and the
  // tasks below only hand it the request. Every task call is inlined, so a
  // check written into them would be compiled once per call site.
  bit          bus_pending = 1'b0;
  bit          bus_write;
  logic [11:0] bus_addr;
  logic [31:0] bus_wdata;
  logic [31:0] bus_rdata;
  logic [ 3:0] bus_strb;
  bit          bus_want_err;
  string       bus_what;
  event        bus_done;

  initial begin
    forever begin
      logic e;
      wait (bus_pending);
      if (bus_write) begin
        host.write(bus_addr, bus_wdata, bus_strb, e);
        expect_true(e === bus_want_err,
                    $sformatf("%s: write of 'h%03h gave PSLVERR %b, expected %b", bus_what,
                              bus_addr, e, bus_want_err));
      end else begin
        host.read(bus_addr, bus_rdata, e);
        expect_true(e === 1'b0, $sformatf("read of 'h%03h returned PSLVERR", bus_addr));
      end
      bus_pending = 1'b0;
      ->bus_done;
    end
  end

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bus_write   = 1'b0;
    bus_addr    = addr;
    bus_pending = 1'b1;
    @(bus_done);
    data = bus_rdata;
  endtask

  task automatic rd_expect(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    rd(addr, data);
    expect_true(data === want, $sformatf("%s: 'h%03h reads 'h%08h, expected 'h%08h", what, addr,
                                         data, want));
  endtask

  task automatic wr_strb(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                         input bit want_err, input string what);
    bus_write    = 1'b1;
    bus_addr     = addr;
    bus_wdata    = data;
    bus_strb     = strb;
    bus_want_err = want_err;
    bus_what     = what;
    bus_pending  = 1'b1;
    @(bus_done);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    wr_strb(addr, data, 4'hF, 1'b0, "write");
  endtask

  function automatic logic [31:0] field(logic [31:0] value, int unsigned lsb, int unsigned width);
    return (value >> lsb) & ((64'd1 << width) - 1);
  endfunction

  // UNIT MOCKS
  // The mocked units go busy at job_start, release rows one per cycle up to
  // kill_row and go idle after at least busy_cycles. On abort the mocked
  // ksv_acc reports StatusAbort at its head and releases nothing more.
  int unsigned mock_busy_cycles = 20;
  int unsigned mock_left;
  bit          mock_active = 1'b0;
  bit          mock_aborted;
  int unsigned abort_pulses = 0;
  int unsigned abort_pulse_ids [$];  // job id of the job running at each pulse
  row_t        abort_report_row;     // row the mocked ksv_acc reported
  bit          job_open = 1'b0;  // from job_start_o until the record is written
  ksv_job_t    started [$];
  longint unsigned start_cycle;
  ksv_job_t    job_at_start;

  ksv_err_t    test_err [4];
  logic [7:0]  event_level;

  always @(negedge clk) begin
    if (rst_n) begin
      err[3] = test_err[3];
      if (abort) begin
        abort_pulses++;
        abort_pulse_ids.push_back(job_at_start.desc.job_id);
        expect_true(job_open, "abort_o pulsed with no job running");
      end
      if (job_start) begin
        expect_true(!mock_active, "job_start_o while the previous job runs");
        expect_true(kill_row == job.desc.num_rows, "kill_row_o is not num_rows at job_start_o");
        started.push_back(job);
        job_at_start = job;
        start_cycle  = cycle;
        mock_active  = 1'b1;
        job_open     = 1'b1;
        mock_aborted = 1'b0;
        mock_left    = mock_busy_cycles;
        head         = '0;
        idle         = (mock_busy_cycles == 0) ? '1 : '0;
      end else if (mock_active) begin
        expect_true(job == job_at_start, "job_o changed during the job");
        if (abort && !mock_aborted) begin
          mock_aborted = 1'b1;
          err[3]       = '{valid: 1'b1, row: head, code: StatusAbort};
          abort_report_row = head;
          mock_left    = (mock_left > 3) ? 3 : mock_left;
        end
        if (!mock_aborted && head < kill_row) begin
          head = head + 1;
        end
        if (mock_left != 0) begin
          mock_left--;
        end else if (mock_aborted || head >= kill_row) begin
          idle        = '1;
          mock_active = 1'b0;
        end
      end
      if (`TB_REGS_CORE.record_valid) begin
        job_open = 1'b0;
      end
      err[0] = test_err[0];
      err[1] = test_err[1];
      err[2] = test_err[2];
      perf   = mock_active ? event_level : 8'h00;
    end else begin
      mock_active = 1'b0;
      job_open    = 1'b0;
      idle        = '1;
      head        = '0;
    end
  end

  // Raise reports for exactly one cycle
  task automatic report(input ksv_err_t s, input ksv_err_t c, input ksv_err_t g,
                        input ksv_err_t a);
    @(posedge clk);
    test_err[0] = s;
    test_err[1] = c;
    test_err[2] = g;
    test_err[3] = a;
    @(posedge clk);
    for (int i = 0; i < 4; i++) begin
      test_err[i] = '0;
    end
  endtask

  function automatic ksv_err_t rep(row_t row, status_e code);
    return '{valid: 1'b1, row: row, code: code};
  endfunction

  // JOB HELPERS
  function automatic ksv_desc_t make_desc(int unsigned id, int unsigned ctx, row_t rows);
    ksv_desc_t d;
    for (int m = 0; m < 3; m++) begin
      d.matrix[m].ptr_base   = {$urandom, $urandom} & ~64'h7;
      d.matrix[m].entry_base = {$urandom, $urandom} & ~64'h7;
    end
    d.witness_base = {$urandom, $urandom} & ~64'h3F;
    d.witness_len  = {1'($urandom), 32'($urandom)};
    d.num_rows     = rows;
    d.table_base   = {$urandom, $urandom} & ~64'h1F;
    d.table_len    = 21'($urandom);
    d.context_idx  = 2'(ctx);
    d.mont_domain  = 1'($urandom);
    d.check_en     = 1'b0;
    d.job_id       = 16'(id);
    return d;
  endfunction

  // The staging words come from a function that is not inlined, and the
  // writes go through one loop, because every task call is inlined and this
  // runs for every push.
  localparam int unsigned NumStaged = 21;

  function automatic void stage_words(input ksv_desc_t d,
                                      output logic [11:0] addr[NumStaged],
                                      output logic [31:0] data[NumStaged]);
    /*verilator no_inline_task*/
    logic [11:0] ptr_lo[3];
    logic [11:0] ent_lo[3];
    ptr_lo = '{A_PTR_LO_OFFSET, B_PTR_LO_OFFSET, C_PTR_LO_OFFSET};
    ent_lo = '{A_ENT_LO_OFFSET, B_ENT_LO_OFFSET, C_ENT_LO_OFFSET};
    for (int m = 0; m < 3; m++) begin
      addr[4*m]     = ptr_lo[m];
      data[4*m]     = d.matrix[m].ptr_base[31:0];
      addr[4*m+1]   = ptr_lo[m] + 4;
      data[4*m+1]   = d.matrix[m].ptr_base[63:32];
      addr[4*m+2]   = ent_lo[m];
      data[4*m+2]   = d.matrix[m].entry_base[31:0];
      addr[4*m+3]   = ent_lo[m] + 4;
      data[4*m+3]   = d.matrix[m].entry_base[63:32];
    end
    addr[12] = WIT_BASE_LO_OFFSET;
    data[12] = d.witness_base[31:0];
    addr[13] = WIT_BASE_HI_OFFSET;
    data[13] = d.witness_base[63:32];
    addr[14] = WIT_LEN_LO_OFFSET;
    data[14] = d.witness_len[31:0];
    addr[15] = WIT_LEN_HI_OFFSET;
    data[15] = 32'(d.witness_len[32]);
    addr[16] = NUM_ROWS_OFFSET;
    data[16] = d.num_rows;
    addr[17] = TAB_BASE_LO_OFFSET;
    data[17] = d.table_base[31:0];
    addr[18] = TAB_BASE_HI_OFFSET;
    data[18] = d.table_base[63:32];
    addr[19] = TAB_LEN_OFFSET;
    data[19] = 32'(d.table_len);
    addr[20] = JOB_CFG_OFFSET;
    data[20] = (32'(d.job_id) << JOB_CFG_JOB_ID_LSB) | (32'(d.check_en) << JOB_CFG_CHECK_EN_LSB) |
               (32'(d.mont_domain) << JOB_CFG_MONT_DOMAIN_LSB) |
               (32'(d.context_idx) << JOB_CFG_CONTEXT_LSB);
  endfunction

  task automatic stage(input ksv_desc_t d);
    logic [11:0] addr[NumStaged];
    logic [31:0] data[NumStaged];
    stage_words(d, addr, data);
    for (int i = 0; i < NumStaged; i++) begin
      wr(addr[i], data[i]);
    end
  endtask

  ksv_desc_t pushed [$];

  task automatic push_job(input ksv_desc_t d, input bit want_err);
    stage(d);
    wr_strb(JOB_PUSH_OFFSET, 32'h1, 4'hF, want_err, "JOB_PUSH");
    if (!want_err) begin
      pushed.push_back(d);
    end
  endtask

  // Context values kept by the testbench, from its own writes
  logic [31:0] ctx_model [4][13];

  function automatic logic [11:0] ctx_addr(int unsigned c, int unsigned w);
    return CTX0_MOD_0_OFFSET + 12'(c * 'h40 + w * 4);
  endfunction

  task automatic write_context(input int unsigned c, input bit want_err);
    logic [31:0] v [13];
    for (int w = 0; w < 13; w++) begin
      v[w] = $urandom;
    end
    v[11] &= 32'h1;
    v[12] &= 32'h1FF;
    for (int w = 0; w < 13; w++) begin
      wr_strb(CTX0_MOD_0_OFFSET + 12'(c * 'h40 + w * 4), v[w], 4'hF, want_err, "context write");
      if (!want_err) begin
        ctx_model[c][w] = v[w];
      end
    end
  endtask

  function automatic ksv_context_t model_context(int unsigned c);
    ksv_context_t x;
    for (int w = 0; w < 8; w++) begin
      x.modulus[32*w+:32] = ctx_model[c][w];
    end
    x.mont_ninv  = {ctx_model[c][9], ctx_model[c][8]};
    x.barrett_mu = {ctx_model[c][11][0], ctx_model[c][10]};
    x.nbits      = ctx_model[c][12][8:0];
    return x;
  endfunction

  task automatic set_enable(input bit on);
    wr(CTRL_OFFSET, 32'(on) << CTRL_ENABLE_LSB);
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Two rising edges after a report, sampled away from the edge
  task automatic after_report();
    repeat (2) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic wait_idle_engine(input int unsigned limit);
    logic [31:0] s;
    for (int i = 0; i < limit; i++) begin
      rd(STATUS_OFFSET, s);
      if (!s[STATUS_BUSY_LSB] && s[STATUS_JOBQ_EMPTY_LSB]) begin
        return;
      end
    end
    expect_true(1'b0, "engine did not go idle");
  endtask

  // Read and pop the head record, checking it against the expected fields
  task automatic pop_record(input int unsigned id, input status_e code, input row_t row,
                            input bit chk_en, input bit chk_fail, input row_t chk_row);
    logic [31:0] info;
    logic [31:0] value;
    rd(CMP_INFO_OFFSET, info);
    expect_true(info[CMP_INFO_VALID_LSB], "CMP_INFO.VALID clear where a record is expected");
    expect_true(field(info, CMP_INFO_JOB_ID_LSB, CMP_INFO_JOB_ID_WIDTH) == id,
                $sformatf("record job id %0d, expected %0d",
                          field(info, CMP_INFO_JOB_ID_LSB, CMP_INFO_JOB_ID_WIDTH), id));
    expect_true(field(info, CMP_INFO_STATUS_LSB, CMP_INFO_STATUS_WIDTH) == 32'(code),
                $sformatf("record status %0d, expected %0d",
                          field(info, CMP_INFO_STATUS_LSB, CMP_INFO_STATUS_WIDTH), code));
    expect_true(info[CMP_INFO_CHECK_EN_LSB] == chk_en, "record CHECK_EN");
    expect_true(info[CMP_INFO_CHECK_FAIL_LSB] == chk_fail, "record CHECK_FAIL");
    rd(CMP_ROW_OFFSET, value);
    expect_true(value == row, $sformatf("record row %0d, expected %0d", value, row));
    rd(CMP_CHECK_ROW_OFFSET, value);
    expect_true(value == chk_row, $sformatf("record check row %0d, expected %0d", value, chk_row));
    wr(CMP_POP_OFFSET, 32'h1);
  endtask

  // Compare the started jobs with the pushed descriptors and the contexts
  task automatic check_started();
    expect_true(started.size() == pushed.size(),
                $sformatf("%0d jobs started, %0d pushed", started.size(), pushed.size()));
    while (started.size() != 0 && pushed.size() != 0) begin
      ksv_job_t  j = started.pop_front();
      ksv_desc_t d = pushed.pop_front();
      expect_true(j.desc == d, $sformatf("descriptor of job %0d differs from the staged one",
                                         d.job_id));
      expect_true(j.ctx == model_context(d.context_idx),
                  $sformatf("context of job %0d differs", d.job_id));
    end
  endtask

  // TESTS
  // The generated sweep holds the reset values of four contexts. With fewer, the registers of
  // the missing contexts are holes and CAPS.NUM_CONTEXTS gives the count.
  function automatic bit context_absent(logic [11:0] addr);
    return addr[11:8] == CTX0_MOD_0_OFFSET[11:8] && 32'(addr[7:6]) >= NumContexts;
  endfunction

  task automatic check_reset_values(ksv_reg_sweep sweep);
    logic [31:0] data;
    logic [31:0] want;
    logic        err;
    if (NumContexts == 4) begin
      sweep.check_resets();
      return;
    end
    for (int i = 0; i < NUM_REGS; i++) begin
      want = Lite ? REGS[i].reset_lite : REGS[i].reset_full;
      if (REGS[i].offset == CAPS_OFFSET) begin
        want = (want & ~CAPS_NUM_CONTEXTS_MASK) | (32'(NumContexts) << CAPS_NUM_CONTEXTS_LSB);
      end
      host.read(REGS[i].offset, data, err);
      if (context_absent(REGS[i].offset)) begin
        sweep.expect_equal({"PSLVERR of the absent ", reg_name(i)}, REGS[i].offset, 32'(err),
                           32'd1);
        sweep.expect_equal({"data of the absent ", reg_name(i)}, REGS[i].offset, data, 32'd0);
      end else begin
        sweep.expect_equal({"PSLVERR of ", reg_name(i)}, REGS[i].offset, 32'(err), 32'd0);
        sweep.expect_equal({"reset value of ", reg_name(i)}, REGS[i].offset, data, want);
      end
    end
  endtask

  task automatic test_sweep();
    ksv_reg_sweep sweep = new(host, Lite);
    logic         err;
    if (NumContexts == 4) begin
      sweep.run();
    end else begin
      check_reset_values(sweep);
      sweep.probe_holes(1'b1);
      for (int c = NumContexts; c < 4; c++) begin
        for (int w = 0; w < 13; w++) begin
          host.write(ctx_addr(c, w), 32'hFFFF_FFFF, 4'hF, err);
          sweep.expect_equal("PSLVERR of a write to an absent context", ctx_addr(c, w), 32'(err),
                             32'd1);
        end
      end
      check_reset_values(sweep);
      $display("SWEEP: %0d checks, %0d errors at %0d contexts", sweep.checks, sweep.errors,
               NumContexts);
    end
    checks += sweep.checks;
    errors += sweep.errors;
  endtask

  task automatic test_access();
    logic [31:0] v;
    // Byte strobes on an RW register
    wr(NUM_ROWS_OFFSET, 32'h1122_3344);
    wr_strb(NUM_ROWS_OFFSET, 32'hAABB_CCDD, 4'b0101, 1'b0, "strobed write");
    rd_expect(NUM_ROWS_OFFSET, 32'h11BB_33DD, "PSTRB selects bytes");
    wr_strb(NUM_ROWS_OFFSET, 32'hFFFF_FFFF, 4'b0000, 1'b0, "write with PSTRB 0");
    rd_expect(NUM_ROWS_OFFSET, 32'h11BB_33DD, "PSTRB 0 changes nothing");
    // Unused bits read 0
    wr(TAB_LEN_OFFSET, 32'hFFFF_FFFF);
    rd_expect(TAB_LEN_OFFSET, 32'h001F_FFFF, "TAB_LEN keeps 21 bits");
    wr(JOB_CFG_OFFSET, 32'hFFFF_FFFF);
    rd_expect(JOB_CFG_OFFSET, 32'hFFFF_0033, "JOB_CFG keeps its fields");
    wr(ctx_addr(CtxNamed, 12), 32'hFFFF_FFFF);
    rd_expect(ctx_addr(CtxNamed, 12), 32'h0000_01FF, "NBITS keeps 9 bits");
    // Writes to RO registers are refused and change nothing
    wr_strb(ID_OFFSET, 32'h0, 4'hF, 1'b1, "write to ID");
    rd_expect(ID_OFFSET, 32'h4B53_5601, "ID after a refused write");
    wr_strb(STATUS_OFFSET, 32'h0, 4'hF, 1'b1, "write to STATUS");
    wr_strb(PERF_CYCLES_LO_OFFSET, 32'h0, 4'hF, 1'b1, "write to PERF_CYCLES_LO");
    wr_strb(CMP_INFO_OFFSET, 32'hFFFF_FFFF, 4'hF, 1'b1, "write to CMP_INFO");
    rd_expect(CMP_INFO_OFFSET, 32'h0, "CMP_INFO after a refused write");
    // WO registers read 0, PSTRB 0 pushes and pops nothing
    rd_expect(JOB_PUSH_OFFSET, 32'h0, "JOB_PUSH reads 0");
    rd_expect(CMP_POP_OFFSET, 32'h0, "CMP_POP reads 0");
    wr_strb(JOB_PUSH_OFFSET, 32'h1, 4'h0, 1'b0, "JOB_PUSH with PSTRB 0");
    rd(STATUS_OFFSET, v);
    expect_true(field(v, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) == 0,
                "JOB_PUSH with PSTRB 0 pushed a job");
    wr_strb(CMP_POP_OFFSET, 32'h1, 4'h0, 1'b0, "CMP_POP with PSTRB 0 on an empty queue");
    wr_strb(CMP_POP_OFFSET, 32'h1, 4'hF, 1'b1, "CMP_POP on an empty queue");
    // Pulse fields read 0
    wr(CTRL_OFFSET, 32'h7);
    rd_expect(CTRL_OFFSET, 32'h1, "CTRL reads ENABLE only");
    wr(CTRL_OFFSET, 32'h0);
    // Unaligned and top-of-space holes
    wr_strb(12'hFFC, 32'h1, 4'hF, 1'b1, "write to 'hFFC");
    wr_strb(12'h020, 32'h1, 4'hF, 1'b1, "write to 'h020");
  endtask

  task automatic test_push_full();
    logic [31:0] v;
    set_enable(1'b0);
    for (int i = 0; i < JobDepth; i++) begin
      push_job(make_desc(100 + i, i % NumContexts, 5 + i), 1'b0);
    end
    rd(STATUS_OFFSET, v);
    expect_true(v[STATUS_JOBQ_FULL_LSB] && !v[STATUS_JOBQ_EMPTY_LSB], "STATUS with 8 jobs");
    expect_true(field(v, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) == JobDepth,
                "JOBQ_COUNT with 8 jobs");
    push_job(make_desc(999, 1, 7), 1'b1);
    rd(STATUS_OFFSET, v);
    expect_true(field(v, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) == JobDepth,
                "refused push changed the queue");
    expect_true(started.size() == 0, "a job started with ENABLE clear");
    set_enable(1'b1);
    wait_idle_engine(2000);
    for (int i = 0; i < JobDepth; i++) begin
      pop_record(100 + i, StatusOk, 0, 1'b0, 1'b0, 0);
    end
    rd_expect(CMP_INFO_OFFSET, 32'h0, "completion queue after 8 pops");
    check_started();
  endtask

  task automatic test_context();
    logic [31:0] v;
    set_enable(1'b0);
    for (int c = 0; c < NumContexts; c++) begin
      write_context(c, 1'b0);
    end
    push_job(make_desc(7, CtxNamed, 4), 1'b0);
    rd(ctx_addr(CtxNamed, 3), v);
    write_context(CtxNamed, 1'b1);
    rd_expect(ctx_addr(CtxNamed, 3), v, "refused context write changed the context");
    wr_strb(ctx_addr(CtxNamed, 0), 32'h1, 4'h0, 1'b0, "context write with PSTRB 0");
    write_context(CtxOther, 1'b0);
    // Named while running
    mock_busy_cycles = 300;
    set_enable(1'b1);
    wait (mock_active);
    write_context(CtxNamed, 1'b1);
    write_context(CtxFree, 1'b0);
    wait_idle_engine(2000);
    check_started();
    write_context(CtxNamed, 1'b0);
    pop_record(7, StatusOk, 0, 1'b0, 1'b0, 0);
    // A flushed job no longer names its context
    set_enable(1'b0);
    push_job(make_desc(8, CtxFree, 4), 1'b0);
    write_context(CtxFree, 1'b1);
    wr(CTRL_OFFSET, 32'h1 << CTRL_FLUSH_LSB);
    pushed.delete();
    write_context(CtxFree, 1'b0);
    mock_busy_cycles = 20;
  endtask

  // A push naming a context at or above NumContexts is refused and changes nothing. Every
  // context below it is accepted and its job runs on that context.
  task automatic test_context_range();
    logic [31:0] v;
    int unsigned ids[$];
    set_enable(1'b0);
    for (int c = 0; c < NumContexts; c++) begin
      write_context(c, 1'b0);
    end

    // Refused pushes alone enter nothing and name no context
    for (int c = NumContexts; c < 4; c++) begin
      push_job(make_desc(40 + c, c, 3), 1'b1);
    end
    rd(STATUS_OFFSET, v);
    expect_true(v[STATUS_JOBQ_EMPTY_LSB], "a push naming an absent context entered the queue");
    for (int c = 0; c < NumContexts; c++) begin
      write_context(c, 1'b0);
    end

    // Pushes in every context, in and out of range, interleaved
    for (int i = 0; i < JobDepth; i++) begin
      int unsigned c = i % 4;
      push_job(make_desc(60 + i, c, 3 + i), c >= NumContexts);
      if (c < NumContexts) begin
        ids.push_back(60 + i);
      end
      rd(STATUS_OFFSET, v);
      expect_true(field(v, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) == ids.size(),
                  $sformatf("JOBQ_COUNT %0d after %0d accepted pushes",
                            field(v, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH), ids.size()));
    end

    // Only the accepted jobs run and write records
    set_enable(1'b1);
    wait_idle_engine(2000);
    check_started();
    foreach (ids[k]) begin
      pop_record(ids[k], StatusOk, 0, 1'b0, 1'b0, 0);
    end
    rd_expect(CMP_INFO_OFFSET, 32'h0, "a record for a refused push");
  endtask

  function automatic logic [31:0] abort_word(int unsigned id, bit enable);
    return (32'(id) << CTRL_ABORT_JOB_LSB) | CTRL_ABORT_MASK | (32'(enable) << CTRL_ENABLE_LSB);
  endfunction

  // Cycle and mocked head of the last CTRL write that sets ABORT, taken at
  // the edge that ends its setup phase
  longint unsigned abort_write_cycle;
  row_t            head_at_abort_write;
  int              job_at_abort_write;  // id of the mocked running job, -1 for none

  always @(posedge clk) begin
    if (apb.req.psel && !apb.req.penable && apb.req.pwrite && apb.req.paddr == CTRL_OFFSET &&
        apb.req.pstrb[0] && apb.req.pwdata[CTRL_ABORT_LSB]) begin
      abort_write_cycle   <= cycle;
      head_at_abort_write <= head;
      job_at_abort_write  <= mock_active ? int'(job_at_start.desc.job_id) : -1;
    end
  end

  task automatic test_abort();
    int unsigned pulses;
    set_enable(1'b1);

    // No job: nothing happens
    wr(CTRL_OFFSET, abort_word(0, 1'b1));
    wait_cycles(20);
    expect_true(abort_pulses == 0, "abort with no job pulsed abort_o");
    rd_expect(CMP_INFO_OFFSET, 32'h0, "abort with no job wrote a record");

    // Running job: another id does nothing, its own id aborts it
    mock_busy_cycles = 400;
    push_job(make_desc(21, 0, 1000), 1'b0);
    wait (mock_active);
    wait_cycles(50);
    wr(CTRL_OFFSET, abort_word(22, 1'b1));
    wr(CTRL_OFFSET, abort_word(21 + 'h100, 1'b1));
    wait_cycles(20);
    expect_true(abort_pulses == 0, "abort naming another job pulsed abort_o");
    rd_expect(CTRL_OFFSET, CTRL_ENABLE_MASK, "CTRL reads ABORT_JOB as 0");
    wr(CTRL_OFFSET, abort_word(21, 1'b1));
    wait_idle_engine(2000);
    expect_true(abort_pulses == 1, $sformatf("%0d abort pulses, expected 1", abort_pulses));
    pop_record(21, StatusAbort, abort_report_row, 1'b0, 1'b0, 0);

    // A job pushed afterwards runs normally
    push_job(make_desc(22, 0, 30), 1'b0);
    wait_idle_engine(2000);
    pop_record(22, StatusOk, 0, 1'b0, 1'b0, 0);
    expect_true(abort_pulses == 1, "abort reached the next job");

    // An abort written while the job is being launched still reaches it
    push_job(make_desc(23, 0, 1000), 1'b0);
    wr(CTRL_OFFSET, abort_word(23, 1'b1));
    wait_idle_engine(2000);
    expect_true(abort_pulses == 2, $sformatf("%0d abort pulses, expected 2", abort_pulses));
    pop_record(23, StatusAbort, abort_report_row, 1'b0, 1'b0, 0);

    // ENABLE and ABORT in one write do not abort the job the write lets start
    set_enable(1'b0);
    push_job(make_desc(24, 0, 100), 1'b0);
    wr(CTRL_OFFSET, abort_word(24, 1'b1));
    wait_idle_engine(2000);
    expect_true(abort_pulses == 2, "the write that set ENABLE aborted the job it started");
    pop_record(24, StatusOk, 0, 1'b0, 1'b0, 0);

    // ABORT_JOB bytes with PSTRB clear are taken as 0
    push_job(make_desc('h1234, 0, 1000), 1'b0);
    wait (mock_active);
    wait_cycles(20);
    wr_strb(CTRL_OFFSET, abort_word('h1234, 1'b1), 4'b0011, 1'b0, "abort with the id bytes off");
    wr_strb(CTRL_OFFSET, abort_word('h1234, 1'b1), 4'b1110, 1'b0, "abort with byte 0 off");
    wait_cycles(20);
    expect_true(abort_pulses == 2, "abort acted with its id bytes or ABORT bit strobed off");
    wr_strb(CTRL_OFFSET, abort_word('hFF34, 1'b1), 4'b0111, 1'b0, "abort with byte 3 off");
    wr_strb(CTRL_OFFSET, abort_word('h1234, 1'b1), 4'b0111, 1'b0, "abort with byte 3 off");
    wait_cycles(20);
    expect_true(abort_pulses == 2, "abort acted on an id whose byte 3 was strobed off");
    wait_idle_engine(2000);
    pop_record('h1234, StatusOk, 0, 1'b0, 1'b0, 0);
    push_job(make_desc('h0034, 0, 1000), 1'b0);
    wait (mock_active);
    wait_cycles(20);
    wr_strb(CTRL_OFFSET, abort_word('hAB34, 1'b1), 4'b0111, 1'b0,
            "abort of job 'h34 with byte 3 off");
    wait_idle_engine(2000);
    expect_true(abort_pulses == 3, "abort with byte 3 off did not reach job 'h34");
    pop_record('h0034, StatusAbort, abort_report_row, 1'b0, 1'b0, 0);

    // Abort after every row has been released: the report is at N and ignored
    mock_busy_cycles = 300;
    push_job(make_desc(25, 0, 40), 1'b0);
    wait (mock_active);
    wait (head == 40);
    wait_cycles(10);
    wr(CTRL_OFFSET, abort_word(25, 1'b1));
    wait_idle_engine(2000);
    expect_true(abort_pulses == 4, "abort after the last release did not reach the job");
    expect_true(abort_report_row == 40, $sformatf("mocked report at row %0d", abort_report_row));
    pop_record(25, StatusOk, 0, 1'b0, 1'b0, 0);

    // Abort below an earlier error row wins, with the abort's row
    mock_busy_cycles = 400;
    push_job(make_desc(26, 0, 1000), 1'b0);
    wait (mock_active);
    report(rep(900, StatusColumnRange), '0, '0, '0);
    wait_cycles(30);
    wr(CTRL_OFFSET, abort_word(26, 1'b1));
    wait_idle_engine(2000);
    pop_record(26, StatusAbort, abort_report_row, 1'b0, 1'b0, 0);
    expect_true(abort_report_row < 900, "the abort was not below the error row");
    check_started();
    pulses = abort_pulses;

    // Abort of job 27 written in each cycle around its end and the start of
    // job 28. It acts on job 27 only, and job 28 always finishes with OK.
    mock_busy_cycles = 12;
    for (int delay = 0; delay < 34; delay++) begin
      bit acted;
      abort_pulse_ids.delete();
      abort_report_row = '1;
      set_enable(1'b0);
      push_job(make_desc(27, 0, 12), 1'b0);
      push_job(make_desc(28, 0, 12), 1'b0);
      set_enable(1'b1);
      wait (job_start);
      @(posedge clk);
      wait_cycles(delay);
      wr(CTRL_OFFSET, abort_word(27, 1'b1));
      wait_idle_engine(2000);
      acted = abort_pulse_ids.size() != 0;
      foreach (abort_pulse_ids[i]) begin
        expect_true(abort_pulse_ids[i] == 27,
                    $sformatf("abort of job 27 written %0d cycles after its start reached job %0d",
                              delay, abort_pulse_ids[i]));
      end
      if (job_at_abort_write == 27 && head_at_abort_write + 2 < 12) begin
        expect_true(acted, $sformatf("abort written %0d cycles after the start, at head %0d, %s",
                                     delay, head_at_abort_write, "did not act"));
      end
      if (acted && abort_report_row < 12) begin
        pop_record(27, StatusAbort, abort_report_row, 1'b0, 1'b0, 0);
      end else begin
        pop_record(27, StatusOk, 0, 1'b0, 1'b0, 0);
      end
      pop_record(28, StatusOk, 0, 1'b0, 1'b0, 0);
      check_started();
    end
    mock_busy_cycles = 20;
  endtask

  task automatic test_flush();
    logic [31:0] v;
    mock_busy_cycles = 300;
    set_enable(1'b1);
    push_job(make_desc(31, 0, 10), 1'b0);
    wait (mock_active);
    for (int i = 0; i < 3; i++) begin
      push_job(make_desc(32 + i, 1, 10), 1'b0);
    end
    rd(STATUS_OFFSET, v);
    expect_true(field(v, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) == 3, "3 jobs queued");
    wr(CTRL_OFFSET, (32'h1 << CTRL_FLUSH_LSB) | 32'h1);
    rd(STATUS_OFFSET, v);
    expect_true(v[STATUS_JOBQ_EMPTY_LSB] && v[STATUS_BUSY_LSB],
                "after a flush the queue is empty and the job still runs");
    void'(pushed.pop_back());
    void'(pushed.pop_back());
    void'(pushed.pop_back());
    wait_idle_engine(2000);
    wait_cycles(50);
    pop_record(31, StatusOk, 0, 1'b0, 1'b0, 0);
    rd_expect(CMP_INFO_OFFSET, 32'h0, "flushed jobs wrote records");
    check_started();
    // The queue works after a flush
    mock_busy_cycles = 20;
    push_job(make_desc(36, 2 % NumContexts, 3), 1'b0);
    wait_idle_engine(2000);
    pop_record(36, StatusOk, 0, 1'b0, 1'b0, 0);
    check_started();
  endtask

  // FLUSH AROUND A RECORD
  // Cycle numbers below name the cycle that ends at the sampling edge, so a
  // write's setup phase and record_valid carry the cycle in which they act.
  longint unsigned start_cycles [$];
  longint unsigned record_cycles [$];
  int unsigned     record_ids [$];
  longint unsigned pop_cycles [$];
  longint unsigned irq_rises [$];
  longint unsigned flush_cycle;
  logic            irq_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_before <= 1'b0;
    end else begin
      irq_before <= irq;
      if (irq && !irq_before) irq_rises.push_back(cycle);
      if (job_start) start_cycles.push_back(cycle);
      if (`TB_REGS_CORE.jq_pop) pop_cycles.push_back(cycle);
      if (`TB_REGS_CORE.record_valid) begin
        record_cycles.push_back(cycle);
        record_ids.push_back(int'(`TB_REGS_CORE.record.job_id));
      end
      if (apb.req.psel && !apb.req.penable && apb.req.pwrite && apb.req.paddr == CTRL_OFFSET &&
          apb.req.pstrb[0] && apb.req.pwdata[CTRL_FLUSH_LSB]) begin
        flush_cycle <= cycle;
      end
    end
  end

  task automatic clear_trace();
    start_cycles.delete();
    record_cycles.delete();
    record_ids.delete();
    pop_cycles.delete();
    irq_rises.delete();
  endtask

  // Job 0 runs and job 1 waits behind it with only DONE enabled. A flush is
  // written in each cycle from 20 before to 6 after the record of job 0. The
  // mocked units end a job a fixed number of cycles after its start, which a
  // lone job measures first. Job 1 is removed when the flush acts no later
  // than the record cycle, and runs when the flush falls in its pop cycle
  // (the cycle after the record) or later. Job 2, pushed afterwards, must
  // always run.
  task automatic test_flush_edge();
    longint unsigned length;
    logic [31:0]     v;
    int              same_cycle_runs = 0;
    mock_busy_cycles = 40;
    wr(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK);
    wr(IRQ_STATUS_OFFSET, 32'h7);

    // lone job
    clear_trace();
    set_enable(1'b0);
    push_job(make_desc(499, 0, 10), 1'b0);
    set_enable(1'b1);
    wait_idle_engine(2000);
    expect_true(start_cycles.size() == 1 && record_cycles.size() == 1, "lone job: one start, one record");
    length = record_cycles[0] - start_cycles[0];
    expect_true(length > 30, $sformatf("lone job took %0d cycles, too few for the earliest flush", length));
    pop_record(499, StatusOk, 0, 1'b0, 1'b0, 0);
    check_started();
    wr(IRQ_STATUS_OFFSET, 32'h7);

    for (int offset = -20; offset <= 6; offset++) begin
      int unsigned     id0 = 500 + offset + 20;
      int unsigned     id1 = 600 + offset + 20;
      int unsigned     id2 = 700 + offset + 20;
      ksv_desc_t       job1;
      longint unsigned rec;
      longint unsigned target;
      bit              runs = (offset >= 1);
      string           at = $sformatf("flush at record %0d", offset);

      clear_trace();
      set_enable(1'b0);
      push_job(make_desc(id0, 0, 10), 1'b0);
      job1 = make_desc(id1, 1, 10);
      push_job(job1, 1'b0);
      set_enable(1'b1);
      while (start_cycles.size() == 0) @(negedge clk);
      rec    = start_cycles[0] + length;
      target = longint'(rec) + offset;

      // setup phase of the flush in cycle target
      @(posedge clk);
      #1;
      while (cycle < target) begin
        @(posedge clk);
        #1;
      end
      expect_true(cycle == target, $sformatf("%s: missed cycle %0d", at, target));
      wr(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_FLUSH_MASK);
      expect_true(flush_cycle == target, $sformatf("%s: flush acted in cycle %0d, wanted %0d", at,
                                                   flush_cycle, target));
      rd(STATUS_OFFSET, v);
      expect_true(v[STATUS_JOBQ_EMPTY_LSB] && field(v, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) == 0,
                  $sformatf("%s: STATUS %08h after the flush", at, v));

      // a flushed job no longer names its context
      if (!runs) begin
        write_context(1, 1'b0);
        void'(pushed.pop_back());
      end

      wait_idle_engine(2000);
      wait_cycles(4);

      // job 0: one record in the expected cycle, DONE and irq_o
      expect_true(record_cycles.size() != 0 && record_cycles[0] == rec,
                  $sformatf("%s: record of job 0 not in cycle %0d", at, rec));
      expect_true(irq_rises.size() == 1 && irq_rises[0] == rec + 2,
                  $sformatf("%s: irq_o rose %0d times, first in cycle %0d, expected once in %0d", at,
                            irq_rises.size(), irq_rises.size() != 0 ? irq_rises[0] : 0, rec + 2));
      expect_true(irq === 1'b1, $sformatf("%s: irq_o low with DONE enabled", at));
      rd_expect(IRQ_STATUS_OFFSET, IRQ_STATUS_DONE_MASK, at);

      // job 1: removed, or popped in the cycle after the record and complete
      if (runs) begin
        expect_true(record_ids.size() == 2 && record_ids[0] == id0 && record_ids[1] == id1,
                    $sformatf("%s: %0d records, expected jobs %0d and %0d", at, record_ids.size(), id0, id1));
        expect_true(pop_cycles.size() == 2 && pop_cycles[1] == rec + 1,
                    $sformatf("%s: job 1 not popped in cycle %0d", at, rec + 1));
        if (pop_cycles.size() == 2 && pop_cycles[1] == flush_cycle) begin
          same_cycle_runs++;
        end
      end else begin
        expect_true(record_ids.size() == 1 && record_ids[0] == id0,
                    $sformatf("%s: %0d records, expected job %0d only", at, record_ids.size(), id0));
        expect_true(pop_cycles.size() == 1 && start_cycles.size() == 1, $sformatf("%s: flushed job 1 started", at));
      end
      pop_record(id0, StatusOk, 0, 1'b0, 1'b0, 0);
      if (runs) begin
        pop_record(id1, StatusOk, 0, 1'b0, 1'b0, 0);
      end
      rd_expect(CMP_INFO_OFFSET, 32'h0, $sformatf("%s: records left", at));
      check_started();
      wr(IRQ_STATUS_OFFSET, 32'h7);
      wait_cycles(3);
      expect_true(irq === 1'b0, $sformatf("%s: irq_o high after the clear", at));

      // job 2 after the flush
      clear_trace();
      push_job(make_desc(id2, 2 % NumContexts, 10), 1'b0);
      wait_idle_engine(2000);
      wait_cycles(4);
      expect_true(record_ids.size() == 1 && record_ids[0] == id2, $sformatf("%s: job 2 records", at));
      expect_true(irq_rises.size() == 1 && irq === 1'b1, $sformatf("%s: irq_o for job 2", at));
      pop_record(id2, StatusOk, 0, 1'b0, 1'b0, 0);
      rd_expect(CMP_INFO_OFFSET, 32'h0, $sformatf("%s: records left after job 2", at));
      check_started();
      wr(IRQ_STATUS_OFFSET, 32'h7);
      if (runs) begin
        $display("%s: job 1 ran, record of job 0 in cycle %0d, irq_o high from %0d", at, rec, rec + 2);
      end else begin
        $display("%s: job 1 removed, record of job 0 in cycle %0d, irq_o high from %0d", at, rec, rec + 2);
      end
    end
    expect_true(same_cycle_runs == 1, $sformatf("%0d runs with the flush in the pop cycle of job 1",
                                                same_cycle_runs));

    // The first STATUS read that shows a record has its setup phase in the
    // cycle after the record, and irq_o is already high in its access phase
    for (int k = 0; k < 2; k++) begin
      longint unsigned rec;
      clear_trace();
      push_job(make_desc(800 + k, 0, 10), 1'b0);
      while (start_cycles.size() == 0) @(negedge clk);
      rec = start_cycles[0] + length;
      @(posedge clk);
      #1;
      while (cycle < rec + k) begin
        @(posedge clk);
        #1;
      end
      rd(STATUS_OFFSET, v);
      expect_true(field(v, STATUS_CMPQ_COUNT_LSB, STATUS_CMPQ_COUNT_WIDTH) == k,
                  $sformatf("STATUS read set up %0d cycles after the record shows %0d records", k,
                            field(v, STATUS_CMPQ_COUNT_LSB, STATUS_CMPQ_COUNT_WIDTH)));
      expect_true(irq_rises.size() == k && (k == 0 || irq_rises[0] == rec + 2),
                  $sformatf("irq_o at the end of a STATUS read set up %0d cycles after the record", k));
      wait_idle_engine(2000);
      pop_record(800 + k, StatusOk, 0, 1'b0, 1'b0, 0);
      wr(IRQ_STATUS_OFFSET, 32'h7);
    end
    check_started();
    mock_busy_cycles = 20;
  endtask

  task automatic test_cmp_full();
    logic [31:0] v;
    set_enable(1'b1);
    for (int i = 0; i < CmpDepth; i++) begin
      push_job(make_desc(40 + i, 0, 3), 1'b0);
    end
    wait_idle_engine(3000);
    rd(STATUS_OFFSET, v);
    expect_true(v[STATUS_CMPQ_FULL_LSB], "CMPQ_FULL after 8 records");
    expect_true(field(v, STATUS_CMPQ_COUNT_LSB, STATUS_CMPQ_COUNT_WIDTH) == CmpDepth,
                "CMPQ_COUNT after 8 records");
    push_job(make_desc(48, 0, 3), 1'b0);
    push_job(make_desc(49, 0, 3), 1'b0);
    wait_cycles(200);
    expect_true(started.size() == CmpDepth, "a job started with the completion queue full");
    rd(STATUS_OFFSET, v);
    expect_true(!v[STATUS_BUSY_LSB], "BUSY with the completion queue full");
    pop_record(40, StatusOk, 0, 1'b0, 1'b0, 0);
    wait_cycles(200);
    expect_true(started.size() == CmpDepth + 1, "exactly one job started after one pop");
    for (int i = 1; i < CmpDepth + 2; i++) begin
      pop_record(40 + i, StatusOk, 0, 1'b0, 1'b0, 0);
      wait_cycles(100);
    end
    check_started();
  endtask

  task automatic test_zero_rows();
    longint unsigned t0;
    logic [31:0] v;
    set_enable(1'b0);
    push_job(make_desc(50, 1, 0), 1'b0);
    // Units stay idle for an empty job
    mock_busy_cycles = 0;
    set_enable(1'b1);
    wait (job_start);
    t0 = cycle;
    wait_cycles(12);
    rd(STATUS_OFFSET, v);
    expect_true(!v[STATUS_BUSY_LSB] && !v[STATUS_CMPQ_EMPTY_LSB],
                $sformatf("a job with N = 0 did not complete within %0d cycles", cycle - t0));
    pop_record(50, StatusOk, 0, 1'b0, 1'b0, 0);
    check_started();
    mock_busy_cycles = 20;
  endtask

  task automatic test_irq();
    logic [31:0] v;
    set_enable(1'b1);
    wr(IRQ_ENABLE_OFFSET, 32'h1 << IRQ_ENABLE_DONE_LSB);
    push_job(make_desc(60, 0, 10), 1'b0);
    wait_idle_engine(2000);
    wait_cycles(3);
    expect_true(irq === 1'b1, "irq_o low with DONE pending and enabled");
    rd_expect(IRQ_STATUS_OFFSET, 32'h1 << IRQ_STATUS_DONE_LSB, "IRQ_STATUS after a clean job");
    wr(IRQ_STATUS_OFFSET, 32'h1 << IRQ_STATUS_DONE_LSB);
    wait_cycles(3);
    expect_true(irq === 1'b0, "irq_o high after DONE was cleared");
    rd_expect(IRQ_STATUS_OFFSET, 32'h0, "IRQ_STATUS after the clear");
    pop_record(60, StatusOk, 0, 1'b0, 1'b0, 0);
    // Error cause, masked
    mock_busy_cycles = 100;
    push_job(make_desc(61, 0, 200), 1'b0);
    wait (mock_active);
    wait_cycles(10);
    report(rep(150, StatusColumnRange), '0, '0, '0);
    wait_idle_engine(2000);
    wait_cycles(3);
    rd_expect(IRQ_STATUS_OFFSET, (32'h1 << IRQ_STATUS_DONE_LSB) | (32'h1 << IRQ_STATUS_ERROR_LSB),
              "IRQ_STATUS after an error");
    wr_strb(IRQ_STATUS_OFFSET, 32'h1 << IRQ_STATUS_DONE_LSB, 4'h0, 1'b0, "W1C with PSTRB 0");
    expect_true(irq === 1'b1, "irq_o after a W1C with PSTRB 0");
    wr(IRQ_STATUS_OFFSET, 32'h1 << IRQ_STATUS_DONE_LSB);
    wait_cycles(3);
    expect_true(irq === 1'b0, "irq_o high with only a masked cause");
    wr(IRQ_ENABLE_OFFSET, 32'h1 << IRQ_ENABLE_ERROR_LSB);
    wait_cycles(3);
    expect_true(irq === 1'b1, "irq_o low after enabling a pending cause");
    wr(IRQ_STATUS_OFFSET, 32'h7);
    wait_cycles(3);
    expect_true(irq === 1'b0, "irq_o high after clearing every cause");
    pop_record(61, StatusColumnRange, 150, 1'b0, 1'b0, 0);
    // Checker failure
    begin
      ksv_desc_t d = make_desc(62, 0, 50);
      d.check_en = 1'b1;
      wr(IRQ_ENABLE_OFFSET, 32'h1 << IRQ_ENABLE_CHECK_FAIL_LSB);
      push_job(d, 1'b0);
      wait (mock_active);
      wait_cycles(30);
      check = '{valid: 1'b1, row: 17};
      wait_idle_engine(2000);
      wait_cycles(3);
      if (Lite) begin
        rd_expect(IRQ_STATUS_OFFSET, 32'h1, "lite build raises no CHECK_FAIL");
        pop_record(62, StatusOk, 0, 1'b0, 1'b0, 0);
      end else begin
        rd_expect(IRQ_STATUS_OFFSET, 32'h5, "IRQ_STATUS after a check failure");
        expect_true(irq === 1'b1, "irq_o low with CHECK_FAIL pending and enabled");
        pop_record(62, StatusOk, 0, 1'b1, 1'b1, 17);
      end
      check = '0;
      wr(IRQ_STATUS_OFFSET, 32'h7);
    end
    check_started();
    mock_busy_cycles = 20;
  endtask

  task automatic test_kill();
    logic [31:0] v;
    set_enable(1'b1);
    mock_busy_cycles = 200;
    // Minimum of simultaneous reports, and same-row priority
    push_job(make_desc(70, 0, 1000), 1'b0);
    wait (mock_active);
    wait_cycles(5);
    report(rep(900, StatusPointerOrder), rep(600, StatusTableRange), rep(600, StatusColumnRange),
           rep(700, StatusWitnessSlverr));
    after_report();
    expect_true(kill_row == 600, $sformatf("kill_row_o %0d, expected 600", kill_row));
    // Higher and equal later reports are ignored, a lower one replaces
    report(rep(650, StatusStructSlverr), '0, rep(600, StatusWitnessDecerr), '0);
    after_report();
    expect_true(kill_row == 600, "kill_row_o moved on a report that is not lower");
    report('0, '0, '0, rep(5000, StatusAbort));
    report('0, '0, rep(120, StatusWitnessDecerr), '0);
    after_report();
    expect_true(kill_row == 120, $sformatf("kill_row_o %0d, expected 120", kill_row));
    wait_idle_engine(2000);
    pop_record(70, StatusWitnessDecerr, 120, 1'b0, 1'b0, 0);
    // Same row in one cycle from all four units goes to ksv_struct
    push_job(make_desc(71, 0, 1000), 1'b0);
    wait (mock_active);
    report(rep(300, StatusStructDecerr), rep(300, StatusTableSlverr),
           rep(300, StatusWitnessSlverr), rep(300, StatusAbort));
    wait_idle_engine(2000);
    pop_record(71, StatusStructDecerr, 300, 1'b0, 1'b0, 0);
    // A report at or past num_rows is ignored
    push_job(make_desc(72, 0, 100), 1'b0);
    wait (mock_active);
    report(rep(100, StatusTableDecerr), '0, '0, '0);
    wait_idle_engine(2000);
    pop_record(72, StatusOk, 0, 1'b0, 1'b0, 0);
    // Error at row 0
    push_job(make_desc(73, 0, 100), 1'b0);
    wait (mock_active);
    report('0, '0, rep(0, StatusColumnRange), '0);
    wait_idle_engine(2000);
    pop_record(73, StatusColumnRange, 0, 1'b0, 1'b0, 0);
    rd(STATUS_OFFSET, v);
    check_started();
    mock_busy_cycles = 20;
  endtask

  task automatic test_enable();
    mock_busy_cycles = 200;
    set_enable(1'b1);
    push_job(make_desc(80, 0, 10), 1'b0);
    wait (mock_active);
    push_job(make_desc(81, 0, 10), 1'b0);
    set_enable(1'b0);
    wait (!mock_active);
    wait_cycles(100);
    expect_true(started.size() == 1, "a job started after ENABLE was cleared");
    pop_record(80, StatusOk, 0, 1'b0, 1'b0, 0);
    set_enable(1'b1);
    wait_idle_engine(2000);
    pop_record(81, StatusOk, 0, 1'b0, 1'b0, 0);
    check_started();
    mock_busy_cycles = 20;
  endtask

  // Counters of one job, read LO then HI
  task automatic read_counter(input int unsigned k, output logic [63:0] value);
    logic [31:0] lo;
    logic [31:0] hi;
    rd(PERF_CYCLES_LO_OFFSET + 12'(8 * k), lo);
    rd(PERF_CYCLES_HI_OFFSET + 12'(8 * k), hi);
    value = {hi, lo};
  endtask

  task automatic test_perf();
    logic [63:0] value;
    logic [31:0] lo;
    logic [31:0] hi;
    longint unsigned t_start;
    longint unsigned t_end;
    set_enable(1'b1);
    // Every event input held high for the whole job
    event_level        = 8'hFF;
    mock_busy_cycles = 150;
    push_job(make_desc(90, 0, 40), 1'b0);
    wait (job_start);
    t_start = cycle;
    wait (mock_active);
    wait (!mock_active);
    t_end = cycle;
    wait_idle_engine(2000);
    event_level = 8'h00;
    read_counter(0, value);
    expect_true(value >= t_end - t_start && value <= t_end - t_start + 8,
                $sformatf("CYCLES %0d for a job of %0d busy cycles", value, t_end - t_start));
    for (int k = 1; k < 9; k++) begin
      logic [63:0] events;
      read_counter(k, events);
      if (Lite && k >= 3 && k <= 5) begin
        expect_true(events == 0, $sformatf("cache counter %0d counts in the lite build", k));
      end else begin
        expect_true(events >= t_end - t_start - 1 && events <= value,
                    $sformatf("counter %0d is %0d, CYCLES %0d", k, events, value));
      end
    end
    // Counters hold after the job
    wait_cycles(100);
    read_counter(0, hi);
    expect_true(hi == value[31:0], "CYCLES moved after the job ended");
    pop_record(90, StatusOk, 0, 1'b0, 1'b0, 0);
    // Cleared at the next start, counted only for that job
    event_level        = 8'h01;
    mock_busy_cycles = 2000;
    push_job(make_desc(91, 0, 40), 1'b0);
    wait (mock_active);
    // Move CYCLES close to a carry into the upper half, then check LO/HI capture
    @(negedge clk);
    force `TB_REGS_CORE.u_perf.count_q[0] = 64'h0000_0004_FFFF_FF00;
    @(negedge clk);
    release `TB_REGS_CORE.u_perf.count_q[0];
    wait_cycles(100);
    rd(PERF_CYCLES_LO_OFFSET, lo);
    wait_cycles(400);
    rd(PERF_CYCLES_HI_OFFSET, hi);
    expect_true(lo < 32'hFFFF_FFFF && lo > 32'hFFFF_FF00, $sformatf("CYCLES_LO %08h", lo));
    expect_true(hi == 32'h4, $sformatf("CYCLES_HI %0d after a LO read, expected the shadow 4", hi));
    rd(PERF_CYCLES_HI_OFFSET, hi);
    expect_true(hi == 32'h5, $sformatf("second CYCLES_HI %0d, expected the live 5", hi));
    read_counter(1, value);
    expect_true(value != 0 && value < 2000, $sformatf("NONZEROS %0d in the second job", value));
    read_counter(2, value);
    expect_true(value == 0, "WIT_READS counted with its event low");
    wait_idle_engine(4000);
    pop_record(91, StatusOk, 0, 1'b0, 1'b0, 0);
    event_level = 8'h00;
    check_started();
    mock_busy_cycles = 20;
  endtask

  // One event input at a time, in the order of the ports, each of which
  // must move its own counter and no other
  task automatic test_perf_walk();
    logic [11:0] event_lo[8];
    event_lo = '{PERF_NONZEROS_LO_OFFSET, PERF_WIT_READS_LO_OFFSET,
                 PERF_CACHE_LOOKUPS_LO_OFFSET, PERF_CACHE_HITS_LO_OFFSET,
                 PERF_CACHE_MERGES_LO_OFFSET, PERF_COEF_LOOKUPS_LO_OFFSET,
                 PERF_COEF_MISSES_LO_OFFSET, PERF_OUT_STALLS_LO_OFFSET};
    set_enable(1'b1);
    mock_busy_cycles = 60;
    for (int k = 0; k < 8; k++) begin
      event_level = 8'(1) << k;
      push_job(make_desc(400 + k, 0, 30), 1'b0);
      wait_idle_engine(2000);
      event_level = 8'h00;
      for (int c = 0; c < 8; c++) begin
        logic [31:0] lo;
        logic [31:0] hi;
        bit          cache = (c >= 2 && c <= 4);
        rd(event_lo[c], lo);
        rd(event_lo[c] + 4, hi);
        if (c == k && !(Lite && cache)) begin
          expect_true(hi == 0 && lo >= 50 && lo <= 80,
                      $sformatf("event %0d alone: its counter reads %0d", k, lo));
        end else begin
          expect_true({hi, lo} == 0,
                      $sformatf("event %0d alone moved counter of event %0d to %0d", k, c, lo));
        end
      end
      pop_record(400 + k, StatusOk, 0, 1'b0, 1'b0, 0);
    end
    check_started();
    mock_busy_cycles = 20;
  endtask

  // Random queue traffic with ENABLE clear, where the expected outcome of
  // every access follows from the queue contents alone
  task automatic test_random_queue();
    int unsigned   queue_ids [$];
    int unsigned   queue_ctx [$];
    int unsigned   next_id = 200;
    logic [31:0]   v;
    set_enable(1'b0);
    for (int step = 0; step < 300; step++) begin
      int unsigned op = $urandom_range(0, 99);
      if (op < 45) begin
        int unsigned c    = $urandom_range(0, NumContexts - 1);
        bit          full = (queue_ids.size() == JobDepth);
        push_job(make_desc(next_id, c, $urandom_range(0, 40)), full);
        if (!full) begin
          queue_ids.push_back(next_id);
          queue_ctx.push_back(c);
        end
        next_id++;
      end else if (op < 55) begin
        wr(CTRL_OFFSET, 32'h1 << CTRL_FLUSH_LSB);
        queue_ids.delete();
        queue_ctx.delete();
        pushed.delete();
      end else if (op < 75) begin
        int unsigned c     = $urandom_range(0, NumContexts - 1);
        int unsigned w     = $urandom_range(0, 12);
        bit          named = 1'b0;
        logic [31:0] data  = $urandom;
        foreach (queue_ctx[k]) begin
          named |= (queue_ctx[k] == c);
        end
        wr_strb(CTX0_MOD_0_OFFSET + 12'(c * 'h40 + w * 4), data, 4'hF, named,
                $sformatf("context %0d write with %0d jobs queued", c, queue_ids.size()));
        if (!named) begin
          ctx_model[c][w] = data & ((w == 11) ? 32'h1 : (w == 12) ? 32'h1FF : 32'hFFFF_FFFF);
        end
        rd_expect(CTX0_MOD_0_OFFSET + 12'(c * 'h40 + w * 4), ctx_model[c][w], "context word");
      end else if (op < 85) begin
        rd(STATUS_OFFSET, v);
        expect_true(field(v, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) == queue_ids.size(),
                    $sformatf("JOBQ_COUNT %0d, model %0d",
                              field(v, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH),
                              queue_ids.size()));
        expect_true(v[STATUS_JOBQ_FULL_LSB] == (queue_ids.size() == JobDepth), "JOBQ_FULL");
        expect_true(v[STATUS_JOBQ_EMPTY_LSB] == (queue_ids.size() == 0), "JOBQ_EMPTY");
        wr_strb(CMP_POP_OFFSET, 32'h1, 4'hF, 1'b1, "CMP_POP with no record");
      end else begin
        // Drain: run the queued jobs and check their records in order
        set_enable(1'b1);
        while (queue_ids.size() != 0) begin
          int unsigned id = queue_ids.pop_front();
          void'(queue_ctx.pop_front());
          for (int i = 0; i < 300; i++) begin
            rd(CMP_INFO_OFFSET, v);
            if (v[CMP_INFO_VALID_LSB]) begin
              break;
            end
          end
          pop_record(id, StatusOk, 0, 1'b0, 1'b0, 0);
        end
        wait_idle_engine(2000);
        set_enable(1'b0);
        check_started();
      end
    end
    pushed.delete();
  endtask

  // Reset with jobs queued and running, then the generated reset sweep
  task automatic test_reset();
    ksv_reg_sweep sweep = new(host, Lite);
    mock_busy_cycles = 2000;
    for (int c = 0; c < NumContexts; c++) begin
      write_context(c, 1'b0);
    end
    wr(IRQ_ENABLE_OFFSET, 32'h7);
    wr(IRQ_STATUS_OFFSET, 32'h7);
    set_enable(1'b1);
    push_job(make_desc(300, 1, 500), 1'b0);
    wait (mock_active);
    push_job(make_desc(301, 2 % NumContexts, 500), 1'b0);
    push_job(make_desc(302, 3 % NumContexts, 500), 1'b0);
    event_level = 8'hFF;
    wait_cycles(50);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    expect_true(!job_start && !abort && !irq, "control outputs active in reset");
    @(negedge clk);
    rst_n = 1'b1;
    event_level = 8'h00;
    wait_cycles(3);
    check_reset_values(sweep);
    checks += sweep.checks;
    errors += sweep.errors;
    wait_cycles(100);
    expect_true(started.size() == 1, "a job started after reset");
    expect_true(kill_row == 0 && !irq, "kill_row_o or irq_o after reset");
    pushed.delete();
    started.delete();
    // The block works normally afterwards
    mock_busy_cycles = 20;
    set_enable(1'b1);
    push_job(make_desc(303, 0, 10), 1'b0);
    wait_idle_engine(2000);
    pop_record(303, StatusOk, 0, 1'b0, 1'b0, 0);
    for (int c = 0; c < 4; c++) begin
      for (int w = 0; w < 13; w++) begin
        ctx_model[c][w] = '0;
      end
    end
    check_started();
  endtask

  // MAIN
  initial begin
    string name;
    // The reset falls after time 0, so the asynchronous reset sees an edge
    // whatever the random initial value of every flop is.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    apb.req  = '0;
    head     = '0;
    idle     = '1;
    check    = '0;
    perf     = '0;
    event_level = '0;
    for (int i = 0; i < 4; i++) begin
      err[i]      = '0;
      test_err[i] = '0;
    end
    for (int c = 0; c < 4; c++) begin
      for (int w = 0; w < 13; w++) begin
        ctx_model[c][w] = '0;
      end
    end
    host = new(apb);
    if (!$value$plusargs("case=%s", name)) begin
      name = "sweep";
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
`ifdef TB_LAYOUT
    expect_true(u_dut.Cfg == Cfg, "the layout wrapper binds another configuration than Cfg");
`endif
    $display("NumContexts %0d", NumContexts);

    case (name)
      "sweep":     test_sweep();
      "access":    test_access();
      "push_full": test_push_full();
      "context":   test_context();
      "context_range": test_context_range();
      "abort":     test_abort();
      "flush":     test_flush();
      "flush_edge": test_flush_edge();
      "cmp_full":  test_cmp_full();
      "zero_rows": test_zero_rows();
      "irq":       test_irq();
      "kill":      test_kill();
      "enable":    test_enable();
      "perf":      test_perf();
      "perf_walk": test_perf_walk();
      "random_queue": test_random_queue();
      "reset":     test_reset();
      default: begin
        $display("ERROR: unknown case %s", name);
        errors++;
      end
    endcase

    errors += host.protocol_errors;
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
