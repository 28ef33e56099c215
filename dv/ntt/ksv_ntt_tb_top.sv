`timescale 1ns / 1ps

module ksv_ntt_tb_top;
  // Tasks stay out of line so that no generated C++ function grows large. Verilator reports
  // their use of module variables as IMPURE, which simulates correctly.
  // verilator lint_off IMPURE
  import ksv_ntt_pkg::*;
  import ksv_ntt_ref_pkg::*;
  import ksv_ntt_tb_pkg::*;
  import ksv_ntt_reg_defs_pkg::*;
  import ksv_tb_pkg::tb_error;
  import ksv_tb_pkg::knob;

  localparam int unsigned JobDepth = Cfg.JobDepth;
  localparam bit TestBuild = Cfg.ElemWidth < 256;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.25 clk = ~clk;

  // Drop the reset after time 0, so that every asynchronous reset sees a falling edge before
  // the first clock edge whatever the random initial state.
  initial #1 rst_n = 1'b0;

  // The count moves on the falling edge, so every process at a rising edge reads the same
  // value. Cycle c is the one that ends at the rising edge where the count reads c.
  always @(negedge clk) ksv_tb_pkg::cycle++;

  // DUT
  ksv_tb_apb_if         apb_if (.clk(clk));
  ksv_pkg::axi_rd_req_t rd_req;
  ksv_pkg::axi_rd_rsp_t rd_rsp;
  axi_wr_req_t          wr_req;
  axi_wr_rsp_t          wr_rsp;
  logic                 irq;

`ifdef KSV_NTT_SELFTEST
  assign apb_if.rsp = '{prdata: '0, pready: 1'b1, pslverr: 1'b1};
  assign irq = 1'b0;
  assign rd_req = '{ar: '0, ar_valid: 1'b0, r_ready: 1'b1};
  assign wr_req = '{aw: '0, aw_valid: 1'b0, w: '0, w_valid: 1'b0, b_ready: 1'b1};
`else
  ksv_ntt_top #(
    .Cfg (Cfg)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .apb_req_i    (apb_if.req),
    .apb_rsp_o    (apb_if.rsp),
    .irq_o        (irq),
    .axi_rd_req_o (rd_req),
    .axi_rd_rsp_i (rd_rsp),
    .axi_wr_req_o (wr_req),
    .axi_wr_rsp_i (wr_rsp)
  );
`endif

  ksv_tb_ntt_mem u_mem (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .irq_i    (irq),
    .rd_req_i (rd_req),
    .rd_rsp_o (rd_rsp),
    .wr_req_i (wr_req),
    .wr_rsp_o (wr_rsp)
  );

  // PORT CHECKS
  longint unsigned reset_cycle;

  always @(posedge clk) begin
    if (!rst_n) reset_cycle <= ksv_tb_pkg::cycle;
    else if (ksv_tb_pkg::cycle > reset_cycle + 3 && $isunknown(irq)) tb_error("irq_o unknown");
  end

  a_apb_ready : assert property (@(posedge clk) disable iff (!rst_n)
                                 apb_if.req.psel && apb_if.req.penable |-> apb_if.rsp.pready)
    else tb_error("PREADY low in an access phase");

  // APB MONITOR
  // A write takes effect at the end of its setup phase, and the next cycle is the abort cycle
  longint unsigned push_setup;
  longint unsigned abort_seen;
  logic [15:0]     abort_id;

  always @(posedge clk) begin
    if (rst_n && apb_if.req.psel && !apb_if.req.penable && apb_if.req.pwrite) begin
      if (apb_if.req.paddr[11:2] == JOB_PUSH_OFFSET[11:2]) push_setup = ksv_tb_pkg::cycle;
      if (apb_if.req.paddr[11:2] == CTRL_OFFSET[11:2] && apb_if.req.pwdata[CTRL_ABORT_LSB] &&
          apb_if.req.pstrb[0]) begin
        abort_seen = ksv_tb_pkg::cycle + 1;
        abort_id = apb_if.req.pwdata[CTRL_ABORT_JOB_LSB+:16];
        if (cur_run < runs.size()) begin
          run_t r;
          r = runs[cur_run];
          if (r.started && !r.ended && jobs[r.job].job_id == abort_id && !r.abort_set) begin
            r.abort_set = 1'b1;
            r.abort_cycle = abort_seen;
            note_end(r, abort_seen);
            $display("abort of job %0d in cycle %0d", abort_id, abort_seen);
          end
        end
      end
    end
  end

  // REGISTER ACCESS
  ksv_tb_apb_pkg::ksv_tb_apb_host host;

  class ntt_access extends ksv_ntt_reg_defs_pkg::ksv_apb_access;
    ksv_tb_apb_pkg::ksv_tb_apb_host bus;
    function new(ksv_tb_apb_pkg::ksv_tb_apb_host bus);
      this.bus = bus;
    endfunction
    virtual task read(input logic [11:0] addr, output logic [31:0] data, output logic err);
      bus.read(addr, data, err);
    endtask
    virtual task write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic err);
      bus.write(addr, data, strb, err);
    endtask
  endclass

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, bit expect_err = 1'b0);
    /*verilator no_inline_task*/
    logic err;
    host.write(addr, data, 4'hF, err);
    if (err !== expect_err) begin
      tb_error($sformatf("APB write %03h = %08h: PSLVERR %0b, expected %0b", addr, data, err, expect_err));
    end
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
    /*verilator no_inline_task*/
    logic err;
    host.read(addr, data, err);
    if (err !== expect_err) tb_error($sformatf("APB read %03h: PSLVERR %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] want, logic [31:0] mask, string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (want & mask)) begin
      tb_error($sformatf("%s: register %03h reads %08h, expected %08h under mask %08h", what, addr, data,
                         want, mask));
    end
  endtask

  function automatic int unsigned field(logic [31:0] value, int lsb, int width);
    return (value >> lsb) & ((1 << width) - 1);
  endfunction

  function automatic logic [11:0] ctx_offset(int k);
    return CTX0_MOD_0_OFFSET + 12'(k * 'h80);
  endfunction

  task automatic write_value(logic [11:0] base, value_t value, bit expect_err = 1'b0);
    /*verilator no_inline_task*/
    for (int w = 0; w < 8; w++) reg_write(base + 12'(4 * w), value[32*w+:32], expect_err);
  endtask

  task automatic write_context(int k, bit expect_err = 1'b0);
    /*verilator no_inline_task*/
    write_value(ctx_offset(k), contexts[k].modulus, expect_err);
    reg_write(ctx_offset(k) + 12'h20, contexts[k].ninv[31:0], expect_err);
    reg_write(ctx_offset(k) + 12'h24, contexts[k].ninv[63:32], expect_err);
    write_value(ctx_offset(k) + 12'h40, contexts[k].one, expect_err);
  endtask

  task automatic write_contexts();
    /*verilator no_inline_task*/
    for (int k = 0; k < 4; k++) if (context_used[k]) write_context(k);
  endtask

  function automatic logic [31:0] job_cfg(job_t d);
    logic [31:0] value = '0;
    value[JOB_CFG_LOG_N_LSB+:JOB_CFG_LOG_N_WIDTH] = JOB_CFG_LOG_N_WIDTH'(d.log_n);
    value[JOB_CFG_CONTEXT_LSB+:JOB_CFG_CONTEXT_WIDTH] = JOB_CFG_CONTEXT_WIDTH'(d.context_idx);
    value[JOB_CFG_PRESCALE_LSB] = d.prescale;
    value[JOB_CFG_POSTSCALE_LSB] = d.postscale;
    value[JOB_CFG_JOB_ID_LSB+:JOB_CFG_JOB_ID_WIDTH] = JOB_CFG_JOB_ID_WIDTH'(d.job_id);
    return value;
  endfunction

  task automatic write_desc(job_t d);
    /*verilator no_inline_task*/
    reg_write(SRC_LO_OFFSET, d.src[31:0]);
    reg_write(SRC_HI_OFFSET, d.src[63:32]);
    reg_write(DST_LO_OFFSET, d.dst[31:0]);
    reg_write(DST_HI_OFFSET, d.dst[63:32]);
    reg_write(SCR_LO_OFFSET, d.scratch[31:0]);
    reg_write(SCR_HI_OFFSET, d.scratch[63:32]);
    reg_write(STRIDE_LO_OFFSET, d.stride[31:0]);
    reg_write(STRIDE_HI_OFFSET, d.stride[63:32]);
    reg_write(JOB_CFG_OFFSET, job_cfg(d));
    reg_write(NUM_VECTORS_OFFSET, d.num_vectors);
    write_value(ROOT_0_OFFSET, d.root);
    write_value(PRE_MUL_0_OFFSET, d.pre_mul);
    write_value(PRE_RATIO_0_OFFSET, d.pre_ratio);
    write_value(POST_MUL_0_OFFSET, d.post_mul);
    write_value(POST_RATIO_0_OFFSET, d.post_ratio);
  endtask

  // A run is created before its JOB_PUSH so that the memory model can follow it from its
  // first read
  task automatic push_job(int k, bit expect_err = 1'b0);
    /*verilator no_inline_task*/
    run_t r = new(k);
    write_desc(jobs[k]);
    if (!expect_err) runs.push_back(r);
    reg_write(JOB_PUSH_OFFSET, 32'h1, expect_err);
    if (!expect_err) r.push_cycle = push_setup;
  endtask

  task automatic reset_dut(int cycles = 8);
    /*verilator no_inline_task*/
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    foreach (runs[i]) runs[i].ended = 1'b1;
    cur_run = runs.size();
    next_pop = runs.size();
    irq_pending = '0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    ksv_tb_pkg::activity();
  endtask

  task automatic cmpq_count(output int unsigned count);
    /*verilator no_inline_task*/
    logic [31:0] status;
    reg_read(STATUS_OFFSET, status);
    count = field(status, STATUS_CMPQ_COUNT_LSB, STATUS_CMPQ_COUNT_WIDTH);
  endtask

  // Poll until count records wait, failing on a hang or a time-out
  task automatic wait_records(int unsigned count, string what);
    /*verilator no_inline_task*/
    int unsigned have = 0;
    ksv_tb_pkg::activity();
    forever begin
      cmpq_count(have);
      if (have >= count) break;
      if (ksv_tb_pkg::cycle - ksv_tb_pkg::last_activity > 50000) begin
        logic [31:0] status;
        reg_read(STATUS_OFFSET, status);
        tb_error($sformatf("hang in %s: no AXI transfer for 50000 cycles, %0d of %0d records, STATUS %08h, %0d reads in flight, %0d writes raised",
                           what, have, count, status, u_mem.reads.size(), u_mem.writes.size()));
        finish_test();
      end
      repeat (16) @(posedge clk);
    end
  endtask

  // RECORD AND RESULT CHECKS
  typedef struct {
    logic [31:0] info;
    logic [31:0] pos;
  } record_t;

  task automatic pop_record(output record_t rec);
    /*verilator no_inline_task*/
    reg_read(CMP_INFO_OFFSET, rec.info);
    reg_read(CMP_POS_OFFSET, rec.pos);
    reg_write(CMP_POP_OFFSET, 32'h1);
  endtask

  task automatic read_counter(logic [11:0] lo_offset, output longint unsigned value);
    /*verilator no_inline_task*/
    logic [31:0] lo;
    logic [31:0] hi;
    reg_read(lo_offset, lo);
    reg_read(lo_offset + 12'h4, hi);
    value = {hi, lo};
  endtask

  typedef struct {
    longint unsigned cycles;
    longint unsigned butterflies;
    longint unsigned read_beats;
    longint unsigned write_beats;
    longint unsigned tile_waits;
    longint unsigned port_stalls;
  } counters_t;

  task automatic read_counters(output counters_t c);
    /*verilator no_inline_task*/
    read_counter(PERF_CYCLES_LO_OFFSET, c.cycles);
    read_counter(PERF_BUTTERFLIES_LO_OFFSET, c.butterflies);
    read_counter(PERF_READ_BEATS_LO_OFFSET, c.read_beats);
    read_counter(PERF_WRITE_BEATS_LO_OFFSET, c.write_beats);
    read_counter(PERF_TILE_WAITS_LO_OFFSET, c.tile_waits);
    read_counter(PERF_PORT_STALLS_LO_OFFSET, c.port_stalls);
  endtask

  function automatic void expect_count(string what, string name, longint unsigned got, longint unsigned want);
    if (got != want) tb_error($sformatf("%s: PERF_%s %0d, expected %0d", what, name, got, want));
  endfunction

  // Destination of an OK job against the model
  function automatic void check_outputs(run_t r, string what);
    /*verilator no_inline_task*/
    job_t            d = jobs[r.job];
    longint unsigned n = 64'd1 << d.log_n;
    int unsigned     wrong = 0;
    for (int unsigned v = 0; v < d.num_vectors; v++) begin
      value_array_t want = model_vector(r, v);
      for (longint unsigned j = 0; j < n; j++) begin
        value_t got = read_elem(64'(region(d.dst, d, v, j)));
        if (got != want[j]) begin
          if (wrong < 5) begin
            tb_error($sformatf("%s: vector %0d X[%0d] = %0h, model %0h", what, v, j, got, want[j]));
          end
          wrong++;
        end
      end
    end
    if (wrong != 0) $display("%s: %0d wrong elements", what, wrong);
    else $display("%s: %0d vectors of %0d elements match the model", what, d.num_vectors, n);
  endfunction

  counters_t last_counters;

  // Causes the popped records have raised since IRQ_STATUS was last cleared
  logic [31:0] irq_pending;

  task automatic clear_irq(logic [31:0] bits);
    /*verilator no_inline_task*/
    reg_write(IRQ_STATUS_OFFSET, bits);
    irq_pending &= ~bits;
  endtask

  // Runs whose records have been popped, in push order
  int next_pop;

  // Head record against the oldest run not popped, its outputs when OK, and its counters when
  // no later job has started
  task automatic check_next(bit alone);
    /*verilator no_inline_task*/
    int          i = next_pop++;
    run_t        r = runs[i];
    job_t        d = jobs[r.job];
    expect_t     e = expect_record(r);
    record_t     rec;
    counters_t   c;
    logic [31:0] irq_status;
    string       what = $sformatf("job %0d", d.job_id);
    int unsigned status;

    if (alone) begin
      read_counters(c);
      last_counters = c;
      reg_read(IRQ_STATUS_OFFSET, irq_status);
    end
    pop_record(rec);
    if (!r.ended) begin
      r.ended = 1'b1;
      if (cur_run <= i) cur_run = i + 1;
    end
    status = field(rec.info, CMP_INFO_STATUS_LSB, CMP_INFO_STATUS_WIDTH);
    irq_pending |= IRQ_STATUS_DONE_MASK | (e.status != NttStatusOk ? IRQ_STATUS_ERROR_MASK : 0);
    if (!rec.info[CMP_INFO_VALID_LSB]) tb_error({what, ": CMP_INFO.VALID low at the record"});
    if (field(rec.info, CMP_INFO_JOB_ID_LSB, CMP_INFO_JOB_ID_WIDTH) != d.job_id ||
        status != e.status || field(rec.info, CMP_INFO_RESP_LSB, CMP_INFO_RESP_WIDTH) != e.resp ||
        field(rec.pos, CMP_POS_VECTOR_LSB, CMP_POS_VECTOR_WIDTH) != e.vector ||
        field(rec.pos, CMP_POS_PASS_LSB, CMP_POS_PASS_WIDTH) != e.pass) begin
      tb_error($sformatf("%s: record id %0d %s resp %0d vector %0d pass %0d, expected id %0d %s resp %0d vector %0d pass %0d",
                         what, field(rec.info, CMP_INFO_JOB_ID_LSB, CMP_INFO_JOB_ID_WIDTH),
                         status_name(status), field(rec.info, CMP_INFO_RESP_LSB, CMP_INFO_RESP_WIDTH),
                         field(rec.pos, CMP_POS_VECTOR_LSB, CMP_POS_VECTOR_WIDTH),
                         field(rec.pos, CMP_POS_PASS_LSB, CMP_POS_PASS_WIDTH), d.job_id, status_name(e.status),
                         e.resp, e.vector, e.pass));
    end else begin
      $display("%s: record %s vector %0d pass %0d%s as expected", what, status_name(status), e.vector,
               e.pass, e.abort_ignored ? string'(" (abort after the last AW, ignored)") : string'(""));
    end
    if (e.status == NttStatusOk && status == NttStatusOk) check_outputs(r, what);

    if (alone) begin
      bit          ok = e.status == NttStatusOk;
      if (irq_status != irq_pending) tb_error($sformatf("%s: IRQ_STATUS %0h, expected %0h", what, irq_status, irq_pending));
      expect_count(what, "READ_BEATS", c.read_beats, ok ? r.plan.rd_beats : r.r_beats);
      expect_count(what, "WRITE_BEATS", c.write_beats, ok ? r.plan.wr_beats : r.w_beats);
      if (ok) begin
        expect_count(what, "BUTTERFLIES", c.butterflies, r.plan.butterflies);
        if (r.r_beats != r.plan.rd_beats || r.w_beats != r.plan.wr_beats) begin
          tb_error($sformatf("%s: %0d R beats and %0d W beats at the ports, the plan has %0d and %0d", what,
                             r.r_beats, r.w_beats, r.plan.rd_beats, r.plan.wr_beats));
        end
      end
      if (r.plan.bad_desc) expect_count(what, "BUTTERFLIES", c.butterflies, 0);
      expect_count(what, "PORT_STALLS", c.port_stalls, r.stalls);
      if (c.tile_waits > c.cycles) tb_error($sformatf("%s: PERF_TILE_WAITS %0d above PERF_CYCLES %0d", what, c.tile_waits, c.cycles));
      if (r.started && r.last_b_cycle > r.first_ar_cycle && c.cycles < r.last_b_cycle - r.first_ar_cycle + 1) begin
        tb_error($sformatf("%s: PERF_CYCLES %0d, but the ports were busy from cycle %0d to %0d", what, c.cycles,
                           r.first_ar_cycle, r.last_b_cycle));
      end
      if (r.irq_seen && c.cycles > r.irq_cycle - r.push_cycle) begin
        tb_error($sformatf("%s: PERF_CYCLES %0d, but the push was in cycle %0d and irq_o rose in cycle %0d", what,
                           c.cycles, r.push_cycle, r.irq_cycle));
      end
      $display("%s: CYCLES %0d BUTTERFLIES %0d READ_BEATS %0d WRITE_BEATS %0d TILE_WAITS %0d PORT_STALLS %0d, %0d reads and %0d writes in flight at most",
               what, c.cycles, c.butterflies, c.read_beats, c.write_beats, c.tile_waits, c.port_stalls,
               u_mem.max_reads, u_mem.max_writes);
      clear_irq(IRQ_STATUS_DONE_MASK | IRQ_STATUS_ERROR_MASK);
    end
  endtask

  // Job b undoes job a, so its destination holds the source of job a
  function automatic void check_roundtrips();
    /*verilator no_inline_task*/
    foreach (roundtrips[i]) begin
      int              a = roundtrips[i][0];
      int              b = roundtrips[i][1];
      run_t            ra = null;
      longint unsigned n = 64'd1 << jobs[a].log_n;
      int unsigned     wrong = 0;
      foreach (runs[k]) if (runs[k].job == a && runs[k].started) ra = runs[k];
      if (ra == null) begin
        tb_error($sformatf("round trip of jobs %0d and %0d: job %0d never started", a, b, a));
        continue;
      end
      for (int unsigned v = 0; v < jobs[a].num_vectors; v++) begin
        for (longint unsigned j = 0; j < n; j++) begin
          value_t got = read_elem(64'(region(jobs[b].dst, jobs[b], v, j)));
          if (got != ra.inputs[v*n+j]) begin
            if (wrong < 3) tb_error($sformatf("round trip %0d/%0d: vector %0d element %0d = %0h, source %0h",
                                              jobs[a].job_id, jobs[b].job_id, v, j, got, ra.inputs[v*n+j]));
            wrong++;
          end
        end
      end
      if (wrong == 0) $display("round trip of jobs %0d and %0d gives back the source", jobs[a].job_id, jobs[b].job_id);
    end
  endfunction

  task automatic finish_test();
    /*verilator no_inline_task*/
    repeat (200) @(posedge clk);
    if (u_mem.reads.size() != 0 || u_mem.writes.size() != 0) begin
      tb_error($sformatf("%0d reads and %0d writes still in flight at the end", u_mem.reads.size(), u_mem.writes.size()));
    end
    if (ksv_tb_pkg::errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", ksv_tb_pkg::errors);
    $finish;
  endtask

  task automatic start_engine();
    /*verilator no_inline_task*/
    write_contexts();
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK | IRQ_ENABLE_ERROR_MASK);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
  endtask

  task automatic run_one(int k);
    /*verilator no_inline_task*/
    push_job(k);
    wait_records(1, $sformatf("job %0d", jobs[k].job_id));
    check_next(1'b1);
  endtask

  // FLOWS
  task automatic flow_jobs();
    /*verilator no_inline_task*/
    start_engine();
    for (int k = 0; k < jobs.size(); k++) run_one(k);
    check_roundtrips();
  endtask

  // Every job queued at once, in groups of the queue depth
  task automatic flow_queued();
    /*verilator no_inline_task*/
    start_engine();
    for (int first = 0; first < jobs.size(); first += JobDepth) begin
      int last = (first + JobDepth < jobs.size()) ? first + JobDepth : jobs.size();
      for (int k = first; k < last; k++) push_job(k);
      wait_records(last - first, "queued jobs");
      for (int k = first; k < last; k++) check_next(k == last - 1);
    end
    check_roundtrips();
  endtask

  // Butterflies of the job over its cycles, against the target per lane
  task automatic flow_perf();
    /*verilator no_inline_task*/
    start_engine();
    for (int k = 0; k < jobs.size(); k++) begin
      real rate;
      run_one(k);
      rate = real'(runs[$].plan.useful) / real'(last_counters.cycles);
      $display("RATE %s %0.4f", jobs.size() == 1 ? perf_name : $sformatf("%s_%0d", perf_name, k), rate);
      if (perf_target_milli != 0 && rate * 1000.0 < real'(perf_target_milli * Cfg.NumLanes)) begin
        tb_error($sformatf("%s: %0.4f butterflies per cycle, below the target %0.3f", perf_name, rate,
                           real'(perf_target_milli * Cfg.NumLanes) / 1000.0));
      end
    end
  endtask

  // REGISTERS
  // The generated sweep, then the refusal rules and the queue rules written from the spec
  task automatic flow_regs();
    /*verilator no_inline_task*/
    ntt_access                           access = new(host);
    ksv_ntt_reg_sweep_pkg::ksv_reg_sweep sweep = new(access, TestBuild);
    logic [31:0]                         data;
    record_t                             rec;
    sweep.run();
    if (sweep.errors != 0) tb_error($sformatf("register sweep: %0d errors", sweep.errors));
    if (sweep.checks == 0) tb_error("register sweep made no check");

    // RO registers refuse writes and keep their value
    reg_write(ID_OFFSET, 32'h0, 1'b1);
    reg_write(CAPS_OFFSET, 32'h0, 1'b1);
    reg_write(STATUS_OFFSET, 32'hFFFF_FFFF, 1'b1);
    reg_write(CMP_INFO_OFFSET, 32'hFFFF_FFFF, 1'b1);
    reg_expect(CAPS_OFFSET, TestBuild ? CAPS_RESET_TEST : CAPS_RESET_SHIPPED, '1, "CAPS after a write");
    reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, "STATUS after a write");

    // an empty completion queue refuses a pop
    reg_write(CMP_POP_OFFSET, 32'h1, 1'b1);

    // Job 0 is a bad descriptor on context 0. With ENABLE low the queue fills, refuses one more
    // push, and every context a queued job names refuses writes.
    write_contexts();
    for (int i = 0; i < JobDepth; i++) push_job(0);
    push_job(0, 1'b1);
    reg_expect(STATUS_OFFSET, (JobDepth << STATUS_JOBQ_COUNT_LSB) | STATUS_JOBQ_FULL_MASK | STATUS_CMPQ_EMPTY_MASK,
               '1, "STATUS with a full job queue");
    reg_write(ctx_offset(jobs[0].context_idx), 32'h1234_5677, 1'b1);
    reg_write(ctx_offset(jobs[0].context_idx) + 12'h44, 32'h1, 1'b1);
    reg_expect(ctx_offset(jobs[0].context_idx), contexts[jobs[0].context_idx].modulus[31:0], '1,
               "named context after a refused write");
    for (int k = 0; k < 4; k++) begin
      if (k != jobs[0].context_idx) begin
        reg_write(ctx_offset(k) + 12'h20, 32'h0000_0001);
        reg_expect(ctx_offset(k) + 12'h20, 32'h0000_0001, '1, "context no job names");
        reg_write(ctx_offset(k) + 12'h20, contexts[k].ninv[31:0]);
      end
    end

    // FLUSH empties the queue without records, and the context opens again
    reg_write(CTRL_OFFSET, CTRL_FLUSH_MASK);
    foreach (runs[i]) runs[i].ended = 1'b1;
    cur_run = runs.size();
    next_pop = runs.size();
    reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, "STATUS after FLUSH");
    write_context(jobs[0].context_idx);

    // Bad descriptors fill the completion queue, then the next job waits for room
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_ERROR_MASK);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    for (int i = 0; i < JobDepth; i++) push_job(0);
    wait_records(JobDepth, "bad descriptors");
    reg_expect(STATUS_OFFSET, (JobDepth << STATUS_CMPQ_COUNT_LSB) | STATUS_CMPQ_FULL_MASK | STATUS_JOBQ_EMPTY_MASK,
               '1, "STATUS with a full completion queue");
    if (irq !== 1'b1) tb_error("irq_o low with ERROR pending and enabled");
    reg_expect(IRQ_STATUS_OFFSET, IRQ_STATUS_DONE_MASK | IRQ_STATUS_ERROR_MASK, '1, "IRQ_STATUS after bad descriptors");
    push_job(0);
    repeat (50) @(posedge clk);
    reg_expect(STATUS_OFFSET, (1 << STATUS_JOBQ_COUNT_LSB) | (JobDepth << STATUS_CMPQ_COUNT_LSB) | STATUS_CMPQ_FULL_MASK,
               '1, "STATUS with a job waiting for completion room");
    check_next(1'b0);
    wait_records(JobDepth, "the job that waited");
    for (int i = 0; i < JobDepth; i++) check_next(1'b0);

    // IRQ_STATUS is write-1-to-clear and irq_o follows it
    clear_irq(IRQ_STATUS_DONE_MASK);
    reg_expect(IRQ_STATUS_OFFSET, IRQ_STATUS_ERROR_MASK, '1, "IRQ_STATUS after clearing DONE");
    if (irq !== 1'b1) tb_error("irq_o low with ERROR still pending");
    clear_irq(IRQ_STATUS_ERROR_MASK);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) tb_error("irq_o high with no cause pending");
    reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, "STATUS at the end");

    // a context a running job names refuses writes
    for (int k = 1; k < jobs.size(); k++) begin
      if (!plans[k].bad_desc) begin
        push_job(k);
        while (!runs[$].started) @(posedge clk);
        reg_write(ctx_offset(jobs[k].context_idx) + 12'h20, 32'h0, 1'b1);
        wait_records(1, "a job running beside a refused context write");
        check_next(1'b1);
        break;
      end
    end
    reg_read(CMP_INFO_OFFSET, data);
    if (data[CMP_INFO_VALID_LSB]) tb_error("CMP_INFO.VALID high with an empty completion queue");
  endtask

  // ENABLE AND FLUSH
  // ENABLE cleared under a running job lets it finish and holds the queue, FLUSH removes the
  // queued jobs without records, and a FLUSH beside a running job leaves that job alone
  task automatic flush_queued(int running);
    /*verilator no_inline_task*/
    for (int i = running + 1; i < runs.size(); i++) runs[i].ended = 1'b1;
    if (next_pop > running + 1 || running < 0) next_pop = runs.size();
  endtask

  task automatic flow_enable_flush();
    /*verilator no_inline_task*/
    run_t            first;
    longint unsigned reads_before;
    start_engine();
    push_job(0);
    first = runs[$];
    while (!first.started) @(posedge clk);
    push_job(1);
    push_job(2);
    reg_write(CTRL_OFFSET, 32'h0);
    wait_records(1, "the job running when ENABLE was cleared");
    check_next(1'b1);

    repeat (2000) @(posedge clk);
    if (runs[$].started || runs[$-1].started) tb_error("a queued job started with ENABLE low");
    reg_expect(STATUS_OFFSET, (2 << STATUS_JOBQ_COUNT_LSB) | STATUS_CMPQ_EMPTY_MASK, '1,
               "STATUS with two jobs held by ENABLE");

    reg_write(CTRL_OFFSET, CTRL_FLUSH_MASK);
    flush_queued(-1);
    cur_run = runs.size();
    reads_before = u_mem.bursts_read;
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    repeat (2000) @(posedge clk);
    reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, "STATUS after FLUSH and ENABLE");
    if (u_mem.bursts_read != reads_before) tb_error("a flushed job made reads");
    run_one(3);

    // FLUSH in the same write as ENABLE, while a job runs with another behind it
    push_job(0);
    first = runs[$];
    while (!first.started) @(posedge clk);
    push_job(1);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_FLUSH_MASK);
    flush_queued(runs.size() - 2);
    wait_records(1, "the job running beside a FLUSH");
    check_next(1'b1);
    next_pop = runs.size();
    cur_run = runs.size();
    repeat (2000) @(posedge clk);
    reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, "STATUS after the running job and the FLUSH");
    if (runs[$].started) tb_error("the flushed job started");
    run_one(3);
  endtask

  // Each job is aborted at a random cycle after its first read, and every third abort names
  // another job id first, which must do nothing
  task automatic flow_abort_random();
    /*verilator no_inline_task*/
    int unsigned most = knob("abort_most", 3000);
    start_engine();
    for (int k = 0; k < jobs.size(); k++) begin
      run_t        r;
      int unsigned wait_cycles = $urandom_range(most);
      push_job(k);
      r = runs[$];
      while (!r.started) @(posedge clk);
      if (k % 3 == 0) begin
        reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_ABORT_MASK | (((jobs[k].job_id + 1) & 16'hFFFF) << CTRL_ABORT_JOB_LSB));
        if (r.abort_set) tb_error("an abort naming another job was taken for the running one");
      end
      repeat (wait_cycles) begin
        @(posedge clk);
        if (r.irq_seen) break;
      end
      reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_ABORT_MASK | (jobs[k].job_id << CTRL_ABORT_JOB_LSB));
      wait_records(1, $sformatf("job %0d aborted after %0d cycles", jobs[k].job_id, wait_cycles));
      check_next(1'b1);
    end
  endtask

  // ABORT TIMING
  // A job with fixed latency and always-ready ports runs the same after every reset, so a
  // first run measures when its last AW or last B takes place, and each later run places an
  // abort at a chosen offset from it.
  task automatic rerun_with_abort(int k, longint unsigned delta, int offset, bit on_b);
    /*verilator no_inline_task*/
    longint unsigned target;
    longint unsigned hit;
    run_t            r;
    reset_dut();
    start_engine();
    push_job(k);
    r = runs[$];
    target = longint'(r.push_cycle) + longint'(delta) + offset;
    if (target < ksv_tb_pkg::cycle + 4) begin
      tb_error($sformatf("abort offset %0d: cycle %0d has passed", offset, target));
      return;
    end

    // the call edge is three cycles before the abort cycle
    while (ksv_tb_pkg::cycle + 3 < target) @(posedge clk);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_ABORT_MASK | (jobs[k].job_id << CTRL_ABORT_JOB_LSB));
    wait_records(1, $sformatf("abort at offset %0d", offset));

    // The abort cycle is placed from the reference run, and the rerun must have kept its
    // timing wherever the abort left the job to finish
    hit = longint'(r.push_cycle) + longint'(delta);
    $display("abort at offset %0d: abort cycle %0d, last %s of the reference in cycle %0d, last AW here in cycle %0d",
             offset, r.abort_cycle, on_b ? string'("B") : string'("AW"), hit, r.last_aw_cycle);
    if (!r.abort_set) begin
      tb_error($sformatf("abort offset %0d: the abort was not seen while the job ran", offset));
    end else if (longint'(r.abort_cycle) - longint'(hit) != offset) begin
      tb_error($sformatf("abort offset %0d landed at %0d", offset, longint'(r.abort_cycle) - longint'(hit)));
    end
    if (!on_b && r.all_aw && r.last_aw_cycle != hit) begin
      tb_error($sformatf("abort offset %0d: the last AW came in cycle %0d, the reference run gives %0d", offset,
                         r.last_aw_cycle, hit));
    end
    if (on_b && r.all_aw && r.last_aw_cycle < r.abort_cycle && r.last_b_cycle != hit) begin
      tb_error($sformatf("abort offset %0d: the last B came in cycle %0d, the reference run gives %0d", offset,
                         r.last_b_cycle, hit));
    end
    check_next(1'b1);
  endtask

  task automatic flow_abort_sweep(bit on_b);
    /*verilator no_inline_task*/
    longint unsigned delta;
    int              from = knob("abort_from", -3);
    int              to = knob("abort_to", 3);
    run_t            r;
    start_engine();
    push_job(0);
    r = runs[$];
    wait_records(1, "reference run");
    delta = (on_b ? r.last_b_cycle : r.last_aw_cycle) - r.push_cycle;
    $display("reference run: last %s %0d cycles after the push", on_b ? string'("B") : string'("AW"), delta);
    check_next(1'b1);
    for (int offset = from; offset <= to; offset++) rerun_with_abort(0, delta, offset, on_b);
  endtask

  // An R error, a B error and an abort in one cycle. The memory model holds the error beat and
  // the error response until the abort's cycle.
  task automatic flow_same_cycle();
    /*verilator no_inline_task*/
    run_t            r;
    longint unsigned release_at;
    start_engine();
    push_job(0);
    r = runs[$];
    while (!(u_mem.sync_r_held && u_mem.sync_b_held)) begin
      @(posedge clk);
      if (r.ended || u_mem.reads.size() == 0 && u_mem.writes.size() == 0 && r.rd_next == r.plan.rd.size()) begin
        tb_error("the error beat and the error response were never both held");
        return;
      end
    end
    @(posedge clk);
    release_at = ksv_tb_pkg::cycle + 3;
    u_mem.sync_release = release_at;
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_ABORT_MASK | (jobs[0].job_id << CTRL_ABORT_JOB_LSB));
    wait_records(1, "three events in one cycle");
    begin
      int same = 0;
      foreach (r.events[i]) if (r.events[i].cycle == release_at) same++;
      if (same != 2 || r.abort_cycle != release_at) begin
        tb_error($sformatf("events did not meet: %0d port errors and abort cycle %0d at cycle %0d", same, r.abort_cycle,
                           release_at));
      end
    end
    check_next(1'b1);
    if (jobs.size() > 1) run_one(1);
  endtask

  // Abort while the first read of pass 1 waits for the responses of pass 0
  task automatic flow_abort_barrier();
    /*verilator no_inline_task*/
    run_t r;
    int   pass0 = 0;
    start_engine();
    push_job(0);
    r = runs[$];
    foreach (r.plan.wr[i]) if (r.plan.wr[i].pass == 0) pass0 += r.plan.wr[i].beats;
    while (r.w_beats < pass0 && !r.ended) @(posedge clk);
    if (r.wr_flight == 0) tb_error("every write of pass 0 had its response before the abort, so the barrier was missed");
    if (r.rd_next > 0 && r.plan.rd[r.rd_next-1].pass != 0) tb_error("a read of pass 1 was raised before the barrier");
    $display("barrier: %0d writes await their B, %0d reads of pass 0 in flight", r.wr_flight, r.rd_flight);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_ABORT_MASK | (jobs[0].job_id << CTRL_ABORT_JOB_LSB));
    wait_records(1, "abort at the barrier");
    check_next(1'b1);
    if (jobs.size() > 1) run_one(1);
  endtask

  // Reset with bursts in flight on both ports, then a clean run of every job
  task automatic flow_reset_traffic();
    /*verilator no_inline_task*/
    run_t r;
    start_engine();
    push_job(0);
    r = runs[$];
    while (!(u_mem.reads.size() != 0 && u_mem.writes.size() != 0)) begin
      @(posedge clk);
      if (r.ended) begin
        tb_error("job 0 ended before it had reads and writes in flight together");
        break;
      end
    end
    $display("reset in cycle %0d with %0d reads and %0d writes in flight", ksv_tb_pkg::cycle, u_mem.reads.size(),
             u_mem.writes.size());
    reset_dut(3);
    begin
      ntt_access                           access = new(host);
      ksv_ntt_reg_sweep_pkg::ksv_reg_sweep sweep = new(access, TestBuild);
      sweep.check_resets();
      if (sweep.errors != 0) tb_error($sformatf("%0d registers off their reset value after the reset", sweep.errors));
    end
    if (irq !== 1'b0) tb_error("irq_o high after reset");
    start_engine();
    for (int k = 0; k < jobs.size(); k++) run_one(k);
  endtask

  // MAIN
  bit loaded;

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "unnamed";
    host = new(apb_if);
    cur_run = 0;
    next_pop = 0;
    irq_pending = '0;
    load_case();
    fill_inputs();
    check_plan_regions();
    loaded = 1'b1;
    cross_check_model();
    repeat (5) @(posedge clk);
    reset_dut(4);
    $display("test %s: %s build (TileLog %0d, ElemWidth %0d), flow %s, %0d jobs", name, BuildName, Cfg.TileLog,
             Cfg.ElemWidth, flow, jobs.size());
`ifdef KSV_NTT_SELFTEST
    if (flow != "model") tb_error({"the self-test build runs only the model flow, not ", flow});
`else
    case (flow)
      "jobs": flow_jobs();
      "queued": flow_queued();
      "perf": flow_perf();
      "regs": flow_regs();
      "abort_aw": flow_abort_sweep(1'b0);
      "abort_b": flow_abort_sweep(1'b1);
      "same_cycle": flow_same_cycle();
      "abort_barrier": flow_abort_barrier();
      "reset_traffic": flow_reset_traffic();
      "enable_flush": flow_enable_flush();
      "abort_random": flow_abort_random();
      default: tb_error({"unknown flow ", flow});
    endcase
`endif
    if (flow == "model" && galois_out.size() == 0) tb_error("model flow with no galois results");
    finish_test();
  end

  // WATCHDOG
  initial begin
    longint unsigned limit;
    wait (loaded);
    limit = knob("max_cycles", 2_000_000);
    while (ksv_tb_pkg::cycle < limit) @(posedge clk);
    tb_error($sformatf("watchdog: %0d cycles", limit));
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
