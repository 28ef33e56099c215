`timescale 1ns / 1ps

module ksv_tb_top;
  // Tasks stay out of line so that no generated C++ function grows large. Verilator reports
  // their use of module variables as IMPURE, which simulates correctly.
  // verilator lint_off IMPURE
  import ksv_pkg::*;
  import ksv_tb_pkg::*;
  import ksv_reg_defs_pkg::*;
  import ksv_reg_sweep_pkg::*;
  import ksv_tb_apb_pkg::*;

`ifdef KSV_LITE
  localparam ksv_cfg_t Cfg = KsvLiteCfg;
`else
  localparam ksv_cfg_t Cfg = KsvFullCfg;
`endif
  localparam bit HasChecker = Cfg.SatChecker;
  localparam int unsigned OutDepth = Cfg.OutDepth;
  localparam int unsigned JobDepth = Cfg.JobDepth;
  localparam int unsigned CmpDepth = 8;  // completion queue

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.25 clk = ~clk;

  // Drop the reset after time 0, so that every asynchronous reset sees a falling edge before
  // the first clock edge whatever the random initial state.
  initial #1 rst_n = 1'b0;

  always @(posedge clk) cycle++;

  // DUT
  ksv_tb_apb_if apb_if (.clk(clk));
  axi_rd_req_t  axi_req[2];
  axi_rd_rsp_t  axi_rsp[2];
  axis_req_t    axis_req[3];
  axis_rsp_t    axis_rsp[3];
  logic         irq;

  ksv_top #(
    .Cfg (Cfg)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .apb_req_i    (apb_if.req),
    .apb_rsp_o    (apb_if.rsp),
    .irq_o        (irq),
    .axi0_req_o   (axi_req[0]),
    .axi0_rsp_i   (axi_rsp[0]),
    .axi1_req_o   (axi_req[1]),
    .axi1_rsp_i   (axi_rsp[1]),
    .axis_a_req_o (axis_req[0]),
    .axis_a_rsp_i (axis_rsp[0]),
    .axis_b_req_o (axis_req[1]),
    .axis_b_rsp_i (axis_rsp[1]),
    .axis_c_req_o (axis_req[2]),
    .axis_c_rsp_i (axis_rsp[2])
  );

  // MODELS
  for (genvar p = 0; p < 2; p++) begin : gen_mem
    ksv_tb_axi_mem #(
      .Port         (p),
      .WitnessCache (Cfg.WitnessCache)
    ) u_mem (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (axi_req[p]),
      .rsp_o  (axi_rsp[p])
    );
  end

  for (genvar s = 0; s < 3; s++) begin : gen_sink
    ksv_tb_axis_sink #(
      .Index (s)
    ) u_sink (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (axis_req[s]),
      .rsp_o  (axis_rsp[s])
    );
  end

  // PORT CHECKS
  longint unsigned reset_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycle <= cycle;
    end else begin
      if (cycle > reset_cycle + 3 && $isunknown(irq)) tb_error("irq_o unknown");
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) begin
          if (stream_count[i] > stream_count[j] + OutDepth) begin
            tb_error($sformatf("stream %0d runs %0d rows ahead of stream %0d", i,
                               stream_count[i] - stream_count[j], j));
          end
        end
      end
    end
  end

  // IRQ RISE
  // The rise is latched on the falling edge and named by the rising edge that first samples
  // irq_o high. A flow reads it on a rising edge after its last APB transfer, and a value
  // written on that edge would still hold the job before.
  longint unsigned irq_rise_cycle;
  logic            irq_prev;

  always @(negedge clk) begin
    if (!rst_n) begin
      irq_prev = 1'b0;
    end else begin
      if (irq && !irq_prev) irq_rise_cycle = cycle + 1;
      irq_prev = irq;
    end
  end

  // A rising edge that samples irq_o high after a low sample must already see a new rise
  logic            irq_low_before;
  longint unsigned irq_rise_before;

  always @(posedge clk) begin
    if (rst_n && irq === 1'b1 && irq_low_before && irq_rise_cycle == irq_rise_before) begin
      tb_error($sformatf("irq_o rose but irq_rise_cycle still reads %0d", irq_rise_cycle));
    end
    irq_low_before = !rst_n || irq !== 1'b1;
    irq_rise_before = irq_rise_cycle;
  end

  // TRANSFER COUNTS
  // A cycle with at least one stream stalled is logged once, under the place on its stream of
  // the row that the first stalled stream offers. Jobs never share the streams in time, because
  // a job's rows have left before its record and the next job starts after it, so the place
  // tells the job whatever the backpressure.
  longint unsigned witness_reads;
  longint unsigned table_reads;
  longint unsigned stall_log[longint unsigned];  // stall cycles by row place on the stream
  longint unsigned last_ar0_cycle;
  longint unsigned last_beat_cycle;

  always @(posedge clk) begin
    if (rst_n) begin
      int stalled;
      stalled = -1;
      if (axi_req[1].ar_valid && axi_rsp[1].ar_ready) witness_reads++;
      if (axi_req[0].ar_valid && axi_rsp[0].ar_ready) begin
        last_ar0_cycle = cycle;
        if (axi_req[0].ar.id >= CoefIdBase) table_reads++;
      end
      for (int s = 2; s >= 0; s--) begin
        if (axis_req[s].tvalid && !axis_rsp[s].tready) stalled = s;
        if (axis_req[s].tvalid && axis_rsp[s].tready) last_beat_cycle = cycle;
      end
      if (stalled >= 0) begin
        if (!stall_log.exists(stream_count[stalled])) stall_log[stream_count[stalled]] = 0;
        stall_log[stream_count[stalled]]++;
      end
    end
  end

  // Stall cycles of the rows that have left since the last checked job
  function automatic longint unsigned port_stalls();
    /*verilator no_inline_task*/
    longint unsigned first = stream_count[0] - stream_q[0].size();
    longint unsigned last = stream_count[0];
    longint unsigned count = 0;
    for (int s = 1; s < 3; s++) if (stream_count[s] > last) last = stream_count[s];
    for (longint unsigned place = first; place < last; place++) begin
      if (stall_log.exists(place)) count += stall_log[place];
    end
    return count;
  endfunction

  // READS IN FLIGHT BY JOB
  // Every accepted read is given to the job whose arrays it touches. A job's reads have all
  // returned at its record, and the next job starts in the cycle after the record at the
  // earliest, so no read of one job may be accepted while a read of another is in flight.
  // Requests are checked before the last beats of the same cycle are taken off, because a
  // request in the cycle of another job's last beat is already too early.
  int              flight_owner[int][$];  // by port << 8 | ARID
  longint unsigned flight_cycle[int][$];
  longint unsigned flight_addr[int][$];
  int unsigned     job_reads[int];        // reads in flight by job
  longint unsigned last_return[int];      // cycle of each job's latest last beat
  int              reading_job;           // owner of the latest read
  longint unsigned irq_edge;              // cycle that first sampled irq_o high, on the same count
  logic            irq_was_high;

  function automatic string job_name(int k);
    return k >= 0 && k < jobs.size() ? $sformatf("job %0d", jobs[k].job_id) : "no job";
  endfunction

  function automatic string oldest_read(int k);
    /*verilator no_inline_task*/
    longint unsigned when = '1;
    longint unsigned addr = 0;
    int              which = 0;
    foreach (flight_owner[key]) begin
      for (int i = 0; i < flight_owner[key].size(); i++) begin
        if (flight_owner[key][i] == k && flight_cycle[key][i] < when) begin
          when = flight_cycle[key][i];
          addr = flight_addr[key][i];
          which = key;
        end
      end
    end
    return $sformatf("on port %0d with ARID %0d at %0h, accepted in cycle %0d", which >> 8, which & 255, addr, when);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_owner.delete();
      flight_cycle.delete();
      flight_addr.delete();
      job_reads.delete();
      last_return.delete();
      reading_job = -1;
      irq_edge = 0;
      irq_was_high = 1'b0;
    end else begin
      longint unsigned first;
      longint unsigned last;
      int              owner;
      int              key;
      if (irq === 1'b1 && !irq_was_high) irq_edge = cycle;
      irq_was_high = irq === 1'b1;
      for (int p = 0; p < 2; p++) begin
        if (axi_req[p].ar_valid && axi_rsp[p].ar_ready) begin
          first = axi_req[p].ar.addr;
          last = first + (longint'(axi_req[p].ar.len) + 1) * (64'd1 << axi_req[p].ar.size) - 1;
          owner = read_owner(first, last);
          key = (p << 8) | int'(axi_req[p].ar.id);
          if (owner < 0) begin
            tb_rule_error("read_owner", $sformatf("axi%0d: read of %0h to %0h with ARID %0d lies %s", p, first, last,
                                                  axi_req[p].ar.id, owner == -1 ? "in no job's arrays" : "in arrays of two jobs"));
          end else begin
            if (owner != reading_job && reading_job >= 0 && last_return.exists(reading_job)) begin
              $display("%s: first read %0d cycles after the last return of %s", job_name(owner),
                       cycle - last_return[reading_job], job_name(reading_job));
            end
            reading_job = owner;
            foreach (job_reads[other]) begin
              if (other >= 0 && other != owner && job_reads[other] != 0) begin
                tb_rule_error($sformatf("drain_%0d_%0d", other, owner),
                              $sformatf("axi%0d: read of %0h by %s accepted while %0d reads of %s are in flight, the oldest %s",
                                        p, first, job_name(owner), job_reads[other], job_name(other), oldest_read(other)));
              end
            end
          end
          if (!job_reads.exists(owner)) job_reads[owner] = 0;
          job_reads[owner]++;
          flight_owner[key].push_back(owner);
          flight_cycle[key].push_back(cycle);
          flight_addr[key].push_back(first);
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (axi_rsp[p].r_valid && axi_req[p].r_ready && axi_rsp[p].r.last) begin
          key = (p << 8) | int'(axi_rsp[p].r.id);
          if (!flight_owner.exists(key) || flight_owner[key].size() == 0) begin
            tb_error($sformatf("axi%0d: last beat on ARID %0d with no read of that ID in flight", p, axi_rsp[p].r.id));
          end else begin
            job_reads[flight_owner[key][0]]--;
            last_return[flight_owner[key][0]] = cycle;
            void'(flight_owner[key].pop_front());
            void'(flight_cycle[key].pop_front());
            void'(flight_addr[key].pop_front());
          end
        end
      end
    end
  end

  a_irq_known : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
    else tb_error("irq_o unknown");
  a_apb_ready : assert property (@(posedge clk) disable iff (!rst_n)
                                 apb_if.req.psel && apb_if.req.penable |-> apb_if.rsp.pready)
    else tb_error("PREADY low in an access phase");

  // REGISTER ACCESS
  ksv_tb_apb_host host;

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, bit expect_err = 1'b0,
                           logic [3:0] strb = 4'hF);
    /*verilator no_inline_task*/
    logic err;
    host.write(addr, data, strb, err);
    if (err !== expect_err) begin
      tb_error($sformatf("APB write %03h = %08h: PSLVERR %0b, expected %0b", addr, data, err, expect_err));
    end
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
    /*verilator no_inline_task*/
    logic err;
    host.read(addr, data, err);
    if (err !== expect_err) begin
      tb_error($sformatf("APB read %03h: PSLVERR %0b, expected %0b", addr, err, expect_err));
    end
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] want, logic [31:0] mask, string what);
    /*verilator no_inline_task*/
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (want & mask)) begin
      tb_error($sformatf("%s: register %03h reads %08h, expected %08h under mask %08h", what, addr,
                         data, want, mask));
    end
  endtask

  function automatic logic [11:0] ctx_offset(int k);
    return CTX0_MOD_0_OFFSET + 12'(k * 'h40);
  endfunction

  task automatic write_context(int k, bit expect_err = 1'b0);
    /*verilator no_inline_task*/
    ksv_context_t ctx = contexts[k];
    for (int w = 0; w < 8; w++) reg_write(ctx_offset(k) + 12'(4 * w), ctx.modulus[32*w +: 32], expect_err);
    reg_write(ctx_offset(k) + 12'h20, ctx.mont_ninv[31:0], expect_err);
    reg_write(ctx_offset(k) + 12'h24, ctx.mont_ninv[63:32], expect_err);
    reg_write(ctx_offset(k) + 12'h28, ctx.barrett_mu[31:0], expect_err);
    reg_write(ctx_offset(k) + 12'h2C, 32'(ctx.barrett_mu[32]), expect_err);
    reg_write(ctx_offset(k) + 12'h30, 32'(ctx.nbits), expect_err);
  endtask

  task automatic write_contexts();
    /*verilator no_inline_task*/
    for (int k = 0; k < 4; k++) if (context_used[k]) write_context(k);
  endtask

  function automatic logic [31:0] job_cfg(ksv_desc_t d);
    return {d.job_id, 10'd0, d.check_en, d.mont_domain, 2'd0, d.context_idx};
  endfunction

  task automatic write_desc(ksv_desc_t d);
    /*verilator no_inline_task*/
    for (int m = 0; m < NumMatrices; m++) begin
      logic [11:0] base = A_PTR_LO_OFFSET + 12'(m * 'h10);
      reg_write(base, d.matrix[m].ptr_base[31:0]);
      reg_write(base + 12'h4, d.matrix[m].ptr_base[63:32]);
      reg_write(base + 12'h8, d.matrix[m].entry_base[31:0]);
      reg_write(base + 12'hC, d.matrix[m].entry_base[63:32]);
    end
    reg_write(WIT_BASE_LO_OFFSET, d.witness_base[31:0]);
    reg_write(WIT_BASE_HI_OFFSET, d.witness_base[63:32]);
    reg_write(WIT_LEN_LO_OFFSET, d.witness_len[31:0]);
    reg_write(WIT_LEN_HI_OFFSET, 32'(d.witness_len[32]));
    reg_write(NUM_ROWS_OFFSET, d.num_rows);
    reg_write(TAB_BASE_LO_OFFSET, d.table_base[31:0]);
    reg_write(TAB_BASE_HI_OFFSET, d.table_base[63:32]);
    reg_write(TAB_LEN_OFFSET, 32'(d.table_len));
    reg_write(JOB_CFG_OFFSET, job_cfg(d));
  endtask

  // Stream counts at each push. They give the rows of job k out so far only while job k runs
  // and was pushed onto an idle engine, which the abort flows arrange.
  longint unsigned push_count[int][3];

  task automatic push_job(int k, bit expect_err = 1'b0);
    /*verilator no_inline_task*/
    write_desc(jobs[k]);
    for (int s = 0; s < 3; s++) push_count[k][s] = stream_count[s];
    reg_write(JOB_PUSH_OFFSET, 32'h1, expect_err);
  endtask

  task automatic reset_dut(int cycles = 8);
    /*verilator no_inline_task*/
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    for (int s = 0; s < 3; s++) begin
      stream_q[s].delete();
      stream_count[s] = 0;
    end
    stall_log.delete();
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    activity();
  endtask

  function automatic int unsigned field(logic [31:0] value, int lsb, int width);
    return (value >> lsb) & ((1 << width) - 1);
  endfunction

  task automatic cmpq_count(output int unsigned count);
    /*verilator no_inline_task*/
    logic [31:0] status;
    reg_read(STATUS_OFFSET, status);
    count = field(status, STATUS_CMPQ_COUNT_LSB, STATUS_CMPQ_COUNT_WIDTH);
  endtask

  // Poll until count records wait, failing on a hang or a time-out
  task automatic wait_records(int unsigned count, longint unsigned limit, string what);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    int unsigned     have = 0;
    activity();
    forever begin
      cmpq_count(have);
      if (have >= count) break;
      if (cycle - last_activity > 40000) begin
        logic [31:0] status;
        reg_read(STATUS_OFFSET, status);
        tb_error($sformatf("hang in %s: no AXI or stream transfer for 40000 cycles, %0d of %0d records, STATUS %08h, reads outstanding %0d on port 0 and %0d on port 1, rows out %0d/%0d/%0d",
                           what, have, count, status, outstanding[0], outstanding[1], stream_count[0],
                           stream_count[1], stream_count[2]));
        finish_test();
      end
      if (cycle - start > limit) begin
        tb_error($sformatf("time-out in %s after %0d cycles, %0d of %0d records", what, limit, have, count));
        finish_test();
      end
      repeat (16) @(posedge clk);
    end
  endtask

  task automatic wait_rows(longint unsigned rows, bit reads_pending, string what);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (stream_count[0] < rows || reads_pending && outstanding[1] == 0) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        tb_error($sformatf("time-out in %s: %0d rows out, waiting for %0d", what, stream_count[0], rows));
        finish_test();
      end
    end
  endtask

  function automatic longint unsigned job_limit(int k);
    return 100000 + 60 * longint'(jobs[k].num_rows) * 4 + 20000;
  endfunction

  // CHECKS AGAINST THE MODEL
  typedef struct {
    logic [31:0] info;
    logic [31:0] row;
    logic [31:0] check_row;
  } record_t;

  task automatic pop_record(output record_t rec);
    /*verilator no_inline_task*/
    reg_read(CMP_INFO_OFFSET, rec.info);
    reg_read(CMP_ROW_OFFSET, rec.row);
    reg_read(CMP_CHECK_ROW_OFFSET, rec.check_row);
    reg_write(CMP_POP_OFFSET, 32'h1);
  endtask

  function automatic string stream_name(int s);
    return s == 0 ? "A" : s == 1 ? "B" : "C";
  endfunction

  function automatic string status_name(int code);
    status_e s = status_e'(code);
    return s.name();
  endfunction

  function automatic void check_streams(int k, ksv_tb_result exp, bit finished);
    /*verilator no_inline_task*/
    ksv_desc_t d = jobs[k];
    for (int s = 0; s < 3; s++) begin
      for (longint unsigned r = 0; r < exp.emit; r++) begin
        beat_t beat;
        bit    last = finished && (r == d.num_rows - 1);
        if (stream_q[s].size() == 0) begin
          tb_error($sformatf("job %0d stream %s: %0d rows, expected %0d", d.job_id, stream_name(s), r, exp.emit));
          break;
        end
        beat = stream_q[s].pop_front();
        if (beat.user != r || beat.data != exp.sums[s][r] || beat.last != last) begin
          tb_error($sformatf("job %0d row %0d stream %s: TUSER %0d TLAST %0b %0h, expected TUSER %0d TLAST %0b %0h",
                             d.job_id, r, stream_name(s), beat.user, beat.last, beat.data, r, last, exp.sums[s][r]));
        end
      end
    end
  endfunction

  // ABORT
  // An abort that names the running job reports the first row not yet released. Rows that had
  // left a stream before the write were released, and no more rows than the output buffers hold
  // can have been released beyond the rows out of every stream.
  typedef struct {
    longint unsigned low;   // rows out of some stream before the write
    longint unsigned high;  // rows out of every stream a little after the write, plus OutDepth
  } abort_note_t;

  abort_note_t abort_note[int];

  function automatic logic [31:0] abort_word(logic [15:0] id);
    return CTRL_ENABLE_MASK | CTRL_ABORT_MASK | (32'(id) << CTRL_ABORT_JOB_LSB);
  endfunction

  function automatic longint unsigned rows_out(int k, bit most);
    /*verilator no_inline_task*/
    longint unsigned count = most ? 0 : '1;
    for (int s = 0; s < 3; s++) begin
      longint unsigned out = stream_count[s] - push_count[k][s];
      count = most ? (out > count ? out : count) : (out < count ? out : count);
    end
    return count;
  endfunction

  // Abort job k while it runs, noting the rows that bound its report
  task automatic abort_running_job(int k, logic [31:0] word = abort_word(jobs[k].job_id),
                                   logic [3:0] strb = 4'hF);
    /*verilator no_inline_task*/
    abort_note[k].low = rows_out(k, 1'b1);
    abort_note[k].high = '1;
    reg_write(CTRL_OFFSET, word, 1'b0, strb);
    fork
      automatic int job = k;
      begin
        repeat (32) @(posedge clk);
        abort_note[job].high = rows_out(job, 1'b0) + OutDepth;
      end
    join_none
  endtask

  // An abort that must do nothing
  task automatic abort_no_job(logic [15:0] id);
    /*verilator no_inline_task*/
    reg_write(CTRL_OFFSET, abort_word(id));
  endtask

  // Compare a record and the rows on the streams with the model. After an abort of job k the
  // model is cut at the reported row, which must lie within the note's bounds.
  task automatic check_job(int k, record_t rec);
    /*verilator no_inline_task*/
    ksv_desc_t       d = jobs[k];
    ksv_tb_result    exp;
    int unsigned     status = field(rec.info, CMP_INFO_STATUS_LSB, CMP_INFO_STATUS_WIDTH);
    bit              check_on = HasChecker && d.check_en;
    bit              finished;
    longint unsigned limit = '1;

    expect_drained(k, $sformatf("job %0d", d.job_id));

    // An aborted job reports at or below the note's high row, so the model need not run past it.
    // This keeps jobs of 2^32 - 1 rows short.
    if (abort_note.exists(k) && abort_note[k].high != '1) limit = abort_note[k].high + 1;
    exp = ksv_tb_model::run(d, contexts[d.context_idx], limit);

    if (abort_note.exists(k)) begin
      abort_note_t note = abort_note[k];
      abort_note.delete(k);
      if (status == StatusAbort) begin
        if (rec.row >= exp.row) begin
          tb_error($sformatf("job %0d: ABORT at row %0d, at or above the model's end row %0d", d.job_id, rec.row, exp.row));
        end
        if (rec.row < note.low) begin
          tb_error($sformatf("job %0d: ABORT at row %0d, but %0d rows had left a stream before the abort",
                             d.job_id, rec.row, note.low));
        end
        if (rec.row > note.high) begin
          tb_error($sformatf("job %0d: ABORT at row %0d, above the %0d rows that can have been released",
                             d.job_id, rec.row, note.high));
        end
        exp.truncate(rec.row);
        exp.row = rec.row;
        exp.status_mask = 1 << StatusAbort;
      end else if (note.high < exp.row) begin
        tb_error($sformatf("job %0d: abort while row %0d was not yet released, but the record has status %0d (%s) row %0d",
                           d.job_id, note.high, status, status_name(status), rec.row));
      end
    end
    finished = exp.status_mask == (1 << StatusOk);

    if (field(rec.info, CMP_INFO_JOB_ID_LSB, CMP_INFO_JOB_ID_WIDTH) != d.job_id ||
        !rec.info[CMP_INFO_VALID_LSB]) begin
      tb_error($sformatf("job %0d: CMP_INFO %08h", d.job_id, rec.info));
    end
    if (((exp.status_mask >> status) & 1) == 0) begin
      tb_error($sformatf("job %0d: status %0d (%s), expected mask %0h", d.job_id, status, status_name(status), exp.status_mask));
    end
    if (rec.row != (finished ? 0 : exp.row)) begin
      tb_error($sformatf("job %0d: CMP_ROW %0d, expected %0d", d.job_id, rec.row, finished ? 0 : exp.row));
    end
    if (rec.info[CMP_INFO_CHECK_EN_LSB] != check_on ||
        rec.info[CMP_INFO_CHECK_FAIL_LSB] != (check_on && exp.check_fail) ||
        rec.check_row != ((check_on && exp.check_fail) ? exp.check_row : 0)) begin
      tb_error($sformatf("job %0d: checker CHECK_EN %0b CHECK_FAIL %0b CHECK_ROW %0d, expected %0b %0b %0d",
                         d.job_id, rec.info[CMP_INFO_CHECK_EN_LSB], rec.info[CMP_INFO_CHECK_FAIL_LSB],
                         rec.check_row, check_on, check_on && exp.check_fail,
                         (check_on && exp.check_fail) ? exp.check_row : 0));
    end
    check_streams(k, exp, finished);
    $display("job %0d: %0d rows, %0d nonzeros, status %s row %0d, check %0b:%0d", d.job_id,
             d.num_rows, exp.nonzeros, status_name(status), rec.row, rec.info[CMP_INFO_CHECK_FAIL_LSB],
             rec.check_row);
  endtask

  // Once the record of job k has been seen, no read of job k may be in flight. No later run of
  // the same job may have started, because its reads could not be told apart.
  function automatic void expect_drained(int k, string what);
    if (job_reads.exists(k) && job_reads[k] != 0) begin
      tb_error($sformatf("%s: record seen with %0d reads of %s in flight, the oldest %s", what, job_reads[k],
                         job_name(k), oldest_read(k)));
    end
  endfunction

  // With DONE enabled and clear at the push of job k, the first rise of irq_o after the push
  // follows the record of job k, so every read of job k must have returned before the cycle
  // that first sampled irq_o high. Only the cycles from the record to that rise are not seen.
  // A poll can see the record before irq_o rises, so the rise is awaited for a few cycles.
  task automatic expect_returned_before_irq(int k, longint unsigned push_cycle, string what);
    /*verilator no_inline_task*/
    for (int i = 0; i < 16 && irq_edge <= push_cycle; i++) @(posedge clk);
    if (irq_edge <= push_cycle) begin
      tb_error($sformatf("%s: irq_o did not rise after the push, so the drain cannot be checked against it", what));
    end else if (last_return.exists(k) && last_return[k] >= irq_edge) begin
      tb_error($sformatf("%s: a read of %s returned its last beat in cycle %0d, but irq_o was high in cycle %0d after its record",
                         what, job_name(k), last_return[k], irq_edge));
    end else if (last_return.exists(k)) begin
      $display("%s: last read returned %0d cycles before irq_o was first seen high", what, irq_edge - last_return[k]);
    end
  endtask

  // OUT_STALLS of the job whose rows are the unchecked ones on the streams. Every earlier job
  // must have been checked and popped, and no job may have started since its record, because
  // a start clears the counter. Its record must then be the only one, with no job running.
  task automatic expect_out_stalls(string what, output bit alone);
    /*verilator no_inline_task*/
    longint unsigned value;
    longint unsigned seen;
    logic [31:0]     status;
    reg_read(STATUS_OFFSET, status);
    alone = !status[STATUS_BUSY_LSB] && field(status, STATUS_CMPQ_COUNT_LSB, STATUS_CMPQ_COUNT_WIDTH) == 1;
    if (!alone) begin
      tb_error($sformatf("%s: STATUS %08h, so another job may have started and PERF_OUT_STALLS cannot be checked",
                         what, status));
      return;
    end
    read_counter(PERF_OUT_STALLS_LO_OFFSET, value);
    seen = port_stalls();
    if (value != seen) begin
      tb_error($sformatf("%s: PERF_OUT_STALLS %0d, but the streams showed %0d cycles with TVALID high and TREADY low on at least one stream",
                         what, value, seen));
    end else begin
      $display("%s: PERF_OUT_STALLS %0d, as seen on the streams", what, value);
    end
  endtask

  // Witness-cache counters against each other. With the cache, a job with status OK must give
  // CACHE_HITS + CACHE_MERGES + WIT_READS = CACHE_LOOKUPS, and without it they read 0.
  function automatic void expect_lookup_sum(string what, longint unsigned value[string], int unsigned status);
    longint unsigned sum = value["CACHE_HITS"] + value["CACHE_MERGES"] + value["WIT_READS"];
    if (!Cfg.WitnessCache) begin
      counter_bounds(what, value, "CACHE_LOOKUPS", 0, 0);
      counter_bounds(what, value, "CACHE_HITS", 0, 0);
      counter_bounds(what, value, "CACHE_MERGES", 0, 0);
    end else if (status == StatusOk && sum != value["CACHE_LOOKUPS"]) begin
      tb_error($sformatf("%s: status OK with PERF_CACHE_HITS %0d + PERF_CACHE_MERGES %0d + PERF_WIT_READS %0d = %0d, but PERF_CACHE_LOOKUPS %0d",
                         what, value["CACHE_HITS"], value["CACHE_MERGES"], value["WIT_READS"], sum,
                         value["CACHE_LOOKUPS"]));
    end else if (status == StatusOk) begin
      $display("%s: PERF_CACHE_LOOKUPS %0d, the sum of %0d hits, %0d merges and %0d witness reads", what,
               value["CACHE_LOOKUPS"], value["CACHE_HITS"], value["CACHE_MERGES"], value["WIT_READS"]);
    end
  endfunction

  // The same for the job whose record heads the completion queue, which must be the only job
  // since the counters were last cleared
  task automatic expect_alone_lookups(string what);
    /*verilator no_inline_task*/
    longint unsigned value[string];
    logic [31:0]     info;
    reg_read(CMP_INFO_OFFSET, info);
    read_counter(PERF_WIT_READS_LO_OFFSET, value["WIT_READS"]);
    read_counter(PERF_CACHE_LOOKUPS_LO_OFFSET, value["CACHE_LOOKUPS"]);
    read_counter(PERF_CACHE_HITS_LO_OFFSET, value["CACHE_HITS"]);
    read_counter(PERF_CACHE_MERGES_LO_OFFSET, value["CACHE_MERGES"]);
    expect_lookup_sum(what, value, field(info, CMP_INFO_STATUS_LSB, CMP_INFO_STATUS_WIDTH));
  endtask

  // Checks of a job that ran alone, once its record has been seen
  task automatic finish_alone(int k, string what);
    /*verilator no_inline_task*/
    bit alone;
    expect_drained(k, what);
    expect_out_stalls(what, alone);
    if (alone) expect_alone_lookups(what);
  endtask

  task automatic finish_test();
    /*verilator no_inline_task*/
    repeat (200) @(posedge clk);
    for (int s = 0; s < 3; s++) begin
      if (stream_q[s].size() != 0) begin
        tb_error($sformatf("stream %s: %0d transfers beyond the expected rows", stream_name(s), stream_q[s].size()));
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  endtask

  task automatic clear_irq(logic [31:0] bits);
    /*verilator no_inline_task*/
    reg_write(IRQ_STATUS_OFFSET, bits);
  endtask

  // FLOWS
  task automatic run_one(int k);
    /*verilator no_inline_task*/
    record_t rec;
    push_job(k);
    wait_records(1, job_limit(k), $sformatf("job %0d", jobs[k].job_id));
    finish_alone(k, $sformatf("job %0d", jobs[k].job_id));
    pop_record(rec);
    check_job(k, rec);
  endtask

  task automatic flow_jobs();
    /*verilator no_inline_task*/
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    for (int k = 0; k < jobs.size(); k++) run_one(k);
  endtask

  task automatic flow_queued();
    /*verilator no_inline_task*/
    int pushed = 0;
    int done = 0;
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    while (done < jobs.size()) begin
      record_t rec;
      while (pushed < jobs.size() && pushed - done < JobDepth) begin
        push_job(pushed);
        pushed++;
      end
      wait_records(1, job_limit(done), $sformatf("queued job %0d", jobs[done].job_id));
      if (done == jobs.size() - 1) finish_alone(done, $sformatf("queued job %0d", jobs[done].job_id));
      else expect_drained(done, $sformatf("queued job %0d", jobs[done].job_id));
      pop_record(rec);
      check_job(done, rec);
      done++;
    end
  endtask

  task automatic read_counter(logic [11:0] lo_offset, output longint unsigned value);
    /*verilator no_inline_task*/
    logic [31:0] lo;
    logic [31:0] hi;
    reg_read(lo_offset, lo);
    reg_read(lo_offset + 12'h4, hi);
    value = {hi, lo};
  endtask

  task automatic flow_perf();
    /*verilator no_inline_task*/
    write_contexts();
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    for (int k = 0; k < jobs.size(); k++) perf_job(k);
  endtask

  task automatic perf_job(int k);
    /*verilator no_inline_task*/
    record_t         rec;
    longint unsigned start;
    longint unsigned cycles;
    longint unsigned perf_cycles;
    longint unsigned perf_nonzeros;
    longint unsigned lookups;
    longint unsigned hits;
    ksv_tb_result    exp;
    real             rate;
    real             target = perf_target_milli / 1000.0;
    string           name = jobs.size() > 1 ? $sformatf("%s job %0d", perf_name, jobs[k].job_id) : perf_name;

    push_job(k);
    start = host.last_access_cycle;
    wait_records(1, job_limit(k) * 4, "performance job");
    finish_alone(k, name);
    expect_returned_before_irq(k, start, name);
    if (irq_rise_cycle <= start) tb_error("irq_o did not rise for the performance job");
    cycles = irq_rise_cycle - start;
    exp = ksv_tb_model::run(jobs[k], contexts[jobs[k].context_idx]);
    read_counter(PERF_CYCLES_LO_OFFSET, perf_cycles);
    read_counter(PERF_NONZEROS_LO_OFFSET, perf_nonzeros);
    read_counter(PERF_CACHE_LOOKUPS_LO_OFFSET, lookups);
    read_counter(PERF_CACHE_HITS_LO_OFFSET, hits);
    pop_record(rec);
    check_job(k, rec);
    clear_irq(32'h7);
    if (perf_nonzeros != exp.nonzeros) begin
      tb_error($sformatf("PERF_NONZEROS %0d, expected %0d", perf_nonzeros, exp.nonzeros));
    end
    rate = real'(exp.nonzeros) / real'(cycles);
    $display("PERF %s: %.3f nonzeros/cycle (target %.2f), %0d nonzeros in %0d cycles from push to irq, PERF_CYCLES %0d",
             name, rate, target, exp.nonzeros, cycles, perf_cycles);
    if (rate < target) tb_error($sformatf("PERF %s: %.3f nonzeros/cycle is below the target %.2f", name, rate, target));
    if (perf_hit_pct != 0 && Cfg.WitnessCache) begin
      real hit_rate = lookups == 0 ? 0.0 : 100.0 * real'(hits) / real'(lookups);
      $display("PERF %s: %.1f%% witness-cache hits (target %0d%%), %0d of %0d lookups", name, hit_rate,
               perf_hit_pct, hits, lookups);
      if (hit_rate < perf_hit_pct) tb_error($sformatf("PERF %s: hit rate %.1f%% below %0d%%", name, hit_rate, perf_hit_pct));
    end
  endtask

  task automatic flow_abort_running();
    /*verilator no_inline_task*/
    record_t rec;
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    push_job(0);
    wait_rows(4, 1'b0, "abort");
    abort_running_job(0);
    wait_records(1, job_limit(0), "aborted job");
    finish_alone(0, "aborted job");
    pop_record(rec);
    if (field(rec.info, CMP_INFO_STATUS_LSB, CMP_INFO_STATUS_WIDTH) != StatusAbort) begin
      tb_error($sformatf("abort while running: status %0d", field(rec.info, CMP_INFO_STATUS_LSB, CMP_INFO_STATUS_WIDTH)));
    end
    check_job(0, rec);
    reg_expect(CTRL_OFFSET, CTRL_ENABLE_MASK, 32'hFFFF_FFFF, "CTRL after abort");
    for (int k = 1; k < jobs.size(); k++) run_one(k);
  endtask

  task automatic hold_sinks(bit hold);
    /*verilator no_inline_task*/
    for (int s = 0; s < 3; s++) sink_hold[s] = hold;
  endtask

  task automatic flow_abort_drain();
    /*verilator no_inline_task*/
    record_t rec;
    int unsigned status;
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);

    // abort at the error row
    // Hold the sinks so that the job cannot end while the engine finds the column error. The
    // rows below it then sit in the output buffers, so the abort reports the same row and loses.
    hold_sinks(1'b1);
    push_job(0);
    repeat (3000) @(posedge clk);
    reg_write(CTRL_OFFSET, abort_word(jobs[0].job_id));
    repeat (200) @(posedge clk);
    if (stream_count[0] != 0) tb_error("stream A moved while held");
    hold_sinks(1'b0);
    wait_records(1, job_limit(0), "abort at the error row");
    finish_alone(0, "abort at the error row");
    pop_record(rec);
    check_job(0, rec);

    // abort below the error row
    hold_sinks(1'b1);
    push_job(1);
    repeat (3000) @(posedge clk);
    abort_running_job(1);
    repeat (200) @(posedge clk);
    hold_sinks(1'b0);
    wait_records(1, job_limit(1), "abort below the error row");
    finish_alone(1, "abort below the error row");
    pop_record(rec);
    status = field(rec.info, CMP_INFO_STATUS_LSB, CMP_INFO_STATUS_WIDTH);
    if (status != StatusAbort || rec.row > OutDepth) begin
      tb_error($sformatf("abort with the buffers full: status %0d row %0d, expected ABORT at or below row %0d",
                         status, rec.row, OutDepth));
    end
    check_job(1, rec);
    for (int k = 2; k < jobs.size(); k++) run_one(k);
  endtask

  task automatic wait_busy(string what);
    /*verilator no_inline_task*/
    logic [31:0] status;
    for (int i = 0; i < 20; i++) begin
      reg_read(STATUS_OFFSET, status);
      if (status[STATUS_BUSY_LSB]) return;
    end
    tb_error($sformatf("%s: STATUS.BUSY not set after the push", what));
  endtask

  function automatic int unsigned record_status(record_t rec);
    return field(rec.info, CMP_INFO_STATUS_LSB, CMP_INFO_STATUS_WIDTH);
  endfunction

  // An abort after every row was released
  task automatic flow_abort_released();
    /*verilator no_inline_task*/
    record_t     rec;
    int unsigned count;
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    for (int k = 0; k < jobs.size(); k++) begin
      // Hold the sinks so that the job cannot end, and wait far longer than its rows take to
      // reach the output buffers, which hold all of them.
      if (jobs[k].num_rows > OutDepth) tb_error("abort_released needs jobs that fit in the output buffers");
      hold_sinks(1'b1);
      push_job(k);
      repeat (8000) @(posedge clk);
      cmpq_count(count);
      if (count != 0) tb_error($sformatf("job %0d wrote its record with every stream held", jobs[k].job_id));
      reg_write(CTRL_OFFSET, abort_word(jobs[k].job_id));
      repeat (200) @(posedge clk);
      hold_sinks(1'b0);
      wait_records(1, job_limit(k), "job aborted after its last release");
      finish_alone(k, "job aborted after its last release");
      pop_record(rec);
      check_job(k, rec);
    end
  endtask

  // Aborts that name no running job
  task automatic flow_abort_other();
    /*verilator no_inline_task*/
    record_t rec;
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);

    // another id, the queued job's id, and the running id with its upper byte unstrobed
    // Each write is followed by a pause, so that an ABORT row tells which write acted.
    push_job(0);
    push_job(1);
    wait_rows(4, 1'b0, "abort of another id");
    if (jobs[0].job_id[15:8] == 0) tb_error("abort_other needs a first job id with a nonzero upper byte");
    for (int i = 0; i < 5; i++) begin
      logic [15:0] id = i == 0 ? jobs[0].job_id ^ 16'h8000 :
                        i == 1 ? jobs[0].job_id ^ 16'h0100 :
                        i == 2 ? jobs[0].job_id ^ 16'h0001 :
                        i == 3 ? jobs[1].job_id : jobs[0].job_id;
      logic [3:0]  strb = i == 4 ? 4'b0111 : 4'b1111;
      $display("abort naming %04h with PSTRB %04b while job %04h runs, %0d rows out", id, strb,
               jobs[0].job_id, rows_out(0, 1'b1));
      reg_write(CTRL_OFFSET, abort_word(id), 1'b0, strb);
      repeat (60) @(posedge clk);
    end
    $display("aborts done, %0d rows out", rows_out(0, 1'b1));

    // the queued job may start its reads as soon as the record is written
    for (int k = 0; k < 2; k++) begin
      wait_records(1, job_limit(k), $sformatf("job %0d after aborts of other ids", jobs[k].job_id));
      if (k == 1) finish_alone(1, "aborts of other ids");
      else expect_drained(0, "aborts of other ids");
      pop_record(rec);
      check_job(k, rec);
    end

    // ENABLE and ABORT in the write that lets the job start
    reg_write(CTRL_OFFSET, 32'h0);
    push_job(2);
    repeat (100) @(posedge clk);
    reg_write(CTRL_OFFSET, abort_word(jobs[2].job_id));
    wait_records(1, job_limit(2), "job started by an enabling abort");
    pop_record(rec);
    check_job(2, rec);

    // an unstrobed upper byte is taken as 0, so this abort names the running job
    if (jobs[3].job_id[15:8] != 0) tb_error("abort_other needs a fourth job id with a zero upper byte");
    push_job(3);
    wait_rows(stream_count[0] + 2, 1'b0, "abort with a strobed id");
    abort_running_job(3, abort_word({8'hA5, jobs[3].job_id[7:0]}), 4'b0101);
    wait_records(1, job_limit(3), "job aborted with a strobed id");
    finish_alone(3, "abort with a strobed id");
    pop_record(rec);
    if (record_status(rec) != StatusAbort) begin
      tb_error($sformatf("abort with ABORT_JOB[15:8] unstrobed: status %0d, expected ABORT", record_status(rec)));
    end
    check_job(3, rec);
    for (int k = 4; k < jobs.size(); k++) run_one(k);
  endtask

  // An abort before any row is released
  task automatic flow_abort_row0();
    /*verilator no_inline_task*/
    record_t rec;
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    for (int k = 0; k < jobs.size() - 1; k++) begin
      push_job(k);
      wait_busy("abort at row 0");
      if (stream_count[0] != push_count[k][0]) tb_error("a row left before the abort at row 0");
      abort_running_job(k);
      wait_records(1, job_limit(k), "job aborted at row 0");
      finish_alone(k, "job aborted at row 0");
      pop_record(rec);
      if (record_status(rec) != StatusAbort || rec.row != 0) begin
        tb_error($sformatf("job %0d aborted before any release: status %0d row %0d, expected ABORT at row 0",
                           jobs[k].job_id, record_status(rec), rec.row));
      end
      check_job(k, rec);
    end
    run_one(jobs.size() - 1);
  endtask

  // An abort of the first job written in each cycle around its end, while the second job
  // waits to start behind it. Memory latency is fixed, so every pair runs alike and the
  // write moves by one cycle per pair.
  task automatic flow_abort_end();
    /*verilator no_inline_task*/
    record_t         rec;
    longint unsigned start;
    longint unsigned span;
    longint          offset;
    longint          earliest = 0;
    longint          latest = 0;
    bit              alone;
    write_contexts();
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    if (jobs.size() != 2) tb_error("abort_end needs two jobs");

    // pair without an abort, to find the end
    push_job(0);
    start = host.last_access_cycle;
    push_job(1);
    wait_records(2, 2 * job_limit(0), "pair without an abort");
    span = irq_rise_cycle - start;
    for (int k = 0; k < 2; k++) begin
      pop_record(rec);
      check_job(k, rec);
    end
    clear_irq(32'h7);
    $display("job %0d: record seen %0d cycles after its push", jobs[0].job_id, span);

    for (int delay = -16; delay <= 12; delay++) begin
      longint unsigned write_cycle;
      push_job(0);
      start = host.last_access_cycle;
      push_job(1);
      while (longint'(cycle) + 2 < longint'(start + span) + delay) @(posedge clk);
      abort_running_job(0);
      write_cycle = host.last_access_cycle - 1;
      wait_records(2, 2 * job_limit(0), "pair with an abort at the end");
      expect_drained(0, "pair with an abort at the end");
      expect_drained(1, "pair with an abort at the end");
      expect_returned_before_irq(0, start, "pair with an abort at the end");
      offset = longint'(write_cycle) - longint'(irq_rise_cycle);
      if (offset < earliest) earliest = offset;
      if (offset > latest) latest = offset;
      pop_record(rec);
      $display("abort of job %0d about %0d cycles from its record: status %0d row %0d", jobs[0].job_id, offset,
               record_status(rec), rec.row);
      check_job(0, rec);
      expect_out_stalls("job after a pair's abort at the end", alone);
      if (alone) expect_alone_lookups("job after a pair's abort at the end");
      pop_record(rec);
      check_job(1, rec);
      clear_irq(32'h7);
    end
    if (earliest > -4 || latest < 4) begin
      tb_error($sformatf("the aborts fell %0d to %0d cycles from the record, not around it", earliest, latest));
    end
  endtask

  task automatic flow_abort_push();
    /*verilator no_inline_task*/
    record_t rec;
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    push_job(0);
    push_job(1);
    write_desc(jobs[2]);
    wait_rows(4, 1'b0, "abort before a push");

    // the push follows the abort in the next APB transfer
    abort_running_job(0);
    reg_write(JOB_PUSH_OFFSET, 32'h1);
    wait_records(1, job_limit(0), "aborted job");
    expect_drained(0, "aborted job");
    pop_record(rec);
    if (field(rec.info, CMP_INFO_STATUS_LSB, CMP_INFO_STATUS_WIDTH) != StatusAbort) begin
      tb_error($sformatf("abort before a push: status %0d", field(rec.info, CMP_INFO_STATUS_LSB, CMP_INFO_STATUS_WIDTH)));
    end
    check_job(0, rec);

    // the queued job and the pushed one run untouched
    for (int k = 1; k < 3; k++) begin
      wait_records(1, job_limit(k), $sformatf("job %0d after the abort", jobs[k].job_id));
      if (k == 2) finish_alone(k, $sformatf("job %0d after the abort", jobs[k].job_id));
      else expect_drained(k, $sformatf("job %0d after the abort", jobs[k].job_id));
      pop_record(rec);
      check_job(k, rec);
    end
    for (int k = 3; k < jobs.size(); k++) run_one(k);
  endtask

  task automatic flow_enable_clear();
    /*verilator no_inline_task*/
    record_t         rec;
    logic [31:0]     status;
    int unsigned     count;
    longint unsigned rows_out[3];
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    push_job(0);
    push_job(1);
    wait_rows(4, 1'b0, "disable while running");
    reg_write(CTRL_OFFSET, 32'h0);
    reg_read(STATUS_OFFSET, status);
    if (field(status, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) != 1) begin
      tb_error($sformatf("STATUS %08h after clearing ENABLE, expected one job queued", status));
    end

    // the running job completes
    wait_records(1, job_limit(0), "running job with ENABLE clear");
    finish_alone(0, "running job with ENABLE clear");
    pop_record(rec);
    check_job(0, rec);

    // the queued job waits
    for (int s = 0; s < 3; s++) rows_out[s] = stream_count[s];
    repeat (4000) @(posedge clk);
    cmpq_count(count);
    reg_read(STATUS_OFFSET, status);
    if (count != 0 || outstanding[0] != 0 || outstanding[1] != 0 ||
        field(status, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) != 1) begin
      tb_error($sformatf("a job started with ENABLE clear: %0d records, reads outstanding %0d/%0d, STATUS %08h",
                         count, outstanding[0], outstanding[1], status));
    end
    for (int s = 0; s < 3; s++) begin
      if (stream_count[s] != rows_out[s] || stream_q[s].size() != 0) begin
        tb_error($sformatf("stream %s: %0d transfers with ENABLE clear", stream_name(s), stream_count[s] - rows_out[s]));
      end
    end

    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    wait_records(1, job_limit(1), "queued job after ENABLE");
    finish_alone(1, "queued job after ENABLE");
    pop_record(rec);
    check_job(1, rec);
    for (int k = 2; k < jobs.size(); k++) run_one(k);
  endtask

  task automatic flow_abort_idle();
    /*verilator no_inline_task*/
    int unsigned count;
    write_contexts();
    reg_write(CTRL_OFFSET, abort_word(jobs[0].job_id));
    repeat (200) @(posedge clk);
    cmpq_count(count);
    if (count != 0) tb_error("abort with no job running wrote a record");
    reg_expect(IRQ_STATUS_OFFSET, 0, 32'hFFFF_FFFF, "IRQ_STATUS after an idle abort");
    for (int k = 0; k < jobs.size(); k++) begin
      run_one(k);
      abort_no_job(jobs[k].job_id);
    end
  endtask

  task automatic flow_reset_traffic();
    /*verilator no_inline_task*/
    record_t rec;
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    push_job(0);
    wait_rows(8, 1'b1, "reset under traffic");
    $display("reset at cycle %0d with %0d and %0d reads outstanding", cycle, outstanding[0], outstanding[1]);
    reset_dut(6);
    for (int p = 0; p < 2; p++) if (axi_req[p].ar_valid !== 1'b0) tb_error($sformatf("ARVALID %0d after reset", p));
    for (int s = 0; s < 3; s++) if (axis_req[s].tvalid !== 1'b0) tb_error($sformatf("TVALID %s after reset", stream_name(s)));
    if (irq !== 1'b0) tb_error("irq_o high after reset");
    reg_expect(STATUS_OFFSET, STATUS_RESET_FULL, 32'hFFFF_FFFF, "STATUS after reset");
    reg_expect(CMP_INFO_OFFSET, 0, 32'hFFFF_FFFF, "CMP_INFO after reset");
    reg_expect(CTRL_OFFSET, 0, 32'hFFFF_FFFF, "CTRL after reset");
    reg_expect(CTX0_MOD_0_OFFSET, 0, 32'hFFFF_FFFF, "context after reset");
    flow_jobs();
  endtask

  task automatic flow_hold_stream();
    /*verilator no_inline_task*/
    record_t         rec;
    longint unsigned a_mid;
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    sink_hold[1] = 1'b1;
    push_job(0);
    repeat (3000) @(posedge clk);
    a_mid = stream_count[0];
    repeat (1000) @(posedge clk);
    if (stream_count[1] != 0) tb_error("stream B took transfers while held");
    if (stream_count[0] != a_mid || stream_count[2] != a_mid) begin
      tb_error($sformatf("streams A and C kept moving with B held: A %0d then %0d, C %0d",
                         a_mid, stream_count[0], stream_count[2]));
    end
    if (a_mid == 0 || a_mid > OutDepth) tb_error($sformatf("stream A took %0d rows with B held", a_mid));
    $display("stream B held: A and C stopped after %0d rows", a_mid);
    sink_hold[1] = 1'b0;
    wait_records(1, job_limit(0), "job after the hold");
    finish_alone(0, "job after the hold");
    pop_record(rec);
    check_job(0, rec);
    for (int k = 1; k < jobs.size(); k++) run_one(k);
  endtask

  task automatic flow_regs_queue_full();
    /*verilator no_inline_task*/
    logic [31:0] status;
    write_contexts();
    for (int k = 0; k < JobDepth; k++) push_job(k);
    reg_read(STATUS_OFFSET, status);
    if (!status[STATUS_JOBQ_FULL_LSB] || status[STATUS_JOBQ_EMPTY_LSB] || status[STATUS_BUSY_LSB] ||
        field(status, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) != JobDepth) begin
      tb_error($sformatf("STATUS %08h with %0d jobs queued and the engine disabled", status, JobDepth));
    end
    push_job(JobDepth, 1'b1);
    reg_expect(STATUS_OFFSET, JobDepth << STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_MASK, "job count after a refused push");
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    for (int k = 0; k < JobDepth; k++) begin
      record_t rec;
      wait_records(1, job_limit(k), $sformatf("queued job %0d", k));
      if (k == JobDepth - 1) finish_alone(k, $sformatf("queued job %0d", k));
      else expect_drained(k, $sformatf("queued job %0d", k));
      pop_record(rec);
      check_job(k, rec);
    end
    for (int k = JobDepth; k < jobs.size(); k++) run_one(k);
  endtask

  task automatic flow_regs_ctx_named();
    /*verilator no_inline_task*/
    record_t     rec;
    logic [31:0] saved;
    write_contexts();
    push_job(0);
    reg_read(ctx_offset(0), saved);
    reg_write(ctx_offset(0), ~saved, 1'b1);
    reg_write(ctx_offset(0) + 12'h30, 32'h40, 1'b1);
    reg_expect(ctx_offset(0), saved, 32'hFFFF_FFFF, "named context after a refused write");
    reg_expect(ctx_offset(0) + 12'h30, 32'(contexts[0].nbits), 32'hFFFF_FFFF, "named context NBITS");
    reg_write(ctx_offset(2), 32'h1234_5677);
    reg_expect(ctx_offset(2), 32'h1234_5677, 32'hFFFF_FFFF, "context no job names");
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    wait_records(1, job_limit(0), "job 0");
    pop_record(rec);
    check_job(0, rec);
    write_context(0);

    // named while running
    push_job(1);
    wait_rows(stream_count[0] + 1, 1'b0, "context write while running");
    write_context(jobs[1].context_idx, 1'b1);
    wait_records(1, job_limit(1), "job 1");
    pop_record(rec);
    check_job(1, rec);
    write_context(jobs[1].context_idx);
    for (int k = 2; k < jobs.size(); k++) run_one(k);
  endtask

  task automatic flow_regs_flush();
    /*verilator no_inline_task*/
    record_t     rec;
    int unsigned count;
    longint unsigned beats;
    write_contexts();
    for (int k = 0; k < 3; k++) push_job(k);
    reg_write(CTRL_OFFSET, CTRL_FLUSH_MASK);
    reg_expect(STATUS_OFFSET, STATUS_JOBQ_EMPTY_MASK, STATUS_JOBQ_EMPTY_MASK | STATUS_JOBQ_COUNT_MASK,
               "STATUS after a flush");
    reg_write(ctx_offset(0), contexts[0].modulus[31:0]);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    repeat (2000) @(posedge clk);
    cmpq_count(count);
    if (count != 0 || stream_count[0] != 0 || outstanding[0] != 0 || outstanding[1] != 0) begin
      tb_error($sformatf("flushed jobs ran: %0d records, %0d rows", count, stream_count[0]));
    end

    // flush with a job running: the running job completes, the queued one goes
    push_job(0);
    push_job(1);
    wait_rows(1, 1'b0, "flush while running");
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_FLUSH_MASK);
    wait_records(1, job_limit(0), "running job across a flush");
    finish_alone(0, "running job across a flush");
    pop_record(rec);
    check_job(0, rec);
    beats = stream_count[0];
    repeat (3000) @(posedge clk);
    cmpq_count(count);
    if (count != 0 || stream_count[0] != beats) tb_error("a job flushed behind the running one still ran");
    for (int k = 1; k < jobs.size(); k++) run_one(k);
  endtask

  task automatic flow_regs_cmpq_full();
    /*verilator no_inline_task*/
    logic [31:0]     status;
    longint unsigned beats;
    int unsigned     count;
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    for (int k = 0; k < CmpDepth; k++) push_job(k);
    wait_records(CmpDepth, job_limit(0) * CmpDepth, "filling the completion queue");
    reg_read(STATUS_OFFSET, status);
    if (!status[STATUS_CMPQ_FULL_LSB] || field(status, STATUS_CMPQ_COUNT_LSB, STATUS_CMPQ_COUNT_WIDTH) != CmpDepth) begin
      tb_error($sformatf("STATUS %08h with a full completion queue", status));
    end
    push_job(CmpDepth);
    beats = stream_count[0];
    repeat (3000) @(posedge clk);
    reg_read(STATUS_OFFSET, status);
    if (stream_count[0] != beats || outstanding[0] != 0 || outstanding[1] != 0 ||
        field(status, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) != 1) begin
      tb_error($sformatf("a job started with the completion queue full (STATUS %08h)", status));
    end
    for (int k = 0; k <= CmpDepth; k++) begin
      record_t rec;
      wait_records(1, job_limit(k), $sformatf("record %0d", k));
      if (k == CmpDepth) finish_alone(k, "job started after a pop");
      pop_record(rec);
      check_job(k, rec);
    end
    cmpq_count(count);
    if (count != 0) tb_error("records left after popping every job");
  endtask

  task automatic flow_regs_irq();
    /*verilator no_inline_task*/
    record_t     rec;
    int          n = jobs.size();
    logic [31:0] check_bit = HasChecker ? IRQ_STATUS_CHECK_FAIL_MASK : 0;
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);

    // done, masked
    run_one(0);
    reg_expect(IRQ_STATUS_OFFSET, IRQ_STATUS_DONE_MASK, 32'hFFFF_FFFF, "IRQ_STATUS after a clean job");
    if (irq !== 1'b0) tb_error("irq_o high with every cause masked");
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK);
    @(posedge clk);
    if (irq !== 1'b1) tb_error("irq_o low with DONE pending and enabled");
    clear_irq(IRQ_STATUS_DONE_MASK);
    @(posedge clk);
    if (irq !== 1'b0) tb_error("irq_o high after DONE was cleared");
    reg_expect(IRQ_STATUS_OFFSET, 0, 32'hFFFF_FFFF, "IRQ_STATUS after W1C");

    // check failure
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_CHECK_FAIL_MASK);
    run_one(n - 2);
    reg_expect(IRQ_STATUS_OFFSET, IRQ_STATUS_DONE_MASK | check_bit, 32'hFFFF_FFFF, "IRQ_STATUS after a failed check");
    @(posedge clk);
    if (irq !== HasChecker) tb_error("irq_o wrong after a failed check");
    clear_irq(32'hFFFF_FFFF);

    // error
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_ERROR_MASK);
    run_one(n - 1);
    reg_expect(IRQ_STATUS_OFFSET, IRQ_STATUS_DONE_MASK | IRQ_STATUS_ERROR_MASK, 32'hFFFF_FFFF,
               "IRQ_STATUS after an error");
    @(posedge clk);
    if (irq !== 1'b1) tb_error("irq_o low with ERROR pending and enabled");
    clear_irq(IRQ_STATUS_ERROR_MASK);
    @(posedge clk);
    if (irq !== 1'b0) tb_error("irq_o high after ERROR was cleared with DONE masked");
    reg_expect(IRQ_STATUS_OFFSET, IRQ_STATUS_DONE_MASK, 32'hFFFF_FFFF, "IRQ_STATUS keeps DONE");
    reg_write(IRQ_ENABLE_OFFSET, 32'hFFFF_FFFF);
    reg_expect(IRQ_ENABLE_OFFSET, 32'h7, 32'hFFFF_FFFF, "IRQ_ENABLE unused bits");
    @(posedge clk);
    if (irq !== 1'b1) tb_error("irq_o low with DONE pending and every cause enabled");
    clear_irq(32'h7);
    for (int k = 1; k < n - 2; k++) run_one(k);
  endtask

  task automatic flow_regs_access();
    /*verilator no_inline_task*/
    logic [31:0] data;
    record_t     rec;
    write_contexts();

    // identification and build
    reg_expect(CAPS_OFFSET, {8'd0, 8'(CmpDepth), 8'(JobDepth), 4'(Cfg.NumContexts), 2'b0,
                             Cfg.SatChecker, Cfg.WitnessCache}, 32'hFFFF_FFFF, "CAPS");

    // refused accesses
    reg_read(STATUS_OFFSET, data);
    reg_write(STATUS_OFFSET, ~data, 1'b1);
    reg_expect(STATUS_OFFSET, data, 32'hFFFF_FFFF, "STATUS after a refused write");
    reg_write(12'h020, 32'hFFFF_FFFF, 1'b1);
    reg_read(12'h020, data, 1'b1);
    if (data != 0) tb_error("hole read returned data");
    reg_write(CMP_POP_OFFSET, 32'h1, 1'b1);
    reg_read(JOB_PUSH_OFFSET, data);
    if (data != 0) tb_error("JOB_PUSH reads non-zero");
    reg_read(CMP_POP_OFFSET, data);
    if (data != 0) tb_error("CMP_POP reads non-zero");

    // byte strobes and unused bits
    reg_write(NUM_ROWS_OFFSET, 32'hFFFF_FFFF);
    reg_write(NUM_ROWS_OFFSET, 32'h1234_5678, 1'b0, 4'b0101);
    reg_expect(NUM_ROWS_OFFSET, 32'hFF34_FF78, 32'hFFFF_FFFF, "NUM_ROWS after a strobed write");
    reg_write(NUM_ROWS_OFFSET, 32'h0, 1'b0, 4'b0000);
    reg_expect(NUM_ROWS_OFFSET, 32'hFF34_FF78, 32'hFFFF_FFFF, "NUM_ROWS after a write with no strobe");
    reg_write(JOB_CFG_OFFSET, 32'hFFFF_FFFF);
    reg_expect(JOB_CFG_OFFSET, 32'hFFFF_0033, 32'hFFFF_FFFF, "JOB_CFG unused bits");
    reg_write(WIT_LEN_HI_OFFSET, 32'hFFFF_FFFF);
    reg_expect(WIT_LEN_HI_OFFSET, 32'h1, 32'hFFFF_FFFF, "WIT_LEN_HI unused bits");
    reg_write(TAB_LEN_OFFSET, 32'hFFFF_FFFF);
    reg_expect(TAB_LEN_OFFSET, 32'h1F_FFFF, 32'hFFFF_FFFF, "TAB_LEN unused bits");
    reg_write(ctx_offset(3) + 12'h2C, 32'hFFFF_FFFF);
    reg_expect(ctx_offset(3) + 12'h2C, 32'h1, 32'hFFFF_FFFF, "MU_HI unused bits");
    reg_write(ctx_offset(3) + 12'h30, 32'hFFFF_FFFF);
    reg_expect(ctx_offset(3) + 12'h30, 32'h1FF, 32'hFFFF_FFFF, "NBITS unused bits");
    reg_write(CTRL_OFFSET, 32'hFFFF_FFF8);
    reg_expect(CTRL_OFFSET, 32'h0, 32'hFFFF_FFFF, "CTRL unused bits");

    // a push needs a strobe, and the staging registers keep their values
    write_desc(jobs[0]);
    reg_write(JOB_PUSH_OFFSET, 32'h1, 1'b0, 4'b0000);
    reg_expect(STATUS_OFFSET, STATUS_JOBQ_EMPTY_MASK, STATUS_JOBQ_EMPTY_MASK | STATUS_JOBQ_COUNT_MASK,
               "STATUS after a push with no strobe");
    reg_write(JOB_PUSH_OFFSET, 32'h1);
    reg_expect(STATUS_OFFSET, 1 << STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_MASK, "job count after a push");
    reg_expect(NUM_ROWS_OFFSET, jobs[0].num_rows, 32'hFFFF_FFFF, "NUM_ROWS after a push");
    reg_expect(JOB_CFG_OFFSET, job_cfg(jobs[0]), 32'hFFFF_FFFF, "JOB_CFG after a push");
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_ABORT_MASK | CTRL_FLUSH_MASK, 1'b0, 4'b0000);
    reg_expect(CTRL_OFFSET, 0, 32'hFFFF_FFFF, "CTRL after a write with no strobe");
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    reg_expect(CTRL_OFFSET, CTRL_ENABLE_MASK, 32'hFFFF_FFFF, "CTRL after enable");
    wait_records(1, job_limit(0), "job 0");
    reg_expect(STATUS_OFFSET, 32'h0001_0004, 32'hFFFF_FFFF, "STATUS with one record");
    pop_record(rec);
    check_job(0, rec);
    reg_expect(STATUS_OFFSET, STATUS_RESET_FULL, 32'hFFFF_FFFF, "STATUS after the pop");
    reg_expect(CMP_INFO_OFFSET, 0, 32'(1) << CMP_INFO_VALID_LSB, "CMP_INFO VALID with an empty queue");

    // counters hold after the record, and the high half comes from the low half's read
    begin
      longint unsigned first;
      longint unsigned again;
      read_counter(PERF_NONZEROS_LO_OFFSET, first);
      repeat (50) @(posedge clk);
      read_counter(PERF_NONZEROS_LO_OFFSET, again);
      if (first != again || first == 0) tb_error($sformatf("PERF_NONZEROS %0d then %0d after the job", first, again));
      read_counter(PERF_CYCLES_LO_OFFSET, first);
      if (first == 0) tb_error("PERF_CYCLES is 0 after a job");
    end
    for (int k = 1; k < jobs.size(); k++) run_one(k);
  endtask

  task automatic flow_regs_sweep();
    /*verilator no_inline_task*/
    ksv_reg_sweep sweep = new(host, !Cfg.WitnessCache);
    sweep.run();
    if (sweep.checks == 0) tb_error("register sweep made no check");
    if (sweep.errors != 0) tb_error($sformatf("register sweep: %0d errors", sweep.errors));
    flow_jobs();
  endtask

  // Jobs of 2^32 - 1 rows, one ended by an abort with the output held and one by an error
  task automatic flow_rows_max();
    /*verilator no_inline_task*/
    record_t rec;
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    if (jobs.size() != 3 || jobs[0].num_rows != 32'hFFFF_FFFF) tb_error("rows_max needs two long jobs and a short one");

    hold_sinks(1'b1);
    push_job(0);
    repeat (6000) @(posedge clk);
    abort_running_job(0);
    repeat (200) @(posedge clk);
    hold_sinks(1'b0);
    wait_records(1, job_limit(0), "abort of a job of 2^32 - 1 rows");
    finish_alone(0, "abort of a job of 2^32 - 1 rows");
    pop_record(rec);
    if (record_status(rec) != StatusAbort || rec.row > OutDepth) begin
      tb_error($sformatf("job of 2^32 - 1 rows: status %0d row %0d, expected ABORT at or below row %0d",
                         record_status(rec), rec.row, OutDepth));
    end
    check_job(0, rec);
    for (int k = 1; k < jobs.size(); k++) run_one(k);
  endtask

  task automatic read_counters(logic [11:0] low_bits, output longint unsigned value[string]);
    /*verilator no_inline_task*/
    value.delete();
    read_counter(PERF_CYCLES_LO_OFFSET | low_bits, value["CYCLES"]);
    read_counter(PERF_NONZEROS_LO_OFFSET | low_bits, value["NONZEROS"]);
    read_counter(PERF_WIT_READS_LO_OFFSET | low_bits, value["WIT_READS"]);
    read_counter(PERF_CACHE_LOOKUPS_LO_OFFSET | low_bits, value["CACHE_LOOKUPS"]);
    read_counter(PERF_CACHE_HITS_LO_OFFSET | low_bits, value["CACHE_HITS"]);
    read_counter(PERF_CACHE_MERGES_LO_OFFSET | low_bits, value["CACHE_MERGES"]);
    read_counter(PERF_COEF_LOOKUPS_LO_OFFSET | low_bits, value["COEF_LOOKUPS"]);
    read_counter(PERF_COEF_MISSES_LO_OFFSET | low_bits, value["COEF_MISSES"]);
    read_counter(PERF_OUT_STALLS_LO_OFFSET | low_bits, value["OUT_STALLS"]);
  endtask

  function automatic void counter_bounds(string job, longint unsigned value[string], string name,
                                         longint unsigned low, longint unsigned high);
    /*verilator no_inline_task*/
    if (value[name] < low || value[name] > high) begin
      tb_error($sformatf("%s: PERF_%s %0d, expected %0d to %0d", job, name, value[name], low, high));
    end
  endfunction

  // Run job k alone and check its counters against the model and the transfers seen
  task automatic counted_job(int k);
    /*verilator no_inline_task*/
    record_t         rec;
    ksv_tb_result    exp = ksv_tb_model::run(jobs[k], contexts[jobs[k].context_idx]);
    longint unsigned value[string];
    longint unsigned again[string];
    longint unsigned reads_before = witness_reads;
    longint unsigned table_before = table_reads;
    longint unsigned push_cycle;
    longint unsigned first_ar;
    longint unsigned reads;
    longint unsigned fills;
    bit              ok = exp.status_mask == (1 << StatusOk);
    string           name = $sformatf("job %0d", jobs[k].job_id);
    logic [31:0]     info;

    push_job(k);
    push_cycle = host.last_access_cycle;
    while (last_ar0_cycle < push_cycle && cycle <= push_cycle + 100) @(posedge clk);
    first_ar = last_ar0_cycle >= push_cycle ? last_ar0_cycle : push_cycle;
    wait_records(1, job_limit(k), name);
    expect_drained(k, name);
    expect_returned_before_irq(k, push_cycle, name);
    reg_read(CMP_INFO_OFFSET, info);
    read_counters(12'(k % 4), value);
    reads = witness_reads - reads_before;
    fills = table_reads - table_before;

    counter_bounds(name, value, "WIT_READS", reads, reads);
    counter_bounds(name, value, "OUT_STALLS", port_stalls(), port_stalls());
    if (irq_rise_cycle <= push_cycle) tb_error($sformatf("%s: irq_o did not rise", name));
    if (jobs[k].num_rows == 0) begin
      counter_bounds(name, value, "CYCLES", 1, irq_rise_cycle - push_cycle + 2);
      foreach (value[counter]) if (counter != "CYCLES") counter_bounds(name, value, counter, 0, 0);
    end else begin
      counter_bounds(name, value, "CYCLES", last_beat_cycle >= first_ar ? last_beat_cycle - first_ar + 1 : 1,
                     irq_rise_cycle - push_cycle + 2);
    end
    expect_lookup_sum(name, value, field(info, CMP_INFO_STATUS_LSB, CMP_INFO_STATUS_WIDTH));
    if (ok) begin
      counter_bounds(name, value, "NONZEROS", exp.nonzeros, exp.nonzeros);
      counter_bounds(name, value, "COEF_LOOKUPS", exp.table_entries, exp.table_entries);
      counter_bounds(name, value, "COEF_MISSES", fills, exp.table_entries);
      if (fills < exp.table_indices) begin
        tb_error($sformatf("%s: %0d table reads for %0d distinct indices", name, fills, exp.table_indices));
      end
      if (Cfg.WitnessCache) begin
        counter_bounds(name, value, "CACHE_LOOKUPS", exp.nonzeros, exp.nonzeros);
        if (value["WIT_READS"] < exp.witness_lines) begin
          tb_error($sformatf("%s: PERF_WIT_READS %0d below the %0d distinct witness lines", name,
                             value["WIT_READS"], exp.witness_lines));
        end
      end else begin
        counter_bounds(name, value, "WIT_READS", exp.witness_elems, exp.nonzeros);
      end
      // coefficient misses read their own element
      if (knob("coef_miss_reads", 0) != 0 && value["WIT_READS"] < value["COEF_MISSES"]) begin
        tb_error($sformatf("%s: PERF_WIT_READS %0d below PERF_COEF_MISSES %0d", name,
                           value["WIT_READS"], value["COEF_MISSES"]));
      end
    end
    $display("%s: CYCLES %0d NONZEROS %0d WIT_READS %0d CACHE_LOOKUPS %0d CACHE_HITS %0d CACHE_MERGES %0d COEF_LOOKUPS %0d COEF_MISSES %0d OUT_STALLS %0d",
             name, value["CYCLES"], value["NONZEROS"], value["WIT_READS"], value["CACHE_LOOKUPS"], value["CACHE_HITS"],
             value["CACHE_MERGES"], value["COEF_LOOKUPS"], value["COEF_MISSES"], value["OUT_STALLS"]);

    // the counters hold after the record until the next job starts
    pop_record(rec);
    check_job(k, rec);
    clear_irq(32'h7);
    repeat (100) @(posedge clk);
    read_counters(12'h0, again);
    foreach (value[counter]) begin
      if (again[counter] != value[counter]) begin
        tb_error($sformatf("%s: PERF_%s changed from %0d to %0d after the record", name, counter,
                           value[counter], again[counter]));
      end
    end
  endtask

  // Writes without strobes, low address bits and PPROT, then the counters of every job
  task automatic flow_regs_counters();
    /*verilator no_inline_task*/
    logic [31:0] data;
    record_t     rec;
    int          empty_job = -1;
    write_contexts();
    host.pprot = 3'b111;
    for (int k = 0; k < jobs.size(); k++) if (jobs[k].num_rows == 0) empty_job = k;
    if (empty_job < 0) tb_error("regs_counters needs a job of no rows");

    // address errors answer whatever PSTRB holds, refusals only with a strobe
    reg_write(12'h020, 32'hFFFF_FFFF, 1'b1, 4'b0000);
    reg_write(STATUS_OFFSET, 32'hFFFF_FFFF, 1'b1, 4'b0000);
    reg_write(CMP_POP_OFFSET, 32'h1, 1'b0, 4'b0000);
    for (int i = 0; i < JobDepth; i++) push_job(empty_job);
    reg_write(JOB_PUSH_OFFSET, 32'h1, 1'b0, 4'b0000);
    reg_write(JOB_PUSH_OFFSET, 32'h1, 1'b1);
    reg_expect(STATUS_OFFSET, JobDepth << STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_MASK, "job count after pushes on a full queue");
    reg_write(ctx_offset(0), ~contexts[0].modulus[31:0], 1'b0, 4'b0000);
    reg_write(ctx_offset(0), ~contexts[0].modulus[31:0], 1'b1);
    reg_expect(ctx_offset(0), contexts[0].modulus[31:0], 32'hFFFF_FFFF, "named context after writes");

    // PADDR[1:0] is ignored
    reg_read(STATUS_OFFSET | 12'h3, data);
    if (field(data, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) != JobDepth) begin
      tb_error($sformatf("STATUS read with PADDR[1:0] = 3: %08h", data));
    end
    reg_write(NUM_ROWS_OFFSET | 12'h2, 32'h0BAD_F00D);
    reg_expect(NUM_ROWS_OFFSET | 12'h1, 32'h0BAD_F00D, 32'hFFFF_FFFF, "NUM_ROWS written with PADDR[1:0] = 2");
    reg_write(IRQ_ENABLE_OFFSET | 12'h3, IRQ_ENABLE_DONE_MASK);
    reg_expect(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK, 32'hFFFF_FFFF, "IRQ_ENABLE written with PADDR[1:0] = 3");

    // the queued jobs of no rows fill the completion queue
    reg_write(CTRL_OFFSET | 12'h1, CTRL_ENABLE_MASK);
    wait_records(CmpDepth, job_limit(empty_job) * CmpDepth, "jobs of no rows");
    for (int i = 0; i < JobDepth; i++) begin
      pop_record(rec);
      check_job(empty_job, rec);
    end
    reg_write(CMP_POP_OFFSET, 32'h1, 1'b1);
    clear_irq(32'h7);

    for (int k = 0; k < jobs.size(); k++) counted_job(k);
  endtask

`include "dv/top/ksv_tb_flows_iface.sv"

  // MAIN
  bit loaded;

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "unnamed";
    host = new(apb_if);
    load_case();
    loaded = 1'b1;
    cross_check_model();
    repeat (5) @(posedge clk);
    reset_dut(4);
    $display("test %s: %s build, flow %s", name, Cfg.WitnessCache ? "full" : "lite", flow);
    case (flow)
      "jobs":           flow_jobs();
      "queued":         flow_queued();
      "perf":           flow_perf();
      "abort_running":  flow_abort_running();
      "abort_idle":     flow_abort_idle();
      "abort_drain":    flow_abort_drain();
      "abort_push":     flow_abort_push();
      "abort_released": flow_abort_released();
      "abort_other":    flow_abort_other();
      "abort_row0":     flow_abort_row0();
      "abort_end":      flow_abort_end();
      "enable_clear":   flow_enable_clear();
      "reset_traffic":  flow_reset_traffic();
      "hold_stream":    flow_hold_stream();
      "regs_queue_full": flow_regs_queue_full();
      "regs_ctx_named": flow_regs_ctx_named();
      "regs_flush":     flow_regs_flush();
      "regs_cmpq_full": flow_regs_cmpq_full();
      "regs_irq":       flow_regs_irq();
      "regs_access":    flow_regs_access();
      "regs_sweep":     flow_regs_sweep();
      "regs_counters":  flow_regs_counters();
      "rows_max":       flow_rows_max();
      "iface_error_irq": flow_iface_error_irq();
      "iface_irq_race": flow_iface_irq_race();
      "iface_strobe0":  flow_iface_strobe0();
      "iface_strobe_partial": flow_iface_strobe_partial();
      "iface_apb_b2b":  flow_iface_apb_b2b();
      "iface_flush_edge": flow_iface_flush_edge();
      "iface_cmpq_wait": flow_iface_cmpq_wait();
      default:          tb_error({"unknown flow ", flow});
    endcase
    finish_test();
  end

  // WATCHDOG
  initial begin
    longint unsigned limit;
    wait (loaded);
    limit = knob("max_cycles", 1_000_000);
    while (cycle < limit) @(posedge clk);
    tb_error($sformatf("watchdog: %0d cycles", limit));
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
