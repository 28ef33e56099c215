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
  ksv_pkg::axi_rd_rsp_t rd_rsp_dut;
  axi_wr_rsp_t          wr_rsp_dut;
  logic                 irq;

  // With the exokay knob every OKAY on R and B reaches the engine as EXOKAY, which it must take
  // as success. The memory model keeps its own view of the responses.
  bit exokay;

  always_comb begin
    rd_rsp_dut = rd_rsp;
    wr_rsp_dut = wr_rsp;
    if (exokay && rd_rsp.r.resp == 2'b00) rd_rsp_dut.r.resp = 2'b01;
    if (exokay && wr_rsp.b.resp == 2'b00) wr_rsp_dut.b.resp = 2'b01;
  end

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
    .axi_rd_rsp_i (rd_rsp_dut),
    .axi_wr_req_o (wr_req),
    .axi_wr_rsp_i (wr_rsp_dut)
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
  bit              loaded;  // case read and plans made

  always @(posedge clk) begin
    if (!rst_n) reset_cycle <= ksv_tb_pkg::cycle;
    else if (ksv_tb_pkg::cycle > reset_cycle + 3 && $isunknown(irq)) tb_error("irq_o unknown");
  end

  // AXI4 wants ARVALID, AWVALID and WVALID low while reset is asserted. Only the flows that set
  // reset_watch check it, from the first clock edge in reset on.
  bit reset_watch;

  always @(posedge clk) begin
    if (reset_watch && !rst_n && (rd_req.ar_valid || wr_req.aw_valid || wr_req.w_valid || irq)) begin
      ksv_tb_pkg::tb_rule_error("resetvalid", $sformatf("ARVALID %0b AWVALID %0b WVALID %0b irq_o %0b while reset is asserted",
                                                       rd_req.ar_valid, wr_req.aw_valid, wr_req.w_valid, irq));
    end
  end

  a_apb_ready : assert property (@(posedge clk) disable iff (!rst_n)
                                 apb_if.req.psel && apb_if.req.penable |-> apb_if.rsp.pready)
    else tb_error("PREADY low in an access phase");

  // APB MONITOR
  // A write takes effect at the end of its setup phase, and the next cycle is the abort cycle.
  // A job pushed to an idle engine starts start_delay cycles after the push's setup, and an
  // abort acts on it from the cycle after its start, before its first read. The delay has no
  // fixed figure, so flow_abort_start takes it from the PERF_CYCLES of a reference run.
  longint unsigned push_setup;
  int unsigned     start_delay = 1;
  longint unsigned abort_seen;
  logic [15:0]     abort_id;

  always @(posedge clk) begin
    if (rst_n && apb_if.req.psel && !apb_if.req.penable && apb_if.req.pwrite) begin
      if (apb_if.req.paddr[11:2] == JOB_PUSH_OFFSET[11:2]) begin
        push_setup = ksv_tb_pkg::cycle;
        if (runs.size() != 0 && runs[$].idle_push && runs[$].start_cycle == 0) runs[$].start_cycle = push_setup + start_delay;
      end
      if (apb_if.req.paddr[11:2] == CTRL_OFFSET[11:2] && apb_if.req.pwdata[CTRL_ABORT_LSB] &&
          apb_if.req.pstrb[0]) begin
        abort_seen = ksv_tb_pkg::cycle + 1;
        // a byte of ABORT_JOB without its strobe is taken as 0
        abort_id = {apb_if.req.pstrb[3] ? apb_if.req.pwdata[31:24] : 8'h00,
                    apb_if.req.pstrb[2] ? apb_if.req.pwdata[23:16] : 8'h00};
        if (cur_run < runs.size()) begin
          run_t r;
          r = runs[cur_run];
          if ((r.started || r.start_cycle != 0 && abort_seen > r.start_cycle) && !r.ended &&
              jobs[r.job].job_id == abort_id && !r.abort_set) begin
            r.abort_set = 1'b1;
            r.abort_cycle = abort_seen;
            note_end(r, abort_seen);
            $display("abort of job %0d in cycle %0d", abort_id, abort_seen);
          end
        end
      end
    end
  end

  // AXI HANDSHAKES
  // Counted at the ports, apart from the memory model's attribution to planned bursts
  longint unsigned ar_handshakes;
  longint unsigned aw_handshakes;
  longint unsigned w_handshakes;

  always @(posedge clk) begin
    if (rd_req.ar_valid && rd_rsp.ar_ready) ar_handshakes++;
    if (wr_req.aw_valid && wr_rsp.aw_ready) aw_handshakes++;
    if (wr_req.w_valid && wr_rsp.w_ready) w_handshakes++;
  end

  // PASS BARRIER AND W LEAD
  // Checked at the falling edge, after the memory model has taken every handshake of the cycle
  // before. A read of pass p + 1 and vector v may be raised only when every write of (p, v) has
  // had its B, and a W beat may be offered only beside its raised AW.
  longint unsigned barrier_checks;
  longint unsigned barrier_slack = '1;  // fewest Bs beyond the barrier at a checked AR
  longint unsigned w_lead_checks;       // cycles of a W beat offered without an AW beside it

  function automatic void check_barrier(int i);
    run_t            r = runs[i];
    burst_t          b;
    longint unsigned key;
    int unsigned     unaccepted = 0;
    int unsigned     answered;
    if (r.ended || r.rd_next >= r.plan.rd.size()) return;
    b = r.plan.rd[r.rd_next];
    if (b.pass == 0 || rd_req.ar.addr != b.addr) return;
    key = pass_vector(b.pass - 1, b.vector);
    if (!r.plan.last_write.exists(key)) return;
    foreach (u_mem.writes[w]) if (u_mem.writes[w].run == i && !u_mem.writes[w].accepted) unaccepted++;
    answered = r.wr_next - unaccepted - r.wr_flight;
    barrier_checks++;
    if (answered > r.plan.last_write[key] && answered - r.plan.last_write[key] - 1 < barrier_slack) begin
      barrier_slack = answered - r.plan.last_write[key] - 1;
    end
    if (answered <= r.plan.last_write[key]) begin
      ksv_tb_pkg::tb_rule_error("barrier", $sformatf("rd: AR at %0h of job %0d, pass %0d vector %0d, raised when %0d writes had their B, but pass %0d of the vector ends at write %0d",
                                                   b.addr, jobs[r.job].job_id, b.pass, b.vector, answered, b.pass - 1,
                                                   r.plan.last_write[key]));
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n && loaded && ksv_tb_pkg::cycle > reset_cycle + 4) begin
      if (rd_req.ar_valid && cur_run < runs.size()) check_barrier(cur_run);
      if (wr_req.w_valid && !wr_req.aw_valid) begin
        bit waiting = 1'b0;
        foreach (u_mem.writes[w]) if (u_mem.writes[w].got < u_mem.writes[w].beats) waiting = 1'b1;
        w_lead_checks++;
        if (!waiting) ksv_tb_pkg::tb_rule_error("wearly", "wr: WVALID high with no raised AW waiting for beats");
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

  // With mid_cycle set the reset falls between clock edges, as an asynchronous reset may
  task automatic reset_dut(int cycles = 8, bit mid_cycle = 1'b0);
    /*verilator no_inline_task*/
    if (mid_cycle) begin
      @(negedge clk);
      #0.4;
    end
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
      if (r.plan.bad_desc) begin
        expect_count(what, "BUTTERFLIES", c.butterflies, 0);
        expect_count(what, "TILE_WAITS", c.tile_waits, c.cycles);
      end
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
    if (w_lead_checks != 0) $display("W lead checked in %0d cycles of WVALID without AWVALID", w_lead_checks);
    if (barrier_checks != 0) begin
      $display("pass barrier checked in %0d cycles of a raised AR, down to %0d B responses to spare", barrier_checks,
               barrier_slack);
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

  // SAME-CYCLE MEETINGS
  // The first job of a rerun runs with fixed latency and always-ready ports, so every rerun
  // from reset keeps the timing of the reference run while the APB traffic before the placed
  // transfer stays the same. A STATUS sweep reads STATUS once per rerun on each cycle around
  // the end of that job and finds the cycle where a queue count steps. The transfer under test
  // is then placed on the same cycles, and its outcome must follow the state of its setup cycle.
  string           meet;
  longint unsigned meet_delta;  // cycles from the push of the first job to its irq_o rise
  logic [31:0]     swept      [int];

  task automatic start_meet(output int base);
    /*verilator no_inline_task*/
    reset_dut();
    start_engine();
    base = runs.size();
    case (meet)
      "flush": for (int k = 0; k < 3; k++) push_job(k);
      "record": push_job(0);
      "push": begin
        push_job(0);
        push_job(1);
        write_desc(jobs[2]);
      end
      default: begin
        for (int k = 0; k <= JobDepth; k++) push_job(k);
        write_desc(jobs[JobDepth+1]);
      end
    endcase
  endtask

  task automatic finish_meet(int unsigned count, string what);
    /*verilator no_inline_task*/
    for (int unsigned i = 0; i < count; i++) begin
      wait_records(1, what);
      check_next(i == count - 1);
    end
  endtask

  function automatic longint unsigned meet_cycle(int base, int offset);
    return longint'(runs[base].push_cycle + meet_delta) + offset;
  endfunction

  // Returns at the edge that puts the setup phase of the next transfer on the cycle
  task automatic wait_meet(int base, int offset, string what);
    /*verilator no_inline_task*/
    longint unsigned setup = meet_cycle(base, offset);
    if (setup < ksv_tb_pkg::cycle + 3) tb_error($sformatf("%s at offset %0d: cycle %0d has passed", what, offset, setup));
    while (ksv_tb_pkg::cycle + 2 < setup) @(posedge clk);
  endtask

  function automatic void check_placed(int base, int offset, string what);
    if (host.last_access_cycle != meet_cycle(base, offset) + 1) begin
      tb_error($sformatf("%s at offset %0d: setup phase in cycle %0d, wanted %0d", what, offset,
                         host.last_access_cycle - 1, meet_cycle(base, offset)));
    end
  endfunction

  task automatic meet_reference(int unsigned count);
    /*verilator no_inline_task*/
    int base;
    start_meet(base);
    finish_meet(count, "reference run");
    if (!runs[base].irq_seen) begin
      tb_error("reference run: irq_o never rose for the first job");
      finish_test();
    end
    meet_delta = runs[base].irq_cycle - runs[base].push_cycle;
    $display("reference run: irq_o of the first job rose %0d cycles after its push", meet_delta);
  endtask

  task automatic meet_status(int from, int to, int unsigned count);
    /*verilator no_inline_task*/
    swept.delete();
    for (int offset = from; offset <= to; offset++) begin
      int          base;
      logic [31:0] status;
      start_meet(base);
      wait_meet(base, offset, "STATUS read");
      reg_read(STATUS_OFFSET, status);
      check_placed(base, offset, "STATUS read");
      swept[offset] = status;
      $display("offset %0d: STATUS %08h", offset, status);
      finish_meet(count, $sformatf("jobs after the STATUS read at offset %0d", offset));
    end
  endtask

  // Last offset at which a STATUS field still reads old_count, with new_count from the next offset on
  task automatic meet_step(int from, int to, int lsb, int width, int unsigned old_count, int unsigned new_count,
                           string what, output int last);
    /*verilator no_inline_task*/
    bit found = 1'b0;
    last = from;
    for (int offset = from; offset < to; offset++) begin
      if (field(swept[offset], lsb, width) == old_count && field(swept[offset+1], lsb, width) == new_count) begin
        if (found) tb_error($sformatf("%s: the count stepped from %0d to %0d more than once", what, old_count, new_count));
        found = 1'b1;
        last = offset;
      end
    end
    if (!found) begin
      tb_error($sformatf("%s: no step from %0d to %0d between offsets %0d and %0d", what, old_count, new_count, from, to));
      finish_test();
    end
    for (int offset = from; offset <= to; offset++) begin
      int unsigned want = offset <= last ? old_count : new_count;
      if (field(swept[offset], lsb, width) != want) begin
        tb_error($sformatf("%s: offset %0d reads %0d, expected %0d", what, offset, field(swept[offset], lsb, width), want));
      end
    end
    $display("%s at offset %0d", what, last);
  endtask

  // FLUSH AGAINST A JOB START
  // Job 0 runs with jobs 1 and 2 behind it. The last cycle that counts two queued jobs is the
  // cycle job 1 leaves the queue. Every FLUSH before it removes job 1, and job 1 runs after
  // every FLUSH from it on. Jobs 3 and 4 follow, so a queue left with wrong pointers shows.
  task automatic flow_flush_start();
    /*verilator no_inline_task*/
    int from = knob("meet_from", -3);
    int to = knob("meet_to", 2);
    int leave;
    meet = "flush";
    meet_reference(3);
    meet_status(from, to, 3);
    meet_step(from, to, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH, 2, 1, "job 1 leaves the queue", leave);
    for (int offset = from; offset <= to; offset++) begin
      int          base;
      bit          started = offset >= leave;
      int unsigned records = started ? 2 : 1;
      start_meet(base);
      wait_meet(base, offset, "FLUSH");
      reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_FLUSH_MASK);
      check_placed(base, offset, "FLUSH");
      flush_queued(started ? base + 1 : base);
      wait_records(records, $sformatf("jobs left by the FLUSH at offset %0d", offset));
      repeat (2000) @(posedge clk);
      reg_expect(STATUS_OFFSET, (records << STATUS_CMPQ_COUNT_LSB) | STATUS_JOBQ_EMPTY_MASK, '1,
                 $sformatf("STATUS after the FLUSH at offset %0d", offset));
      if (runs[base+1].started != started) begin
        tb_error($sformatf("FLUSH at offset %0d: job 1 %s", offset, started ? string'("did not run") : string'("ran")));
      end
      if (runs[base+2].started) tb_error($sformatf("FLUSH at offset %0d: job 2 ran", offset));
      check_next(!started);
      if (started) check_next(1'b1);
      next_pop = runs.size();
      cur_run = runs.size();
      $display("FLUSH at offset %0d: job 1 %s", offset,
               started ? string'("ran, job 2 was removed") : string'("and job 2 were removed"));
      push_job(3);
      push_job(4);
      finish_meet(2, $sformatf("jobs pushed after the FLUSH at offset %0d", offset));
      reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, $sformatf("STATUS at the end of offset %0d", offset));
    end
  endtask

  // POP AND CONTEXT WRITE AGAINST A RECORD
  // Job 0 runs alone. The last cycle with an empty completion queue is its record cycle. A
  // CMP_POP up to that cycle is refused and one after it takes the record, and the context of
  // the job refuses writes up to that cycle and takes them after it.
  task automatic flow_record_meet();
    /*verilator no_inline_task*/
    int          from = knob("meet_from", -3);
    int          to = knob("meet_to", 2);
    int          record_at;
    int unsigned ctx = jobs[0].context_idx;
    logic [11:0] word = ctx_offset(ctx) + 12'h20;
    logic [31:0] value = contexts[ctx].ninv[31:0];
    meet = "record";
    meet_reference(1);
    meet_status(from, to, 1);
    meet_step(from, to, STATUS_CMPQ_COUNT_LSB, STATUS_CMPQ_COUNT_WIDTH, 0, 1, "record cycle", record_at);

    for (int offset = from; offset <= to; offset++) begin
      int base;
      bit refused = offset <= record_at;
      start_meet(base);
      wait_meet(base, offset, "CMP_POP");
      reg_write(CMP_POP_OFFSET, 32'h1, refused);
      check_placed(base, offset, "CMP_POP");
      if (refused) begin
        finish_meet(1, $sformatf("the record after the CMP_POP at offset %0d", offset));
      end else begin
        next_pop = runs.size();
        reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, $sformatf("STATUS after the CMP_POP at offset %0d", offset));
      end
      $display("CMP_POP at offset %0d %s", offset, refused ? string'("refused") : string'("took the record"));
    end

    for (int offset = from; offset <= to; offset++) begin
      int base;
      bit refused = offset <= record_at;
      start_meet(base);
      wait_meet(base, offset, "context write");
      reg_write(word, ~value, refused);
      check_placed(base, offset, "context write");
      finish_meet(1, $sformatf("the record after the context write at offset %0d", offset));
      reg_expect(word, refused ? value : ~value, '1, $sformatf("context word after the write at offset %0d", offset));
      reg_write(word, value);
      $display("context write at offset %0d %s", offset, refused ? string'("refused") : string'("taken"));
    end
  endtask

  // IRQ_STATUS CLEAR AGAINST A RECORD
  // Job 0 runs alone, with the timing of record_meet. A write that clears DONE up to the record
  // cycle leaves the DONE of the record set, because a cause raised in the cycle of its clear
  // stays set. A clear after the record cycle removes it.
  task automatic flow_irq_meet();
    /*verilator no_inline_task*/
    int from = knob("meet_from", -3);
    int to = knob("meet_to", 2);
    int record_at;
    meet = "record";
    meet_reference(1);
    meet_status(from, to, 1);
    meet_step(from, to, STATUS_CMPQ_COUNT_LSB, STATUS_CMPQ_COUNT_WIDTH, 0, 1, "record cycle", record_at);
    for (int offset = from; offset <= to; offset++) begin
      int base;
      bit kept = offset <= record_at;
      start_meet(base);
      wait_meet(base, offset, "IRQ_STATUS clear");
      reg_write(IRQ_STATUS_OFFSET, IRQ_STATUS_DONE_MASK);
      check_placed(base, offset, "IRQ_STATUS clear");
      wait_records(1, $sformatf("the record after the IRQ_STATUS clear at offset %0d", offset));
      reg_expect(IRQ_STATUS_OFFSET, kept ? IRQ_STATUS_DONE_MASK : '0, '1,
                 $sformatf("IRQ_STATUS after the clear at offset %0d", offset));
      check_next(1'b0);
      $display("IRQ_STATUS clear at offset %0d %s", offset, kept ? string'("left DONE set") : string'("cleared DONE"));
    end
  endtask

  // PUSH AGAINST A JOB START
  // Job 0 runs with a full queue behind it and the staging registers hold one more job. The
  // last cycle that counts a full queue is the cycle job 1 leaves it. A JOB_PUSH up to that
  // cycle is refused and one after it queues the staged job.
  task automatic flow_push_full();
    /*verilator no_inline_task*/
    int from = knob("meet_from", -3);
    int to = knob("meet_to", 2);
    int leave;
    if (jobs.size() < JobDepth + 2) begin
      tb_error($sformatf("push_full needs %0d jobs, the case has %0d", JobDepth + 2, jobs.size()));
      return;
    end
    meet = "full";
    meet_reference(JobDepth + 1);
    meet_status(from, to, JobDepth + 1);
    meet_step(from, to, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH, JobDepth, JobDepth - 1,
              "job 1 leaves the full queue", leave);
    for (int offset = from; offset <= to; offset++) begin
      int base;
      bit refused = offset <= leave;
      start_meet(base);
      if (!refused) begin
        run_t r = new(JobDepth + 1);
        runs.push_back(r);
      end
      wait_meet(base, offset, "JOB_PUSH");
      reg_write(JOB_PUSH_OFFSET, 32'h1, refused);
      check_placed(base, offset, "JOB_PUSH");
      if (!refused) runs[$].push_cycle = push_setup;
      finish_meet(refused ? JobDepth + 1 : JobDepth + 2, $sformatf("jobs after the JOB_PUSH at offset %0d", offset));
      $display("JOB_PUSH at offset %0d %s", offset, refused ? string'("refused") : string'("queued the staged job"));
    end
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

  // ABORT AT THE START
  // The abort cycle is placed at an offset from the setup cycle P of the JOB_PUSH. One APB
  // manager reaches P - 1 with the abort and the push back to back, P + 3 with the push and the
  // abort back to back, and no offset from 0 to 2.
  function automatic string offset_text(int offset);
    return $sformatf("P%s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  endfunction

  task automatic push_with_abort(int k, int offset, logic [15:0] id);
    /*verilator no_inline_task*/
    logic [31:0]              abort_word = CTRL_ENABLE_MASK | CTRL_ABORT_MASK | (32'(id) << CTRL_ABORT_JOB_LSB);
    ksv_tb_apb_pkg::apb_op_t  abort_op = '{addr: CTRL_OFFSET, write: 1'b1, wdata: abort_word, strb: 4'hF, rdata: '0, err: 1'b0};
    ksv_tb_apb_pkg::apb_op_t  push_op = '{addr: JOB_PUSH_OFFSET, write: 1'b1, wdata: 32'h1, strb: 4'hF, rdata: '0, err: 1'b0};
    run_t                     r = new(k);
    write_desc(jobs[k]);
    r.idle_push = 1'b1;
    runs.push_back(r);
    if (offset == -1 || offset == 3) begin
      host.batch.delete();
      host.batch.push_back(offset < 0 ? abort_op : push_op);
      host.batch.push_back(offset < 0 ? push_op : abort_op);
      host.run_batch();
      foreach (host.batch[i]) if (host.batch[i].err !== 1'b0) tb_error($sformatf("PSLVERR on write %03h", host.batch[i].addr));
    end else if (offset < 0) begin
      reg_write(CTRL_OFFSET, abort_word);
      repeat (-offset - 2) @(posedge clk);
      reg_write(JOB_PUSH_OFFSET, 32'h1);
    end else begin
      reg_write(JOB_PUSH_OFFSET, 32'h1);
      while (ksv_tb_pkg::cycle + 3 < push_setup + longint'(offset)) @(posedge clk);
      reg_write(CTRL_OFFSET, abort_word);
    end
    r.push_cycle = push_setup;
    if (longint'(abort_seen) - longint'(push_setup) != offset) begin
      tb_error($sformatf("abort meant for %s landed at %s", offset_text(offset),
                         offset_text(int'(longint'(abort_seen) - longint'(push_setup)))));
    end
  endtask

  // Start of the last run popped, from its PERF_CYCLES and the rise of irq_o, which follows
  // IRQ_STATUS from the cycle after the record by irq_lag cycles
  int irq_lag = 0;

  function automatic int start_offset(run_t r);
    return int'(longint'(r.irq_cycle) - longint'(irq_lag) - longint'(last_counters.cycles) - longint'(r.push_cycle));
  endfunction

  // A write of IRQ_ENABLE with a cause pending, which irq_o must follow from the cycle after the
  // write's setup
  task automatic measure_irq_lag(int k, bit check);
    /*verilator no_inline_task*/
    run_t            r;
    longint unsigned setup;
    reg_write(IRQ_ENABLE_OFFSET, 32'h0);
    push_job(k);
    r = runs[$];
    repeat (200) @(posedge clk);
    if (r.irq_seen) begin
      tb_error("irq_o rose with IRQ_ENABLE clear");
      return;
    end
    @(posedge clk);
    setup = ksv_tb_pkg::cycle + 2;
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK | IRQ_ENABLE_ERROR_MASK);
    repeat (4) @(posedge clk);
    if (!r.irq_seen) begin
      tb_error("irq_o did not rise after IRQ_ENABLE was set with a cause pending");
      return;
    end
    irq_lag = int'(r.irq_cycle - setup - 1);
    $display("irq_o rose %0d cycles after the setup of the IRQ_ENABLE write", r.irq_cycle - setup);
    if (irq_lag != 1 && check) begin
      tb_error($sformatf("irq_o rose %0d cycles after the setup of the IRQ_ENABLE write, expected 2", irq_lag + 1));
    end
    check_next(1'b0);
    clear_irq(IRQ_STATUS_DONE_MASK | IRQ_STATUS_ERROR_MASK);
  endtask

  // irq_o against IRQ_ENABLE and IRQ_STATUS writes, each taking effect at the end of its setup
  longint unsigned irq_low_from;
  bit              irq_watch;

  always @(posedge clk) if (irq_watch && !irq && irq_low_from == 0) irq_low_from = ksv_tb_pkg::cycle;

  task automatic flow_irq_timing();
    /*verilator no_inline_task*/
    longint unsigned setup;
    start_engine();
    measure_irq_lag(0, 1'b1);

    // a record with only DONE enabled, then DONE cleared and ERROR left pending but disabled
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK);
    push_job(0);
    wait_records(1, "the bad descriptor");
    if (irq !== 1'b1) tb_error("irq_o low with DONE pending and enabled");
    irq_low_from = 0;
    irq_watch = 1'b1;
    @(posedge clk);
    setup = ksv_tb_pkg::cycle + 2;
    reg_write(IRQ_STATUS_OFFSET, IRQ_STATUS_DONE_MASK);
    repeat (4) @(posedge clk);
    irq_watch = 1'b0;
    if (irq_low_from == 0) tb_error("irq_o stayed high after DONE was cleared");
    else if (irq_low_from != setup + 2) begin
      tb_error($sformatf("irq_o fell %0d cycles after the setup of the IRQ_STATUS write, expected 2", irq_low_from - setup));
    end else $display("irq_o fell in the second cycle after the setup of the IRQ_STATUS write");
    reg_expect(IRQ_STATUS_OFFSET, IRQ_STATUS_ERROR_MASK, '1, "IRQ_STATUS with ERROR left");
    irq_pending = IRQ_STATUS_ERROR_MASK;
    check_next(1'b0);
    clear_irq(IRQ_STATUS_ERROR_MASK);
  endtask

  task automatic abort_at_start(int k, int offset, bit named, int start);
    /*verilator no_inline_task*/
    logic [15:0] id = named ? 16'(jobs[k].job_id) : 16'(jobs[k].job_id + 1);
    string       what = $sformatf("abort of %s at %s", named ? string'("the job") : string'("another id"), offset_text(offset));
    run_t        r;
    reset_dut();
    start_engine();
    start_delay = start;
    push_with_abort(k, offset, id);
    r = runs[$];
    wait_records(1, what);
    $display("%s: job %0d, abort %s, first AR %s", what, jobs[k].job_id, r.abort_set ? string'("counted") : string'("not counted"),
             r.started ? $sformatf("at P+%0d", r.first_ar_cycle - r.push_cycle) : string'("never raised"));
    check_next(1'b1);
    if (!r.irq_seen) tb_error({what, ": irq_o did not rise"});
    else if (start_offset(r) != start) begin
      tb_error($sformatf("%s: PERF_CYCLES %0d and irq_o at %s give the start at %s, the reference run at %s", what,
                         last_counters.cycles, offset_text(int'(r.irq_cycle - r.push_cycle)), offset_text(start_offset(r)),
                         offset_text(start)));
    end

    // the next job with the same id is pushed after the abort cycle, so the abort is not its own
    if (k + 1 < jobs.size() && jobs[k+1].job_id == jobs[k].job_id) begin
      push_job(k + 1);
      wait_records(1, {what, ", the next job of that id"});
      check_next(1'b1);
    end
  endtask

  task automatic flow_abort_start();
    /*verilator no_inline_task*/
    int   from = knob("abort_from", -2);
    int   past = knob("abort_past", 4);
    int   first_ar;
    int   record_at;
    int   start[2];
    run_t r;
    if (jobs.size() != 3 || plans[0].bad_desc || !plans[1].bad_desc || plans[2].bad_desc ||
        jobs[2].job_id != jobs[1].job_id) begin
      tb_error("the case needs a job, a bad descriptor and a job of the bad descriptor's id");
      return;
    end

    // reference runs of the job and of the bad descriptor
    start_engine();
    measure_irq_lag(1, 1'b0);
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK | IRQ_ENABLE_ERROR_MASK);
    push_job(0);
    r = runs[$];
    wait_records(1, "reference run");
    check_next(1'b1);
    first_ar = int'(r.first_ar_cycle - r.push_cycle);
    start[0] = start_offset(r);
    $display("reference run: first AR at P+%0d, irq_o at P+%0d, CYCLES %0d, so the start at %s", first_ar,
             r.irq_cycle - r.push_cycle, last_counters.cycles, offset_text(start[0]));
    push_job(1);
    r = runs[$];
    wait_records(1, "reference run of the bad descriptor");
    check_next(1'b1);
    record_at = int'(r.irq_cycle - r.push_cycle);
    start[1] = start_offset(r);
    $display("reference run of the bad descriptor: irq_o at P+%0d, CYCLES %0d, so the start at %s", record_at,
             last_counters.cycles, offset_text(start[1]));
    if (start[0] < 1 || start[0] > first_ar || start[1] < 1 || start[1] >= record_at) begin
      tb_error("a reference run starts before its push takes effect, after its first AR or after its record");
      return;
    end

    for (int offset = from; offset <= first_ar + past; offset++) begin
      if (offset >= 0 && offset < 3) continue;
      abort_at_start(0, offset, 1'b1, start[0]);
      abort_at_start(0, offset, 1'b0, start[0]);
    end
    for (int offset = from; offset <= record_at + past; offset++) begin
      if (offset >= 0 && offset < 3) continue;
      abort_at_start(1, offset, 1'b1, start[1]);
    end
  endtask

  // Port errors and an abort in one cycle. The memory model holds the error beat and the error
  // response until the abort's cycle. With sync_tile set, every tile before that one is stored
  // first, and the case must be one where the abort names that tile and outranks errors on later
  // vectors of it.
  task automatic flow_same_cycle();
    /*verilator no_inline_task*/
    run_t            r;
    longint unsigned release_at;
    int              tile = knob("sync_tile", -1);
    bit              want_r = 1'b0;
    bit              want_b = 1'b0;
    int unsigned     waited = 0;
    start_engine();
    push_job(0);
    r = runs[$];
    foreach (r.plan.rd[i]) want_r |= r.plan.rd[i].resp[1];
    foreach (r.plan.wr[i]) want_b |= r.plan.wr[i].resp[1];
    if (!want_r && !want_b || tile >= int'(r.plan.tiles.size()) - 1) begin
      tb_error("the case needs an injected error, and a tile after sync_tile");
      return;
    end
    while (!((u_mem.sync_r_held || !want_r) && (u_mem.sync_b_held || !want_b) && (tile <= 0 || r.aw_done.exists(tile - 1)))) begin
      @(posedge clk);
      waited++;
      if (r.ended || waited > 50000 ||
          u_mem.reads.size() == 0 && u_mem.writes.size() == 0 && r.rd_next == r.plan.rd.size()) begin
        tb_error($sformatf("the errors were never held together (R %0b of %0b, B %0b of %0b) with the tiles before %0d stored",
                           u_mem.sync_r_held, want_r, u_mem.sync_b_held, want_b, tile));
        return;
      end
    end
    @(posedge clk);
    release_at = ksv_tb_pkg::cycle + 3;
    u_mem.sync_release = release_at;
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_ABORT_MASK | (jobs[0].job_id << CTRL_ABORT_JOB_LSB));
    wait_records(1, "events in one cycle");
    begin
      int same = 0;
      foreach (r.events[i]) if (r.events[i].cycle == release_at) same++;
      if (same != int'(want_r) + int'(want_b) || r.abort_cycle != release_at) begin
        tb_error($sformatf("events did not meet: %0d port errors and abort cycle %0d at cycle %0d", same, r.abort_cycle,
                           release_at));
      end
    end
    if (tile >= 0) begin
      expect_t     e = expect_record(r);
      tile_t       named = r.plan.tiles[tile];
      int unsigned lowest = '1;
      foreach (r.events[i]) if (r.events[i].vector < lowest) lowest = r.events[i].vector;
      $display("abort names tile %0d (pass %0d vector %0d), lowest error vector %0d", tile, named.pass, named.vector, lowest);
      if (e.status != NttStatusAborted || e.pass != named.pass || e.vector != named.vector || lowest <= named.vector ||
          lowest >= r.plan.tiles[tile+1].vector) begin
        tb_error($sformatf("the case did not meet its aim: %s pass %0d vector %0d expected, lowest error vector %0d",
                           status_name(e.status), e.pass, e.vector, lowest));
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

  // CONTEXT RANGE
  // A job naming a context at or above NumContexts must end BAD_DESCRIPTOR without a memory
  // access. Its destination and scratch hold a marker that has to survive every run.
  localparam value_t Marker = {8{32'hDEAD_C0DE}};

  typedef logic [11:0] offsets_t[$];

  typedef struct {
    longint unsigned ar;
    longint unsigned aw;
    longint unsigned w;
  } handshakes_t;

  function automatic bit context_absent(int k);
    return jobs[k].context_idx >= Cfg.NumContexts;
  endfunction

  function automatic void mark_regions(int k, bit check);
    job_t            d = jobs[k];
    longint unsigned n = 64'd1 << d.log_n;
    int unsigned     changed = 0;
    for (int unsigned v = 0; v < d.num_vectors; v++) begin
      for (longint unsigned j = 0; j < n; j++) begin
        logic [63:0] dst = 64'(region(d.dst, d, v, j));
        logic [63:0] scratch = 64'(region(d.scratch, d, v, j));
        if (!check) begin
          write_elem(dst, Marker);
          write_elem(scratch, Marker);
        end else begin
          changed += int'(read_elem(dst) != Marker) + int'(read_elem(scratch) != Marker);
        end
      end
    end
    if (changed != 0) begin
      tb_error($sformatf("job %0d on context %0d: %0d elements of its destination and scratch were written",
                         d.job_id, d.context_idx, changed));
    end else if (check) begin
      $display("job %0d on context %0d: destination and scratch still hold the marker", d.job_id, d.context_idx);
    end
  endfunction

  function automatic handshakes_t handshakes();
    return '{ar: ar_handshakes, aw: aw_handshakes, w: w_handshakes};
  endfunction

  function automatic void expect_handshakes(string what, handshakes_t start, longint unsigned ar,
                                            longint unsigned aw, longint unsigned w);
    handshakes_t now = handshakes();
    if (now.ar - start.ar != ar || now.aw - start.aw != aw || now.w - start.w != w) begin
      tb_error($sformatf("%s: %0d AR, %0d AW and %0d W handshakes, expected %0d, %0d and %0d", what,
                         now.ar - start.ar, now.aw - start.aw, now.w - start.w, ar, aw, w));
    end else begin
      $display("%s: %0d AR, %0d AW and %0d W handshakes as planned", what, ar, aw, w);
    end
  endfunction

  // Counters of a job that failed its check at the start, read by check_next
  function automatic void check_bad_counters(string what);
    counters_t c = last_counters;
    expect_count(what, "READ_BEATS", c.read_beats, 0);
    expect_count(what, "WRITE_BEATS", c.write_beats, 0);
    expect_count(what, "BUTTERFLIES", c.butterflies, 0);
    expect_count(what, "PORT_STALLS", c.port_stalls, 0);
    if (c.cycles == 0) tb_error({what, ": PERF_CYCLES 0, but the start cycle counts"});
    // the lanes hold no tile in any cycle of such a job
    expect_count(what, "TILE_WAITS", c.tile_waits, c.cycles);
  endfunction

  task automatic flow_contexts();
    /*verilator no_inline_task*/
    int              absent = 0;
    handshakes_t     start;
    longint unsigned ar_want = 0;
    longint unsigned aw_want = 0;
    longint unsigned w_want = 0;
    foreach (jobs[k]) absent += int'(context_absent(k));
    if (absent == 0 || absent == jobs.size() || jobs.size() > JobDepth) begin
      tb_error($sformatf("the case needs jobs on contexts below and at or above %0d, at most %0d in all",
                         Cfg.NumContexts, JobDepth));
      return;
    end
    foreach (jobs[k]) if (context_absent(k)) mark_regions(k, 1'b0);
    start_engine();

    // One job at a time with only ERROR enabled, so irq_o rises for the bad records only
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_ERROR_MASK);
    for (int k = 0; k < jobs.size(); k++) begin
      string       what = $sformatf("job %0d on context %0d", jobs[k].job_id, jobs[k].context_idx);
      logic [31:0] irq_status;
      start = handshakes();
      push_job(k);
      wait_records(1, what);
      reg_read(IRQ_STATUS_OFFSET, irq_status);
      if (irq !== context_absent(k)) begin
        tb_error($sformatf("%s: irq_o %0b with IRQ_STATUS %0h and only ERROR enabled", what, irq, irq_status));
      end
      if (context_absent(k) && runs[$].irq_seen) begin
        $display("%s: irq_o rose %0d cycles after the push", what, runs[$].irq_cycle - runs[$].push_cycle);
      end
      check_next(1'b1);
      if (context_absent(k)) begin
        expect_handshakes(what, start, 0, 0, 0);
        check_bad_counters(what);
      end else begin
        expect_handshakes(what, start, plans[k].rd.size(), plans[k].wr.size(), plans[k].wr_beats);
      end
      repeat (2) @(posedge clk);
      if (irq !== 1'b0) tb_error({what, ": irq_o high after IRQ_STATUS was cleared"});
    end

    // Every job queued at once, then started together
    reg_write(CTRL_OFFSET, 32'h0);
    foreach (jobs[k]) push_job(k);
    reg_expect(STATUS_OFFSET, (jobs.size() << STATUS_JOBQ_COUNT_LSB) | STATUS_CMPQ_EMPTY_MASK |
               (jobs.size() == JobDepth ? STATUS_JOBQ_FULL_MASK : 32'h0), '1, "STATUS with every job queued");
    foreach (jobs[k]) begin
      if (!context_absent(k)) begin
        ar_want += plans[k].rd.size();
        aw_want += plans[k].wr.size();
        w_want += plans[k].wr_beats;
      end
    end
    start = handshakes();
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK | IRQ_ENABLE_ERROR_MASK);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    wait_records(jobs.size(), "every job queued");
    expect_handshakes("every job queued", start, ar_want, aw_want, w_want);
    for (int k = 0; k < jobs.size(); k++) check_next(k == jobs.size() - 1);
    if (context_absent(jobs.size() - 1)) check_bad_counters("the last job queued");

    foreach (jobs[k]) if (context_absent(k)) mark_regions(k, 1'b1);
  endtask

  // CAPS of this build, from its configuration
  function automatic logic [31:0] caps_value();
    logic [31:0] value = '0;
    value[CAPS_NUM_LANES_LSB+:CAPS_NUM_LANES_WIDTH] = CAPS_NUM_LANES_WIDTH'(Cfg.NumLanes);
    value[CAPS_TILE_LOG_LSB+:CAPS_TILE_LOG_WIDTH] = CAPS_TILE_LOG_WIDTH'(Cfg.TileLog);
    value[CAPS_MAX_LOG_LSB+:CAPS_MAX_LOG_WIDTH] = CAPS_MAX_LOG_WIDTH'(Cfg.MaxLog);
    value[CAPS_NUM_CONTEXTS_LSB+:CAPS_NUM_CONTEXTS_WIDTH] = CAPS_NUM_CONTEXTS_WIDTH'(Cfg.NumContexts);
    value[CAPS_JOB_DEPTH_LSB+:CAPS_JOB_DEPTH_WIDTH] = CAPS_JOB_DEPTH_WIDTH'(Cfg.JobDepth);
    value[CAPS_CMP_DEPTH_LSB+:CAPS_CMP_DEPTH_WIDTH] = CAPS_CMP_DEPTH_WIDTH'(Cfg.JobDepth);
    return value;
  endfunction

  function automatic int context_of(int i);
    string name = reg_name(i);
    if (name.len() < 5 || name.substr(0, 2) != "CTX" || name[4] != "_") return -1;
    return name[3] - "0";
  endfunction

  // Every mapped register at its reset value. The registers of contexts at or above
  // NumContexts are unmapped and left to probe_absent. The registers that are off count as
  // one error per pass, so that the test runs on to the later steps.
  task automatic check_reset_values(string what);
    /*verilator no_inline_task*/
    string       names = "";
    int unsigned wrong = 0;
    int unsigned checked = 0;
    int unsigned unmapped = 0;
    for (int i = 0; i < NUM_REGS; i++) begin
      logic [31:0] want = TestBuild ? REGS[i].reset_test : REGS[i].reset_shipped;
      logic [31:0] data;
      logic        err;
      if (context_of(i) >= int'(Cfg.NumContexts)) begin
        unmapped++;
        continue;
      end
      if (REGS[i].offset == CAPS_OFFSET) want = caps_value();
      host.read(REGS[i].offset, data, err);
      checked++;
      if (err !== 1'b0 || data !== want) begin
        if (wrong < 3) begin
          $display("%s: %s at %03h reads %08h with PSLVERR %0b, expected %08h without", what, reg_name(i),
                   REGS[i].offset, data, err, want);
        end
        names = {names, " ", reg_name(i)};
        wrong++;
      end
    end
    if (unmapped != 18 * (4 - Cfg.NumContexts) || checked + unmapped != NUM_REGS) begin
      tb_error($sformatf("%s: %0d registers of absent contexts in the table, expected %0d", what, unmapped,
                         18 * (4 - Cfg.NumContexts)));
    end
    if (wrong != 0) tb_error($sformatf("%s: %0d registers off their reset value or with PSLVERR:%s", what, wrong, names));
    else $display("%s: %0d mapped registers at their reset value", what, checked);
  endtask

  // Every word of an absent context answers like a hole: PSLVERR with data 0 on a read, and
  // PSLVERR on a write of all bytes and on a write of one byte
  task automatic probe_absent(offsets_t words[4], string what);
    /*verilator no_inline_task*/
    int unsigned checks = 0;
    int unsigned wrong = 0;
    for (int k = Cfg.NumContexts; k < 4; k++) begin
      foreach (words[k][i]) begin
        logic [11:0] addr = words[k][i];
        logic [31:0] data;
        logic        read_err;
        logic        write_err;
        logic        byte_err;
        host.read(addr, data, read_err);
        host.write(addr, pattern(k, addr), 4'hF, write_err);
        host.write(addr, 32'hFFFF_FFFF, 4'(1 << (i % 4)), byte_err);
        checks += 4;
        if (read_err !== 1'b1 || data !== 32'h0 || write_err !== 1'b1 || byte_err !== 1'b1) begin
          if (wrong == 0) begin
            $display("%s: context %0d word %03h reads %08h with PSLVERR %0b, writes with PSLVERR %0b and %0b", what, k,
                     addr, data, read_err, write_err, byte_err);
          end
          wrong++;
        end
      end
    end
    if (checks == 0) tb_error({what, ": no word of an absent context was probed"});
    else if (wrong != 0) tb_error($sformatf("%s: %0d words of absent contexts do not answer as holes", what, wrong));
    else $display("%s: %0d checks on the words of absent contexts, every one a hole", what, checks);
  endtask

  task automatic write_context_words(int k, offsets_t words);
    /*verilator no_inline_task*/
    int unsigned refused = 0;
    logic        err;
    foreach (words[i]) begin
      host.write(words[i], pattern(k, words[i]), 4'hF, err);
      refused += int'(err !== 1'b0);
    end
    if (refused != 0) tb_error($sformatf("%0d of the %0d registers of context %0d refused a write", refused, words.size(), k));
  endtask

  task automatic expect_context_words(int k, offsets_t words, string what);
    /*verilator no_inline_task*/
    int unsigned wrong = 0;
    logic [31:0] data;
    logic        err;
    foreach (words[i]) begin
      host.read(words[i], data, err);
      if (err !== 1'b0 || data !== pattern(k, words[i])) begin
        if (wrong == 0) begin
          $display("%s: register %03h reads %08h with PSLVERR %0b, expected %08h without", what, words[i], data, err,
                   pattern(k, words[i]));
        end
        wrong++;
      end
    end
    if (wrong != 0) tb_error($sformatf("%s: %0d of %0d registers do not read back their write", what, wrong, words.size()));
  endtask

  function automatic offsets_t context_registers(int k);
    offsets_t offsets;
    for (int i = 0; i < NUM_REGS; i++) if (context_of(i) == k) offsets.push_back(REGS[i].offset);
    return offsets;
  endfunction

  function automatic logic [31:0] pattern(int k, logic [11:0] offset);
    return 32'hC0DE_0000 | (32'(k) << 12) | 32'(offset);
  endfunction

  // A present context that no job names takes a write of its own value
  task automatic open_write(int k, string what);
    /*verilator no_inline_task*/
    logic err;
    host.write(ctx_offset(k) + 12'h20, contexts[k].ninv[31:0], 4'hF, err);
    if (err !== 1'b0) tb_error($sformatf("context %0d, which no job names, refused a write %s", k, what));
  endtask

  task automatic wait_started(run_t r, int k);
    /*verilator no_inline_task*/
    int unsigned waited = 0;
    while (!r.started && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!r.started) tb_error($sformatf("job %0d made no read in %0d cycles", jobs[k].job_id, waited));
  endtask

  task automatic flow_context_regs();
    /*verilator no_inline_task*/
    ntt_access                           access = new(host);
    ksv_ntt_reg_sweep_pkg::ksv_reg_sweep sweep = new(access, TestBuild);
    offsets_t                            words[4];
    logic [31:0]                         data;
    logic                                err;
    logic [11:0]                         mod2 = ctx_offset(2);
    logic [11:0]                         mod3 = ctx_offset(3);
    int                                  absent = 0;

    foreach (jobs[k]) absent += int'(context_absent(k));
    if (Cfg.NumContexts != 2 || jobs.size() < 4 || !context_absent(0) || !context_absent(1) ||
        jobs[0].context_idx != 2 || jobs[1].context_idx != 3 || absent != 2) begin
      tb_error("the case needs a build of two contexts, and jobs on contexts 2 and 3 first, then jobs on present contexts");
      return;
    end
    if ((caps_value() & ~CAPS_NUM_CONTEXTS_MASK) !=
        ((TestBuild ? CAPS_RESET_TEST : CAPS_RESET_SHIPPED) & ~CAPS_NUM_CONTEXTS_MASK)) begin
      tb_error($sformatf("CAPS of the configuration %08h differs from the register table beyond NUM_CONTEXTS",
                         caps_value()));
    end
    for (int k = 0; k < 4; k++) begin
      words[k] = context_registers(k);
      if (words[k].size() != 18) tb_error($sformatf("the table has %0d registers of context %0d", words[k].size(), k));
    end

    // reset values, holes of the table and of the absent contexts, reset values again
    check_reset_values("after reset");
    sweep.probe_holes(1'b1);
    if (sweep.checks == 0) tb_error("the hole probe made no check");
    if (sweep.errors != 0) tb_error($sformatf("hole probe: %0d errors", sweep.errors));
    probe_absent(words, "after reset");
    check_reset_values("after the hole probe");
    reg_read(CAPS_OFFSET, data);
    $display("CAPS %08h, NUM_CONTEXTS %0d", data, field(data, CAPS_NUM_CONTEXTS_LSB, CAPS_NUM_CONTEXTS_WIDTH));
    if (field(data, CAPS_NUM_CONTEXTS_LSB, CAPS_NUM_CONTEXTS_WIDTH) != Cfg.NumContexts) begin
      tb_error($sformatf("CAPS.NUM_CONTEXTS %0d in a build of %0d", field(data, CAPS_NUM_CONTEXTS_LSB,
                         CAPS_NUM_CONTEXTS_WIDTH), Cfg.NumContexts));
    end

    // Every word of the four contexts gets a value of its own, so a write to an absent context
    // that lands on a present one shows
    for (int k = 0; k < 2; k++) write_context_words(k, words[k]);
    for (int k = 2; k < 4; k++) begin
      int unsigned taken = 0;
      foreach (words[k][i]) begin
        host.write(words[k][i], pattern(k, words[k][i]), 4'hF, err);
        taken += int'(err !== 1'b1);
      end
      if (taken != 0) tb_error($sformatf("%0d of the %0d words of absent context %0d took a write without PSLVERR", taken,
                                         words[k].size(), k));
    end
    host.write(mod3 + 12'h4, 32'hFFFF_FFFF, 4'b0100, err);
    if (err !== 1'b1) tb_error("a write of byte 2 to absent context 3 gave no PSLVERR");
    for (int k = 0; k < 2; k++) expect_context_words(k, words[k], $sformatf("context %0d after writes to contexts 2 and 3", k));
    probe_absent(words, "after writes to every context");

    // A queued job names its context even when the context is out of range, and no other
    write_contexts();
    push_job(0);
    reg_expect(STATUS_OFFSET, (1 << STATUS_JOBQ_COUNT_LSB) | STATUS_CMPQ_EMPTY_MASK, '1,
               "STATUS with a job on context 2 queued");
    reg_expect(JOB_CFG_OFFSET, job_cfg(jobs[0]), '1, "JOB_CFG after pushing a job on context 2");
    reg_write(mod2, 32'h1, 1'b1);
    reg_write(mod2 + 12'h44, 32'h1, 1'b1);
    reg_read(mod2, data, 1'b1);
    if (data !== 32'h0) tb_error($sformatf("absent context 2 reads %08h with its job queued", data));
    open_write(0, "with a job on context 2 queued");
    open_write(1, "with a job on context 2 queued");
    push_job(1);
    reg_expect(JOB_CFG_OFFSET, job_cfg(jobs[1]), '1, "JOB_CFG after pushing a job on context 3");
    reg_write(mod3, 32'h1, 1'b1);
    open_write(0, "with jobs on contexts 2 and 3 queued");
    open_write(1, "with jobs on contexts 2 and 3 queued");
    probe_absent(words, "with jobs on contexts 2 and 3 queued");
    reg_expect(STATUS_OFFSET, (2 << STATUS_JOBQ_COUNT_LSB) | STATUS_CMPQ_EMPTY_MASK, '1,
               "STATUS with jobs on contexts 2 and 3 queued");

    // both end BAD_DESCRIPTOR, and contexts 2 and 3 stay unmapped
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK | IRQ_ENABLE_ERROR_MASK);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    wait_records(2, "the jobs on contexts 2 and 3");
    check_next(1'b0);
    check_next(1'b1);
    check_bad_counters("the job on context 3");
    probe_absent(words, "after the records of the jobs on contexts 2 and 3");
    for (int k = 0; k < 2; k++) begin
      reg_expect(ctx_offset(k) + 12'h20, contexts[k].ninv[31:0], '1,
                 $sformatf("context %0d after the records of the jobs on contexts 2 and 3", k));
    end

    // FLUSH of a queued job on context 2
    reg_write(CTRL_OFFSET, 32'h0);
    push_job(0);
    open_write(0, "with a job on context 2 held by ENABLE");
    reg_write(CTRL_OFFSET, CTRL_FLUSH_MASK);
    flush_queued(-1);
    cur_run = runs.size();
    reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, "STATUS after FLUSH");
    open_write(0, "after FLUSH");
    open_write(1, "after FLUSH");

    // While a job runs on context c, c + 2 stays unmapped and c keeps its value
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    for (int k = 2; k < jobs.size(); k++) begin
      int unsigned c = jobs[k].context_idx;
      string       what = $sformatf("job %0d on context %0d", jobs[k].job_id, c);
      push_job(k);
      wait_started(runs[$], k);
      reg_write(ctx_offset(c) + 12'h20, 32'h0, 1'b1);
      host.write(ctx_offset(c + 2) + 12'h20, 32'h5A5A_0000 | 32'(k), 4'hF, err);
      if (err !== 1'b1) tb_error({what, ": a write to absent context ", $sformatf("%0d", c + 2), " gave no PSLVERR"});
      reg_expect(ctx_offset(c) + 12'h20, contexts[c].ninv[31:0], '1, {what, ": its context after the refused writes"});
      open_write(1 - c, {"beside ", what});
      wait_records(1, what);
      check_next(1'b1);
    end
    reg_read(CMP_INFO_OFFSET, data);
    if (data[CMP_INFO_VALID_LSB]) tb_error("CMP_INFO.VALID high with an empty completion queue");
  endtask

  // START AND RECORD CYCLES
  // A job pushed with setup P to an idle engine with an empty queue leaves the queue in P + 1
  // and starts in P + 3. A bad descriptor writes its record in P + 5, so IRQ_STATUS shows it
  // from P + 6 and irq_o from P + 7. A read returns the state of its setup cycle, so STATUS
  // shows BUSY from P + 2 through the record cycle.
  // A write with setup W, then a read with setup W + offset. One APB host reaches W + 2 with
  // the two back to back, and every offset from 3 on.
  task automatic write_then_read(logic [11:0] waddr, logic [31:0] wdata, int offset, logic [11:0] raddr,
                                 output logic [31:0] data, output longint unsigned setup);
    /*verilator no_inline_task*/
    ksv_tb_apb_pkg::apb_op_t write_op = '{addr: waddr, write: 1'b1, wdata: wdata, strb: 4'hF, rdata: '0, err: 1'b0};
    ksv_tb_apb_pkg::apb_op_t read_op = '{addr: raddr, write: 1'b0, wdata: '0, strb: 4'h0, rdata: '0, err: 1'b0};
    if (offset == 2) begin
      host.batch.delete();
      host.batch.push_back(write_op);
      host.batch.push_back(read_op);
      host.run_batch();
      foreach (host.batch[i]) if (host.batch[i].err !== 1'b0) tb_error($sformatf("PSLVERR at %03h", host.batch[i].addr));
      data = host.batch[1].rdata;
      setup = host.last_access_cycle - 3;
    end else begin
      reg_write(waddr, wdata);
      setup = host.last_access_cycle - 1;
      while (ksv_tb_pkg::cycle + 2 < setup + longint'(offset)) @(posedge clk);
      reg_read(raddr, data);
    end
    if (host.last_access_cycle != setup + longint'(offset) + 1) begin
      tb_error($sformatf("read meant for W+%0d had its setup at W+%0d", offset, host.last_access_cycle - 1 - setup));
    end
  endtask

  task automatic push_and_read(int k, int offset, logic [11:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    run_t            r = new(k);
    longint unsigned setup;
    write_desc(jobs[k]);
    runs.push_back(r);
    write_then_read(JOB_PUSH_OFFSET, 32'h1, offset, addr, data, setup);
    r.push_cycle = push_setup;
    if (setup != push_setup) tb_error($sformatf("JOB_PUSH setup in cycle %0d, the monitor saw %0d", setup, push_setup));
  endtask

  // Two bad descriptors queued, then ENABLE set with setup E. The first leaves in E + 1, starts
  // in E + 3 and writes its record in E + 5, and the second leaves in E + 6, the cycle after.
  function automatic logic [31:0] status_after_enable(int offset);
    int unsigned jobq = offset <= 6 ? 1 : 0;
    int unsigned cmpq = offset >= 11 ? 2 : offset >= 6 ? 1 : 0;
    bit          busy = offset >= 2 && offset <= 5 || offset >= 7 && offset <= 10;
    return 32'(busy) | (jobq << STATUS_JOBQ_COUNT_LSB) | (jobq == 0 ? STATUS_JOBQ_EMPTY_MASK : 0) |
        (cmpq << STATUS_CMPQ_COUNT_LSB) | (cmpq == 0 ? STATUS_CMPQ_EMPTY_MASK : 0);
  endfunction

  function automatic logic [31:0] status_after_push(bit bad, int offset);
    if (!bad || offset <= 5) return STATUS_BUSY_MASK | STATUS_JOBQ_EMPTY_MASK | STATUS_CMPQ_EMPTY_MASK;
    return (1 << STATUS_CMPQ_COUNT_LSB) | STATUS_JOBQ_EMPTY_MASK;
  endfunction

  task automatic flow_start_timing();
    /*verilator no_inline_task*/
    start_engine();
    if (!plans[0].bad_desc || !plans[1].bad_desc) begin
      tb_error("the case needs two bad descriptors first");
      return;
    end
    foreach (jobs[k]) begin
      run_t  r;
      bit    bad = plans[k].bad_desc;
      string what = $sformatf("job %0d (%s)", jobs[k].job_id, bad ? string'("bad descriptor") : string'("runs"));
      push_job(k);
      r = runs[$];
      wait_records(1, what);
      check_next(1'b1);
      if (!r.irq_seen) begin
        tb_error({what, ": irq_o did not rise"});
        continue;
      end
      if (bad) begin
        expect_count(what, "CYCLES", last_counters.cycles, 3);
        if (r.irq_cycle != r.push_cycle + 7) begin
          tb_error($sformatf("%s: irq_o rose at %s, expected P+7", what, offset_text(int'(r.irq_cycle - r.push_cycle))));
        end else $display("%s: irq_o rose at P+7", what);
      end else begin
        // irq_o rises two cycles after the record cycle, which is CYCLES - 1 after the start
        int start = int'(longint'(r.irq_cycle) - 1 - longint'(last_counters.cycles) - longint'(r.push_cycle));
        if (start != 3) tb_error($sformatf("%s: PERF_CYCLES %0d and irq_o at %s give the start at %s, expected P+3", what,
                                           last_counters.cycles, offset_text(int'(r.irq_cycle - r.push_cycle)),
                                           offset_text(start)));
        else $display("%s: started at P+3", what);
      end

      // STATUS and IRQ_STATUS on the cycles after the push
      for (int offset = 2; offset <= (bad ? 8 : 6); offset++) begin
        logic [31:0] data;
        logic [31:0] want = status_after_push(bad, offset);
        push_and_read(k, offset, STATUS_OFFSET, data);
        if (data !== want) tb_error($sformatf("%s: STATUS read at %s is %08h, expected %08h", what, offset_text(offset), data, want));
        wait_records(1, what);
        check_next(1'b1);
        if (bad) begin
          push_and_read(k, offset, IRQ_STATUS_OFFSET, data);
          want = offset <= 5 ? 32'h0 : IRQ_STATUS_DONE_MASK | IRQ_STATUS_ERROR_MASK;
          if (data !== want) begin
            tb_error($sformatf("%s: IRQ_STATUS read at %s is %08h, expected %08h", what, offset_text(offset), data, want));
          end
          wait_records(1, what);
          check_next(1'b1);
        end
      end
    end

    // the next job leaves the queue in the cycle after the record
    for (int offset = 2; offset <= 12; offset++) begin
      logic [31:0]     data;
      longint unsigned setup;
      reg_write(CTRL_OFFSET, 32'h0);
      push_job(0);
      push_job(1);
      write_then_read(CTRL_OFFSET, CTRL_ENABLE_MASK, offset, STATUS_OFFSET, data, setup);
      if (data !== status_after_enable(offset)) begin
        tb_error($sformatf("two bad descriptors: STATUS read at E+%0d is %08h, expected %08h", offset, data,
                           status_after_enable(offset)));
      end
      wait_records(2, "two bad descriptors");
      check_next(1'b0);
      check_next(1'b1);
    end
    $display("STATUS checked after the push of a job to an idle engine and after ENABLE with two jobs queued");
  endtask

  // IRQ_ENABLE AGAINST PENDING CAUSES
  // irq_o follows IRQ_ENABLE one cycle late, so a write that disables the last enabled cause
  // drops it, and one that enables a pending cause raises it, in the second cycle after the
  // write's setup
  longint unsigned irq_high_from;

  always @(posedge clk) if (irq_watch && irq && irq_high_from == 0) irq_high_from = ksv_tb_pkg::cycle;

  task automatic flow_irq_enable();
    /*verilator no_inline_task*/
    longint unsigned setup;
    start_engine();
    push_job(0);
    wait_records(1, "the bad descriptor");
    reg_expect(IRQ_STATUS_OFFSET, IRQ_STATUS_DONE_MASK | IRQ_STATUS_ERROR_MASK, '1, "IRQ_STATUS after the record");
    if (irq !== 1'b1) tb_error("irq_o low with both causes pending and enabled");

    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_ERROR_MASK);
    repeat (3) @(posedge clk);
    if (irq !== 1'b1) tb_error("irq_o low with ERROR pending and enabled");

    irq_low_from = 0;
    irq_watch = 1'b1;
    @(posedge clk);
    setup = ksv_tb_pkg::cycle + 2;
    reg_write(IRQ_ENABLE_OFFSET, 32'h0);
    repeat (4) @(posedge clk);
    irq_watch = 1'b0;
    if (irq_low_from == 0) tb_error("irq_o stayed high after IRQ_ENABLE was cleared");
    else if (irq_low_from != setup + 2) begin
      tb_error($sformatf("irq_o fell %0d cycles after the setup of the IRQ_ENABLE write, expected 2", irq_low_from - setup));
    end else $display("irq_o fell in the second cycle after the setup of the IRQ_ENABLE write");

    irq_high_from = 0;
    irq_watch = 1'b1;
    @(posedge clk);
    setup = ksv_tb_pkg::cycle + 2;
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK);
    repeat (4) @(posedge clk);
    irq_watch = 1'b0;
    if (irq_high_from == 0) tb_error("irq_o stayed low after DONE was enabled with DONE pending");
    else if (irq_high_from != setup + 2) begin
      tb_error($sformatf("irq_o rose %0d cycles after the setup of the IRQ_ENABLE write, expected 2", irq_high_from - setup));
    end else $display("irq_o rose in the second cycle after the setup of the IRQ_ENABLE write");

    // disabling one of two pending causes leaves irq_o high
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK | IRQ_ENABLE_ERROR_MASK);
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK);
    repeat (3) @(posedge clk);
    if (irq !== 1'b1) tb_error("irq_o low with DONE pending and enabled");
    irq_pending = IRQ_STATUS_DONE_MASK | IRQ_STATUS_ERROR_MASK;
    check_next(1'b1);
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) tb_error("irq_o high after IRQ_STATUS was cleared");
  endtask

  // ACCESS RULES OF EVERY REGISTER
  // Every RW register takes a full write and a write of each byte alone, reads back only its
  // fields, ignores a write without strobes and ignores PADDR[1:0] and PPROT. RO registers
  // refuse writes of any strobes. Writes without strobes push, pop, clear and refuse nothing.
  task automatic read_check(logic [11:0] addr, logic [31:0] want, string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    logic        err;
    host.read(addr, data, err);
    if (err !== 1'b0 || data !== want) tb_error($sformatf("%s: %03h reads %08h with PSLVERR %0b, expected %08h without", what, addr, data, err, want));
  endtask

  task automatic write_check(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, bit expect_err, string what);
    /*verilator no_inline_task*/
    logic err;
    host.write(addr, data, strb, err);
    if (err !== expect_err) tb_error($sformatf("%s: write %03h = %08h with strobes %04b gave PSLVERR %0b, expected %0b", what, addr, data, strb, err, expect_err));
  endtask

  function automatic logic [11:0] any_byte(logic [11:0] offset);
    return offset | 12'($urandom_range(3));
  endfunction

  task automatic check_staging(job_t d, string what);
    /*verilator no_inline_task*/
    logic [11:0] words[10] = '{SRC_LO_OFFSET, SRC_HI_OFFSET, DST_LO_OFFSET, DST_HI_OFFSET, SCR_LO_OFFSET, SCR_HI_OFFSET,
                               STRIDE_LO_OFFSET, STRIDE_HI_OFFSET, JOB_CFG_OFFSET, NUM_VECTORS_OFFSET};
    logic [31:0] values[10] = '{d.src[31:0], d.src[63:32], d.dst[31:0], d.dst[63:32], d.scratch[31:0], d.scratch[63:32],
                                d.stride[31:0], d.stride[63:32], job_cfg(d), 32'(d.num_vectors)};
    value_t      elems[5] = '{d.root, d.pre_mul, d.pre_ratio, d.post_mul, d.post_ratio};
    logic [11:0] bases[5] = '{ROOT_0_OFFSET, PRE_MUL_0_OFFSET, PRE_RATIO_0_OFFSET, POST_MUL_0_OFFSET, POST_RATIO_0_OFFSET};
    for (int i = 0; i < 10; i++) read_check(words[i], values[i], {"staging register ", what});
    for (int e = 0; e < 5; e++) begin
      for (int w = 0; w < 8; w++) read_check(bases[e] + 12'(4 * w), elems[e][32*w+:32], {"staging element ", what});
    end
  endtask

  task automatic flow_reg_access();
    /*verilator no_inline_task*/
    int unsigned rw = 0;
    int unsigned ro = 0;
    int unsigned errors_before = ksv_tb_pkg::errors;
    logic [31:0] data;
    run_t        r;
    for (int i = 0; i < NUM_REGS; i++) begin
      reg_info_t   info = REGS[i];
      string       name = reg_name(i);
      logic [31:0] want;
      logic [31:0] value;
      if (context_of(i) >= int'(Cfg.NumContexts)) continue;
      host.pprot = 3'($urandom());
      if (info.access == AccessRO) begin
        reg_read(info.offset, want);
        write_check(any_byte(info.offset), ~want, 4'hF, 1'b1, name);
        write_check(any_byte(info.offset), ~want, 4'h0, 1'b1, name);
        read_check(any_byte(info.offset), want, {name, " after refused writes"});
        ro++;
      end
      if (info.access != AccessRW || info.offset == CTRL_OFFSET) continue;
      value = $urandom();
      write_check(any_byte(info.offset), value, 4'hF, 1'b0, name);
      want = value & info.field_mask;
      read_check(any_byte(info.offset), want, {name, " after a full write"});
      for (int b = 0; b < 4; b++) begin
        logic [31:0] lane = 32'hFF << (8 * b);
        value = $urandom();
        write_check(any_byte(info.offset), value, 4'(1 << b), 1'b0, name);
        want = ((want & ~lane) | (value & lane)) & info.field_mask;
        read_check(any_byte(info.offset), want, $sformatf("%s after a write of byte %0d", name, b));
      end
      write_check(any_byte(info.offset), ~want, 4'h0, 1'b0, name);
      read_check(info.offset, want, {name, " after a write without strobes"});
      write_check(info.offset, TestBuild ? info.reset_test : info.reset_shipped, 4'hF, 1'b0, name);
      rw++;
    end
    host.pprot = 3'b000;
    $display("access rules of %0d RW and %0d RO registers checked", rw, ro);
    if (rw == 0 || ro == 0) tb_error("no RW or no RO register in the table");

    // CTRL: ABORT, FLUSH and ABORT_JOB read 0, and ENABLE lies in byte 0
    write_check(CTRL_OFFSET, 32'hFFFF_FFFB, 4'hF, 1'b0, "CTRL");
    read_check(CTRL_OFFSET, CTRL_ENABLE_MASK, "CTRL after an idle abort");
    write_check(CTRL_OFFSET, 32'hFFFF_FFF8, 4'b1110, 1'b0, "CTRL");
    read_check(CTRL_OFFSET, CTRL_ENABLE_MASK, "CTRL after a write without byte 0");
    write_check(CTRL_OFFSET, CTRL_FLUSH_MASK, 4'h1, 1'b0, "CTRL");
    read_check(CTRL_OFFSET, 32'h0, "CTRL after a FLUSH");
    reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, "STATUS after the CTRL writes");

    // JOB_PUSH and CMP_POP without strobes, then with one strobe
    start_engine();
    write_desc(jobs[0]);
    write_check(JOB_PUSH_OFFSET, 32'h1, 4'h0, 1'b0, "JOB_PUSH without strobes");
    write_check(CMP_POP_OFFSET, 32'h1, 4'h0, 1'b0, "CMP_POP without strobes on an empty queue");
    repeat (50) @(posedge clk);
    reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, "STATUS after a JOB_PUSH without strobes");
    r = new(0);
    runs.push_back(r);
    write_check(JOB_PUSH_OFFSET, 32'h0, 4'b0100, 1'b0, "JOB_PUSH with byte 2 only");
    r.push_cycle = push_setup;
    check_staging(jobs[0], "after the push");
    wait_records(1, "the job pushed with byte 2 only");
    write_check(CMP_POP_OFFSET, 32'h1, 4'h0, 1'b0, "CMP_POP without strobes");
    reg_expect(STATUS_OFFSET, (1 << STATUS_CMPQ_COUNT_LSB) | STATUS_JOBQ_EMPTY_MASK, '1, "STATUS after a CMP_POP without strobes");

    // IRQ_STATUS clears only bits written as 1 with byte 0
    write_check(IRQ_STATUS_OFFSET, 32'h0, 4'hF, 1'b0, "IRQ_STATUS");
    write_check(IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, 4'b1110, 1'b0, "IRQ_STATUS");
    write_check(IRQ_STATUS_OFFSET, 32'hFFFF_FFFC, 4'hF, 1'b0, "IRQ_STATUS");
    read_check(IRQ_STATUS_OFFSET, IRQ_STATUS_DONE_MASK | IRQ_STATUS_ERROR_MASK, "IRQ_STATUS after writes that clear nothing");
    check_next(1'b1);
    next_pop = runs.size();

    // A named context refuses a write with strobes but not one without
    reg_write(CTRL_OFFSET, 32'h0);
    push_job(0);
    data = contexts[jobs[0].context_idx].ninv[31:0];
    write_check(ctx_offset(jobs[0].context_idx) + 12'h20, ~data, 4'h0, 1'b0, "named context without strobes");
    write_check(ctx_offset(jobs[0].context_idx) + 12'h20, ~data, 4'b0010, 1'b1, "named context with byte 1");
    read_check(ctx_offset(jobs[0].context_idx) + 12'h20, data, "named context after its writes");

    // a write without strobes to a full job queue is no refused push
    for (int i = 1; i < JobDepth; i++) push_job(0);
    write_check(JOB_PUSH_OFFSET, 32'h1, 4'h0, 1'b0, "JOB_PUSH without strobes to a full queue");
    reg_expect(STATUS_OFFSET, (JobDepth << STATUS_JOBQ_COUNT_LSB) | STATUS_JOBQ_FULL_MASK | STATUS_CMPQ_EMPTY_MASK, '1,
               "STATUS after a JOB_PUSH without strobes to a full queue");
    reg_write(CTRL_OFFSET, CTRL_FLUSH_MASK);
    flush_queued(-1);
    cur_run = runs.size();
    reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, "STATUS at the end");

    // A job runs after the random writes
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    for (int k = 1; k < jobs.size(); k++) run_one(k);
    if (ksv_tb_pkg::errors == errors_before) $display("every access rule held");
  endtask

  // CTRL BITS IN ONE WRITE
  // An abort needs ABORT in byte 0 and takes the bytes of ABORT_JOB without strobes as 0. One
  // write can abort the running job and flush the queue, or abort it and clear ENABLE, and an
  // abort never reaches a queued job of the same id.
  task automatic wait_run(run_t r, string what);
    /*verilator no_inline_task*/
    int unsigned waited = 0;
    while (!r.started && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!r.started) tb_error({what, ": the job made no read"});
  endtask

  task automatic flow_ctrl_bits();
    /*verilator no_inline_task*/
    run_t        first;
    int          index;
    logic [15:0] id;
    logic        err;
    if (jobs.size() != 6 || jobs[0].job_id < 256 || jobs[3].job_id >= 256 || jobs[3].job_id == 0 ||
        jobs[4].job_id != jobs[3].job_id) begin
      tb_error("the case needs six jobs, job 0 with an id of 256 or more, and jobs 3 and 4 sharing an id below 256");
      return;
    end
    start_engine();
    push_job(0);
    first = runs[$];
    index = runs.size() - 1;
    wait_run(first, "job 0");
    push_job(1);
    push_job(2);
    reg_expect(STATUS_OFFSET, STATUS_BUSY_MASK | (2 << STATUS_JOBQ_COUNT_LSB) | STATUS_CMPQ_EMPTY_MASK, '1,
               "STATUS with a job running and two queued");

    // writes that name the job and do not abort it
    id = 16'(jobs[0].job_id);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | (32'(id) << CTRL_ABORT_JOB_LSB));
    host.write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_ABORT_MASK | (32'(id) << CTRL_ABORT_JOB_LSB), 4'b1100, err);
    if (err !== 1'b0) tb_error("PSLVERR on a CTRL write without byte 0");
    host.write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_ABORT_MASK | (32'(id) << CTRL_ABORT_JOB_LSB), 4'b0011, err);
    if (err !== 1'b0) tb_error("PSLVERR on a CTRL write without bytes 2 and 3");
    reg_expect(CTRL_OFFSET, CTRL_ENABLE_MASK, '1, "CTRL after the writes that do not abort");
    if (first.abort_set) tb_error("the testbench took a write without a named job for an abort");

    // An aborted job raises no AR from the third cycle after its abort cycle, so more reads show
    // that none of these writes aborted it
    begin
      int unsigned     reads = first.rd_next;
      longint unsigned since = ksv_tb_pkg::cycle;
      while (first.rd_next < reads + 4 && ksv_tb_pkg::cycle < since + 20000 && !first.ended) @(posedge clk);
      if (first.rd_next < reads + 4) tb_error("job 0 made no further reads after the CTRL writes that must not abort it");
      else $display("job 0 kept reading after the CTRL writes that do not abort it");
    end

    // abort and flush in one write, with ENABLE cleared
    reg_write(CTRL_OFFSET, CTRL_ABORT_MASK | CTRL_FLUSH_MASK | (32'(id) << CTRL_ABORT_JOB_LSB));
    if (!first.abort_set) tb_error("the abort of job 0 was not seen while it ran");
    flush_queued(index);
    wait_records(1, "job 0 aborted beside a FLUSH");
    check_next(1'b1);
    next_pop = runs.size();
    cur_run = runs.size();
    repeat (2000) @(posedge clk);
    reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, "STATUS after the abort and FLUSH");
    reg_expect(CTRL_OFFSET, 32'h0, '1, "CTRL after the abort and FLUSH");
    if (runs[index+1].started || runs[index+2].started) tb_error("a flushed job started");
    begin
      counters_t c;
      read_counters(c);
      if (c != last_counters) tb_error("the counters of the aborted job changed after its record with no job started");
    end

    // abort with ENABLE cleared in the same write, and ABORT_JOB bits without strobes as 0
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    push_job(3);
    first = runs[$];
    index = runs.size() - 1;
    wait_run(first, "job 3");
    push_job(4);
    id = 16'(jobs[3].job_id);
    host.write(CTRL_OFFSET, 32'hFF00_0000 | CTRL_ABORT_MASK | (32'(id) << CTRL_ABORT_JOB_LSB), 4'b0101, err);
    if (err !== 1'b0) tb_error("PSLVERR on the abort of job 3");
    if (!first.abort_set) tb_error("the abort of job 3 was not seen while it ran");
    wait_records(1, "job 3 aborted with ENABLE cleared");
    check_next(1'b1);
    repeat (2000) @(posedge clk);
    reg_expect(STATUS_OFFSET, (1 << STATUS_JOBQ_COUNT_LSB) | STATUS_CMPQ_EMPTY_MASK, '1,
               "STATUS with job 4 held after the abort cleared ENABLE");
    if (runs[index+1].started) tb_error("job 4 started with ENABLE cleared");
    reg_write(ctx_offset(jobs[4].context_idx) + 12'h20, 32'h0, 1'b1);
    reg_expect(ctx_offset(jobs[4].context_idx) + 12'h20, contexts[jobs[4].context_idx].ninv[31:0], '1,
               "context of job 4 held in the queue");

    // job 4 shares the id of job 3 and runs to OK
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    wait_records(1, "job 4");
    check_next(1'b1);
    run_one(5);
  endtask

  // ENABLE CLEARED AGAINST A JOB START
  // As flow_flush_start, with a write that clears ENABLE. A job that leaves the queue in the
  // setup cycle of the write or earlier runs, and the jobs still queued run once ENABLE is set
  // again.
  task automatic flow_disable_start();
    /*verilator no_inline_task*/
    int from = knob("meet_from", -3);
    int to = knob("meet_to", 2);
    int leave;
    meet = "flush";
    meet_reference(3);
    meet_status(from, to, 3);
    meet_step(from, to, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH, 2, 1, "job 1 leaves the queue", leave);
    for (int offset = from; offset <= to; offset++) begin
      int          base;
      bit          started = offset >= leave;
      int unsigned held = started ? 1 : 2;
      int unsigned records = started ? 2 : 1;
      start_meet(base);
      wait_meet(base, offset, "ENABLE clear");
      reg_write(CTRL_OFFSET, 32'h0);
      check_placed(base, offset, "ENABLE clear");
      wait_records(records, $sformatf("jobs run after the ENABLE clear at offset %0d", offset));
      repeat (2000) @(posedge clk);
      reg_expect(STATUS_OFFSET, (records << STATUS_CMPQ_COUNT_LSB) | (held << STATUS_JOBQ_COUNT_LSB), '1,
                 $sformatf("STATUS after the ENABLE clear at offset %0d", offset));
      if (runs[base+1].started != started) begin
        tb_error($sformatf("ENABLE clear at offset %0d: job 1 %s", offset, started ? string'("did not run") : string'("ran")));
      end
      if (runs[base+2].started) tb_error($sformatf("ENABLE clear at offset %0d: job 2 ran", offset));
      for (int unsigned i = 0; i < records; i++) check_next(i == records - 1);
      reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
      finish_meet(held, $sformatf("jobs held by the ENABLE clear at offset %0d", offset));
      reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, $sformatf("STATUS at the end of offset %0d", offset));
      $display("ENABLE clear at offset %0d: job 1 %s", offset, started ? string'("ran first") : string'("was held"));
    end
  endtask

  // RESET WITH FULL STATE
  // Reset while a job runs with jobs queued behind it, records waiting and both causes pending,
  // then jobs queued from the reset pointers
  task automatic flow_reset_queues();
    /*verilator no_inline_task*/
    run_t        r;
    int unsigned waited = 0;
    if (jobs.size() < 5 || !plans[0].bad_desc || !plans[1].bad_desc || plans[2].bad_desc) begin
      tb_error("the case needs two bad descriptors, then a job that runs, then more jobs");
      return;
    end
    start_engine();
    push_job(0);
    push_job(1);
    wait_records(2, "the bad descriptors");
    push_job(2);
    r = runs[$];
    while (!(r.started && u_mem.reads.size() != 0 && u_mem.writes.size() != 0) && waited < 50000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 50000) tb_error("job 2 never had reads and writes in flight together");
    push_job(3);
    push_job(4);
    reg_expect(STATUS_OFFSET, STATUS_BUSY_MASK | (2 << STATUS_JOBQ_COUNT_LSB) | (2 << STATUS_CMPQ_COUNT_LSB), '1,
               "STATUS before the reset");
    reg_expect(IRQ_STATUS_OFFSET, IRQ_STATUS_DONE_MASK | IRQ_STATUS_ERROR_MASK, '1, "IRQ_STATUS before the reset");
    if (irq !== 1'b1) tb_error("irq_o low before the reset with both causes pending and enabled");
    $display("reset in cycle %0d with %0d reads and %0d writes in flight", ksv_tb_pkg::cycle, u_mem.reads.size(),
             u_mem.writes.size());
    reset_watch = 1'b1;
    reset_dut(3, 1'b1);
    reset_watch = 1'b0;
    begin
      ntt_access                           access = new(host);
      ksv_ntt_reg_sweep_pkg::ksv_reg_sweep sweep = new(access, TestBuild);
      sweep.check_resets();
      if (sweep.errors != 0) tb_error($sformatf("%0d registers off their reset value after the reset", sweep.errors));
    end
    if (irq !== 1'b0) tb_error("irq_o high after reset");
    start_engine();
    for (int k = 2; k < jobs.size(); k++) push_job(k);
    wait_records(jobs.size() - 2, "jobs queued after the reset");
    for (int k = 2; k < jobs.size(); k++) check_next(k == jobs.size() - 1);
    reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, "STATUS at the end");
  endtask

  // A JOB WAITING FOR RECORD ROOM
  // A job held by a full completion queue has not left the job queue, so ENABLE holds it after
  // room is made and FLUSH removes it
  task automatic fill_records(string what);
    /*verilator no_inline_task*/
    for (int i = 0; i < JobDepth; i++) push_job(0);
    wait_records(JobDepth, what);
    push_job(1);
    repeat (50) @(posedge clk);
    reg_expect(STATUS_OFFSET, (1 << STATUS_JOBQ_COUNT_LSB) | (JobDepth << STATUS_CMPQ_COUNT_LSB) | STATUS_CMPQ_FULL_MASK,
               '1, {"STATUS with a job waiting for record room, ", what});
  endtask

  task automatic flow_flush_waiting();
    /*verilator no_inline_task*/
    int waiting;
    if (jobs.size() != 3 || !plans[0].bad_desc || plans[1].bad_desc || plans[2].bad_desc) begin
      tb_error("the case needs a bad descriptor and two jobs that run");
      return;
    end
    start_engine();

    // ENABLE cleared while the job waits, then room made
    fill_records("before ENABLE is cleared");
    waiting = runs.size() - 1;
    reg_write(CTRL_OFFSET, 32'h0);
    for (int i = 0; i < JobDepth; i++) check_next(1'b0);
    repeat (2000) @(posedge clk);
    if (runs[waiting].started) tb_error("the waiting job started with ENABLE cleared");
    reg_expect(STATUS_OFFSET, (1 << STATUS_JOBQ_COUNT_LSB) | STATUS_CMPQ_EMPTY_MASK, '1,
               "STATUS with the waiting job held by ENABLE");
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    wait_records(1, "the job held by ENABLE");
    check_next(1'b1);

    // FLUSH while the job waits
    fill_records("before the FLUSH");
    waiting = runs.size() - 1;
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_FLUSH_MASK);
    runs[waiting].ended = 1'b1;
    reg_expect(STATUS_OFFSET, (JobDepth << STATUS_CMPQ_COUNT_LSB) | STATUS_CMPQ_FULL_MASK | STATUS_JOBQ_EMPTY_MASK, '1,
               "STATUS after the FLUSH of the waiting job");
    for (int i = 0; i < JobDepth; i++) check_next(1'b0);
    next_pop = runs.size();
    repeat (2000) @(posedge clk);
    if (runs[waiting].started) tb_error("the flushed job started");
    reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, "STATUS after the records of the FLUSH case");

    // a pop with setup S makes room, so the waiting job leaves in S + 1
    fill_records("before the pop");
    begin
      logic [31:0]     data;
      longint unsigned setup;
      logic [31:0]     want = STATUS_BUSY_MASK | STATUS_JOBQ_EMPTY_MASK | ((JobDepth - 1) << STATUS_CMPQ_COUNT_LSB);
      write_then_read(CMP_POP_OFFSET, 32'h1, 2, STATUS_OFFSET, data, setup);
      next_pop++;
      if (data !== want) tb_error($sformatf("STATUS read two cycles after the pop is %08h, expected %08h", data, want));
      else $display("the waiting job left the queue in the cycle after the pop");
    end
    wait_records(JobDepth, "the job that waited for the pop");
    for (int i = 1; i < JobDepth; i++) check_next(1'b0);
    check_next(1'b1);
    run_one(2);
  endtask

  // POP AGAINST A RECORD ON A FULL HEAD
  // A bad descriptor's record waits at the head while job 1 runs alone. A CMP_POP placed around
  // job 1's record cycle always takes the bad descriptor's record, so a pop and a record in one
  // cycle must leave job 1's record at the head.
  task automatic start_pop_meet(output int base);
    /*verilator no_inline_task*/
    reset_dut();
    start_engine();
    push_job(0);
    wait_records(1, "the bad descriptor ahead of job 1");
    clear_irq(IRQ_STATUS_DONE_MASK | IRQ_STATUS_ERROR_MASK);
    base = runs.size();
    push_job(1);
  endtask

  task automatic finish_pop_meet(string what);
    /*verilator no_inline_task*/
    wait_records(2, what);
    check_next(1'b0);
    irq_pending = '0;
    check_next(1'b1);
  endtask

  task automatic flow_pop_meet();
    /*verilator no_inline_task*/
    int from = knob("meet_from", -3);
    int to = knob("meet_to", 2);
    int record_at;
    int base;
    if (jobs.size() != 2 || !plans[0].bad_desc || plans[1].bad_desc) begin
      tb_error("the case needs a bad descriptor and a job that runs");
      return;
    end
    start_pop_meet(base);
    finish_pop_meet("reference run");
    if (!runs[base].irq_seen) begin
      tb_error("reference run: irq_o never rose for job 1");
      return;
    end
    meet_delta = runs[base].irq_cycle - runs[base].push_cycle;
    $display("reference run: irq_o of job 1 rose %0d cycles after its push", meet_delta);

    swept.delete();
    for (int offset = from; offset <= to; offset++) begin
      logic [31:0] status;
      start_pop_meet(base);
      wait_meet(base, offset, "STATUS read");
      reg_read(STATUS_OFFSET, status);
      check_placed(base, offset, "STATUS read");
      swept[offset] = status;
      $display("offset %0d: STATUS %08h", offset, status);
      finish_pop_meet($sformatf("records after the STATUS read at offset %0d", offset));
    end
    meet_step(from, to, STATUS_CMPQ_COUNT_LSB, STATUS_CMPQ_COUNT_WIDTH, 1, 2, "record cycle", record_at);

    for (int offset = from; offset <= to; offset++) begin
      start_pop_meet(base);
      wait_meet(base, offset, "CMP_POP");
      reg_write(CMP_POP_OFFSET, 32'h1);
      check_placed(base, offset, "CMP_POP");
      next_pop = base;
      irq_pending = '0;
      wait_records(1, $sformatf("job 1 after the CMP_POP at offset %0d", offset));
      repeat (20) @(posedge clk);
      reg_expect(STATUS_OFFSET, (1 << STATUS_CMPQ_COUNT_LSB) | STATUS_JOBQ_EMPTY_MASK, '1,
                 $sformatf("STATUS after the CMP_POP at offset %0d", offset));
      check_next(1'b1);
      reg_expect(STATUS_OFFSET, STATUS_RESET_SHIPPED, '1, $sformatf("STATUS at the end of offset %0d", offset));
      $display("CMP_POP at offset %0d %s job 1's record", offset,
               offset < record_at ? string'("before") : offset == record_at ? string'("in the cycle of") : string'("after"));
    end
  endtask

  // PUSH AGAINST A JOB START
  // Job 0 runs with job 1 queued and job 2 staged. A JOB_PUSH placed around the cycle job 1
  // leaves the queue is never refused, and the three jobs run in order with their own
  // descriptors.
  task automatic flow_push_meet();
    /*verilator no_inline_task*/
    int from = knob("meet_from", -3);
    int to = knob("meet_to", 2);
    int leave;
    if (jobs.size() != 3) begin
      tb_error("the case needs three jobs");
      return;
    end
    meet = "push";
    meet_reference(2);
    meet_status(from, to, 2);
    meet_step(from, to, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH, 1, 0, "job 1 leaves the queue", leave);
    for (int offset = from; offset <= to; offset++) begin
      int   base;
      run_t r = new(2);
      start_meet(base);
      runs.push_back(r);
      wait_meet(base, offset, "JOB_PUSH");
      reg_write(JOB_PUSH_OFFSET, 32'h1);
      check_placed(base, offset, "JOB_PUSH");
      r.push_cycle = push_setup;
      finish_meet(3, $sformatf("jobs after the JOB_PUSH at offset %0d", offset));
      $display("JOB_PUSH at offset %0d, %s job 1 left the queue", offset,
               offset < leave ? string'("before") : offset == leave ? string'("in the cycle") : string'("after"));
    end
  endtask

  // ABORT ACROSS A WHOLE JOB
  // Each job runs once from reset to measure it, then once per step with an abort placed at
  // that fraction of its length. Fixed latency and always-ready ports keep every rerun on the
  // timing of the first.
  task automatic flow_abort_walk();
    /*verilator no_inline_task*/
    int steps = knob("walk_steps", 40);
    foreach (jobs[k]) begin
      run_t            r;
      longint unsigned length;
      int              aborted = 0;
      reset_dut();
      start_engine();
      push_job(k);
      r = runs[$];
      wait_records(1, "reference run");
      check_next(1'b1);
      if (!r.irq_seen) begin
        tb_error("reference run: irq_o did not rise");
        continue;
      end
      length = r.irq_cycle - r.push_cycle;
      for (int step = 0; step < steps; step++) begin
        longint unsigned target;
        reset_dut();
        start_engine();

        // The first steps abort before the first AR, so the run takes its start from the push,
        // three cycles after its setup as start_timing checks
        r = new(k);
        r.idle_push = 1'b1;
        start_delay = 3;
        write_desc(jobs[k]);
        runs.push_back(r);
        reg_write(JOB_PUSH_OFFSET, 32'h1);
        r.push_cycle = push_setup;
        target = r.push_cycle + 6 + longint'(step) * length / longint'(steps);
        while (ksv_tb_pkg::cycle + 3 < target) @(posedge clk);
        reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_ABORT_MASK | (jobs[k].job_id << CTRL_ABORT_JOB_LSB));
        wait_records(1, $sformatf("abort at step %0d of %0d", step, steps));
        aborted += int'(r.abort_set);
        check_next(1'b1);
      end
      $display("job %0d: %0d cycles long, %0d of %0d aborts placed while it ran", jobs[k].job_id, length, aborted, steps);
    end
  endtask

  // AN ERROR ON EVERY BURST
  // Each job runs once per burst of its plan, with SLVERR or DECERR on that burst alone, first on
  // the read side and then on the write side
  task automatic flow_error_walk();
    /*verilator no_inline_task*/
    int stride = knob("walk_stride", 1);
    foreach (jobs[k]) begin
      int unsigned runs_made = 0;
      for (int side = 0; side < 2; side++) begin
        int size = side ? plans[k].wr.size() : plans[k].rd.size();
        for (int i = 0; i < size; i += stride) begin
          logic [1:0] resp = (i % 2) ? 2'b11 : 2'b10;
          if (side) plans[k].wr[i].resp = resp;
          else plans[k].rd[i].resp = resp;
          reset_dut();
          start_engine();
          run_one(k);
          if (side) plans[k].wr[i].resp = 2'b00;
          else plans[k].rd[i].resp = 2'b00;
          runs_made++;
        end
      end
      $display("job %0d: %0d runs, each with an error on one burst", jobs[k].job_id, runs_made);
    end
  endtask

  // MAIN
  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "unnamed";
    host = new(apb_if);
    cur_run = 0;
    next_pop = 0;
    irq_pending = '0;
    load_case();
    exokay = knob("exokay", 0) != 0;
    if (exokay) $display("every OKAY on R and B reaches the engine as EXOKAY");
    fill_inputs();
    check_plan_regions();
    loaded = 1'b1;
    cross_check_model();
    repeat (5) @(posedge clk);
    reset_dut(4);
    $display("test %s: %s build (TileLog %0d, ElemWidth %0d, NumContexts %0d), flow %s, %0d jobs", name, BuildName,
             Cfg.TileLog, Cfg.ElemWidth, Cfg.NumContexts, flow, jobs.size());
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
      "abort_start": flow_abort_start();
      "irq_timing": flow_irq_timing();
      "same_cycle": flow_same_cycle();
      "abort_barrier": flow_abort_barrier();
      "reset_traffic": flow_reset_traffic();
      "enable_flush": flow_enable_flush();
      "flush_start": flow_flush_start();
      "record_meet": flow_record_meet();
      "irq_meet": flow_irq_meet();
      "push_full": flow_push_full();
      "abort_random": flow_abort_random();
      "contexts": flow_contexts();
      "context_regs": flow_context_regs();
      "start_timing": flow_start_timing();
      "irq_enable": flow_irq_enable();
      "reg_access": flow_reg_access();
      "ctrl_bits": flow_ctrl_bits();
      "disable_start": flow_disable_start();
      "reset_queues": flow_reset_queues();
      "flush_waiting": flow_flush_waiting();
      "pop_meet": flow_pop_meet();
      "push_meet": flow_push_meet();
      "abort_walk": flow_abort_walk();
      "error_walk": flow_error_walk();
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
