  // Every flow task here reads and writes module state, which a task kept out of line may
  // do only with the IMPURE check waived.
  /* verilator lint_off IMPURE */

  // IRQ_O LEVEL
  longint unsigned iface_irq_low_cycle;  // last cycle with irq_o low

  always @(posedge clk) if (rst_n && !irq) iface_irq_low_cycle <= cycle;

  task automatic iface_run_job(int k, output record_t rec);
    /*verilator no_inline_task*/
    push_job(k);
    wait_records(1, job_limit(k), $sformatf("job %0d", jobs[k].job_id));
    finish_alone(k, $sformatf("job %0d", jobs[k].job_id));
    pop_record(rec);
    check_job(k, rec);
  endtask

  function automatic logic [31:0] iface_irq_want(record_t rec);
    logic [31:0] want = IRQ_STATUS_DONE_MASK;
    if (record_status(rec) != StatusOk) want |= IRQ_STATUS_ERROR_MASK;
    if (rec.info[CMP_INFO_CHECK_FAIL_LSB]) want |= IRQ_STATUS_CHECK_FAIL_MASK;
    return want;
  endfunction

  // ERROR CODES AND ABORT
  // Every job but the last ends on its own error or cleanly, and the last one is aborted with
  // its output held. Only ERROR is enabled, so irq_o must follow that cause alone.
  task automatic flow_iface_error_irq();
    /*verilator no_inline_task*/
    record_t     rec;
    int unsigned seen = 0;
    int          n = jobs.size();
    write_contexts();
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_ERROR_MASK);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);

    for (int k = 0; k < n - 1; k++) begin
      int unsigned status;
      iface_run_job(k, rec);
      status = record_status(rec);
      seen |= 1 << status;
      reg_expect(IRQ_STATUS_OFFSET, iface_irq_want(rec), 32'hFFFF_FFFF,
                 $sformatf("IRQ_STATUS after a job with status %0d (%s)", status, status_name(status)));
      if (irq !== (status != StatusOk)) begin
        tb_error($sformatf("irq_o %0b after a job with status %0d and only ERROR enabled", irq, status));
      end
      clear_irq(32'h7);
      @(posedge clk);
      if (irq !== 1'b0) tb_error("irq_o high after every cause was cleared");
    end
    if (seen != 32'h3FF) tb_error($sformatf("statuses seen %b, expected OK and codes 1 to 9", seen));

    // abort
    hold_sinks(1'b1);
    push_job(n - 1);
    wait_busy("job to abort");
    repeat (2000) @(posedge clk);
    abort_running_job(n - 1);
    repeat (200) @(posedge clk);
    hold_sinks(1'b0);
    wait_records(1, job_limit(n - 1), "aborted job");
    finish_alone(n - 1, "aborted job");
    pop_record(rec);
    if (record_status(rec) != StatusAbort) tb_error($sformatf("aborted job: status %0d", record_status(rec)));
    check_job(n - 1, rec);
    reg_expect(IRQ_STATUS_OFFSET, IRQ_STATUS_DONE_MASK | IRQ_STATUS_ERROR_MASK, 32'hFFFF_FFFF,
               "IRQ_STATUS after an abort");
    if (irq !== 1'b1) tb_error("irq_o low after an abort with ERROR enabled");
    clear_irq(IRQ_STATUS_ERROR_MASK);
    @(posedge clk);
    if (irq !== 1'b0) tb_error("irq_o high after ERROR was cleared");
  endtask

  // CLEAR IN THE CYCLE OF THE EVENT
  // Job 0 sets DONE and ERROR within a few cycles. Each run of a timed job k follows it, with a
  // write that clears the causes of k moved by one cycle per run across the cycle of k's record.
  // A write before the record makes irq_o fall and rise again, a write after it leaves the
  // causes clear, and exactly one write between those must keep them set with irq_o high.
  task automatic iface_irq_sweep(int k, logic [31:0] bits);
    /*verilator no_inline_task*/
    record_t         rec;
    longint unsigned start;
    longint unsigned span;
    string           outcome[$];
    int              kept = 0;
    int              rose = 0;
    int              cleared = 0;
    string           name = $sformatf("clear of %0h at job %0d's record", bits, jobs[k].job_id);
    reg_write(IRQ_ENABLE_OFFSET, bits);

    // record cycle of job k with its causes clear
    iface_run_job(0, rec);
    clear_irq(32'h7);
    push_job(k);
    start = host.last_access_cycle;
    wait_records(1, job_limit(k), name);
    span = irq_rise_cycle - start;
    pop_record(rec);
    check_job(k, rec);
    if ((iface_irq_want(rec) & bits) != bits) tb_error($sformatf("%s: job %0d sets no cause %0h", name, k, bits));

    for (int delay = -8; delay <= 8; delay++) begin
      longint unsigned write_cycle;
      logic [31:0]     status;
      string           kind;
      iface_run_job(0, rec);
      if (irq !== 1'b1) tb_error($sformatf("%s: irq_o low with the causes set", name));
      push_job(k);
      start = host.last_access_cycle;
      while (longint'(cycle) + 2 < longint'(start + span) + delay) @(posedge clk);
      clear_irq(bits);
      write_cycle = host.last_access_cycle - 1;
      wait_records(1, job_limit(k), name);
      repeat (8) @(posedge clk);
      reg_read(IRQ_STATUS_OFFSET, status);
      status &= bits;
      if (status != 0 && status != bits) begin
        tb_error($sformatf("%s: IRQ_STATUS %0h, causes raised together but left apart", name, status));
      end
      if (status == 0) begin
        kind = "cleared";
        cleared++;
        if (irq !== 1'b0) tb_error($sformatf("%s: irq_o high with the causes clear", name));
      end else if (irq_rise_cycle > write_cycle) begin
        kind = "raised again";
        rose++;
        if (cleared != 0 || kept != 0) tb_error($sformatf("%s: a write kept or cleared the causes before a later one saw them raised again", name));
      end else if (iface_irq_low_cycle < write_cycle) begin
        kind = "kept";
        kept++;
        if (cleared != 0) tb_error($sformatf("%s: a write kept the causes after an earlier one cleared them", name));
      end else begin
        kind = "kept with irq_o low";
        tb_error($sformatf("%s: irq_o fell and never rose, but IRQ_STATUS reads %0h", name, status));
      end
      $display("%s: write %0d cycles from the calibrated record, %s", name,
               longint'(write_cycle) - longint'(start + span), kind);
      pop_record(rec);
      check_job(k, rec);
    end
    if (rose == 0 || cleared == 0) tb_error($sformatf("%s: the writes did not straddle the record (%0d raised again, %0d cleared)", name, rose, cleared));
    if (kept != 1) tb_error($sformatf("%s: %0d writes kept the causes, expected exactly one", name, kept));
    clear_irq(32'h7);
  endtask

  task automatic flow_iface_irq_race();
    /*verilator no_inline_task*/
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    iface_irq_sweep(1, IRQ_STATUS_DONE_MASK);
    iface_irq_sweep(2, IRQ_STATUS_DONE_MASK | IRQ_STATUS_ERROR_MASK);
  endtask

  // WRITES WITHOUT PSTRB[0]
  task automatic flow_iface_strobe0();
    /*verilator no_inline_task*/
    record_t     rec;
    logic [31:0] want;
    logic [15:0] id = jobs[0].job_id;
    logic [31:0] every = CTRL_ENABLE_MASK | CTRL_ABORT_MASK | CTRL_FLUSH_MASK | (32'(id) << CTRL_ABORT_JOB_LSB);
    write_contexts();

    // IRQ_ENABLE
    reg_write(IRQ_ENABLE_OFFSET, 32'hFFFF_FFFF, 1'b0, 4'b1110);
    reg_expect(IRQ_ENABLE_OFFSET, 32'h0, 32'hFFFF_FFFF, "IRQ_ENABLE after a write without PSTRB[0]");

    // CTRL while idle: no enable, so the pushed job stays queued
    push_job(0);
    reg_write(CTRL_OFFSET, every, 1'b0, 4'b1110);
    reg_expect(CTRL_OFFSET, 32'h0, 32'hFFFF_FFFF, "CTRL after a write without PSTRB[0]");
    repeat (500) @(posedge clk);
    reg_expect(STATUS_OFFSET, 1 << STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_MASK | STATUS_BUSY_MASK,
               "STATUS after an enable without PSTRB[0]");
    if (outstanding[0] != 0 || stream_count[0] != 0) tb_error("a job started after an enable without PSTRB[0]");

    // CTRL while job 0 runs and job 1 waits: no disable, abort or flush
    hold_sinks(1'b1);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK, 1'b0, 4'b0001);
    wait_busy("enable with PSTRB[0]");
    push_job(1);
    repeat (1500) @(posedge clk);
    reg_write(CTRL_OFFSET, every & ~CTRL_ENABLE_MASK, 1'b0, 4'b1110);
    reg_write(CTRL_OFFSET, 32'h0, 1'b0, 4'b1110);
    reg_expect(CTRL_OFFSET, CTRL_ENABLE_MASK, 32'hFFFF_FFFF, "CTRL after writes without PSTRB[0] while running");
    reg_expect(STATUS_OFFSET, STATUS_BUSY_MASK | (1 << STATUS_JOBQ_COUNT_LSB), STATUS_JOBQ_COUNT_MASK | STATUS_BUSY_MASK,
               "STATUS after an abort and a flush without PSTRB[0]");
    hold_sinks(1'b0);
    want = 0;
    for (int k = 0; k < 3; k++) begin
      if (k == 2) push_job(2);
      wait_records(1, job_limit(k), $sformatf("job %0d", jobs[k].job_id));

      // Job 1 starts in the cycle after job 0's record, which clears the counters.
      if (k == 0) expect_drained(0, $sformatf("job %0d", jobs[k].job_id));
      else finish_alone(k, $sformatf("job %0d", jobs[k].job_id));
      pop_record(rec);
      check_job(k, rec);
      want |= iface_irq_want(rec);
    end

    // IRQ_STATUS with every cause of the three jobs pending
    if (want != (HasChecker ? 32'h7 : 32'h3)) tb_error($sformatf("the jobs raised causes %0h", want));
    reg_write(IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, 1'b0, 4'b1110);
    reg_expect(IRQ_STATUS_OFFSET, want, 32'hFFFF_FFFF, "IRQ_STATUS after a clear without PSTRB[0]");
    reg_write(IRQ_ENABLE_OFFSET, 32'h7, 1'b0, 4'b0001);
    reg_write(IRQ_ENABLE_OFFSET, 32'h0, 1'b0, 4'b1110);
    reg_expect(IRQ_ENABLE_OFFSET, 32'h7, 32'hFFFF_FFFF, "IRQ_ENABLE after a clear without PSTRB[0]");
    @(posedge clk);
    if (irq !== 1'b1) tb_error("irq_o low with causes pending and enabled");
    reg_write(IRQ_STATUS_OFFSET, 32'h7, 1'b0, 4'b0001);
    reg_expect(IRQ_STATUS_OFFSET, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after a clear with PSTRB[0]");
    @(posedge clk);
    if (irq !== 1'b0) tb_error("irq_o high after every cause was cleared");
  endtask

  // PUSH AND POP ON A PARTIAL STROBE
  task automatic flow_iface_strobe_partial();
    /*verilator no_inline_task*/
    logic [3:0]  strobes[8] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0110, 4'b1001, 4'b1110, 4'b0111};
    int unsigned count;
    record_t     rec;
    write_contexts();
    if (jobs.size() != JobDepth + 1) tb_error("iface_strobe_partial needs one job more than the job queue holds");

    // pushes fill the queue, and a push on the full queue is refused
    for (int k = 0; k < JobDepth; k++) begin
      write_desc(jobs[k]);
      reg_write(JOB_PUSH_OFFSET, 32'h1, 1'b0, strobes[k]);
      reg_expect(STATUS_OFFSET, (k + 1) << STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_MASK,
                 $sformatf("job count after a push with PSTRB %04b", strobes[k]));
    end
    write_desc(jobs[JobDepth]);
    reg_write(JOB_PUSH_OFFSET, 32'h1, 1'b1, 4'b0100);
    reg_expect(STATUS_OFFSET, JobDepth << STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_MASK,
               "job count after a partial-strobe push on a full queue");

    // pops take one record each
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    wait_records(JobDepth, job_limit(0) * JobDepth, "jobs pushed on partial strobes");
    for (int k = 0; k < JobDepth; k++) begin
      reg_read(CMP_INFO_OFFSET, rec.info);
      reg_read(CMP_ROW_OFFSET, rec.row);
      reg_read(CMP_CHECK_ROW_OFFSET, rec.check_row);
      reg_write(CMP_POP_OFFSET, 32'h1, 1'b0, strobes[(k + 3) % 8]);
      cmpq_count(count);
      if (count != JobDepth - 1 - k) begin
        tb_error($sformatf("%0d records after a pop with PSTRB %04b, expected %0d", count, strobes[(k + 3) % 8], JobDepth - 1 - k));
      end
      check_job(k, rec);
    end
    reg_write(CMP_POP_OFFSET, 32'h1, 1'b1, 4'b0010);

    // a partial-strobe push from the staging registers that the refused push left
    reg_write(JOB_PUSH_OFFSET, 32'h0, 1'b0, 4'b1000);
    wait_records(1, job_limit(JobDepth), "job pushed after the refusal");
    finish_alone(JobDepth, "job pushed after the refusal");
    pop_record(rec);
    check_job(JobDepth, rec);
  endtask

  // BACK-TO-BACK APB TRANSFERS
  logic [31:0] iface_want[$];
  logic [31:0] iface_mask[$];
  bit          iface_err[$];

  function automatic void iface_op(logic [11:0] addr, bit write, logic [31:0] data, logic [3:0] strb = 4'hF,
                                   logic [31:0] want = 0, logic [31:0] mask = 0, bit err = 1'b0);
    apb_op_t op;
    op.addr = addr;
    op.write = write;
    op.wdata = data;
    op.strb = strb;
    op.rdata = 'x;
    op.err = 1'bx;
    host.batch.push_back(op);
    iface_want.push_back(want);
    iface_mask.push_back(write ? 32'h0 : mask);
    iface_err.push_back(err);
  endfunction

  function automatic void iface_read(logic [11:0] addr, logic [31:0] want, logic [31:0] mask = 32'hFFFF_FFFF,
                                     bit err = 1'b0);
    iface_op(addr, 1'b0, 32'h0, 4'h0, want, mask, err);
  endfunction

  function automatic void iface_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF, bit err = 1'b0);
    iface_op(addr, 1'b1, data, strb, 0, 0, err);
  endfunction

  function automatic void iface_desc(ksv_desc_t d);
    for (int m = 0; m < NumMatrices; m++) begin
      logic [11:0] base = A_PTR_LO_OFFSET + 12'(m * 'h10);
      iface_write(base, d.matrix[m].ptr_base[31:0]);
      iface_write(base + 12'h4, d.matrix[m].ptr_base[63:32]);
      iface_write(base + 12'h8, d.matrix[m].entry_base[31:0]);
      iface_write(base + 12'hC, d.matrix[m].entry_base[63:32]);
    end
    iface_write(WIT_BASE_LO_OFFSET, d.witness_base[31:0]);
    iface_write(WIT_BASE_HI_OFFSET, d.witness_base[63:32]);
    iface_write(WIT_LEN_LO_OFFSET, d.witness_len[31:0]);
    iface_write(WIT_LEN_HI_OFFSET, 32'(d.witness_len[32]));
    iface_write(NUM_ROWS_OFFSET, d.num_rows);
    iface_write(TAB_BASE_LO_OFFSET, d.table_base[31:0]);
    iface_write(TAB_BASE_HI_OFFSET, d.table_base[63:32]);
    iface_write(TAB_LEN_OFFSET, 32'(d.table_len));
    iface_write(JOB_CFG_OFFSET, job_cfg(d));
  endfunction

  // Run the batch and check every PSLVERR and read against its expectation
  task automatic iface_batch(string what);
    /*verilator no_inline_task*/
    host.run_batch();
    foreach (host.batch[i]) begin
      apb_op_t op = host.batch[i];
      if (op.err !== iface_err[i]) begin
        tb_error($sformatf("%s, transfer %0d (%s %03h): PSLVERR %0b, expected %0b", what, i, op.write ? "write" : "read",
                           op.addr, op.err, iface_err[i]));
      end
      if ((op.rdata & iface_mask[i]) !== (iface_want[i] & iface_mask[i])) begin
        tb_error($sformatf("%s, transfer %0d (read %03h): %08h, expected %08h under mask %08h", what, i, op.addr,
                           op.rdata, iface_want[i], iface_mask[i]));
      end
    end
  endtask

  function automatic void iface_batch_clear();
    host.batch.delete();
    iface_want.delete();
    iface_mask.delete();
    iface_err.delete();
  endfunction

  task automatic flow_iface_apb_b2b();
    /*verilator no_inline_task*/
    record_t recs[2];
    logic [31:0] irq_want;

    // writes, refusals and reads of the same registers in consecutive transfers
    iface_batch_clear();
    iface_read(ID_OFFSET, ID_RESET_FULL);
    iface_write(NUM_ROWS_OFFSET, 32'hFFFF_FFFF);
    iface_read(NUM_ROWS_OFFSET, 32'hFFFF_FFFF);
    iface_write(NUM_ROWS_OFFSET, 32'h1234_5678, 4'b0101);
    iface_read(NUM_ROWS_OFFSET, 32'hFF34_FF78);
    iface_write(12'h020, 32'hFFFF_FFFF, 4'hF, 1'b1);
    iface_read(NUM_ROWS_OFFSET, 32'hFF34_FF78);
    iface_read(12'h020, 32'h0, 32'hFFFF_FFFF, 1'b1);
    iface_write(STATUS_OFFSET, 32'hFFFF_FFFF, 4'hF, 1'b1);
    iface_read(STATUS_OFFSET, STATUS_RESET_FULL);
    iface_write(TAB_LEN_OFFSET, 32'hFFFF_FFFF);
    iface_write(JOB_CFG_OFFSET, 32'hFFFF_FFFF);
    iface_read(TAB_LEN_OFFSET, 32'h1F_FFFF);
    iface_read(JOB_CFG_OFFSET, 32'hFFFF_0033);
    iface_write(CMP_POP_OFFSET, 32'h1, 4'hF, 1'b1);
    iface_read(CMP_POP_OFFSET, 32'h0);
    iface_write(IRQ_ENABLE_OFFSET, 32'h7);
    iface_read(IRQ_ENABLE_OFFSET, 32'h7);
    iface_write(IRQ_ENABLE_OFFSET, 32'h1);
    iface_read(IRQ_ENABLE_OFFSET, 32'h1);
    iface_read(STATUS_OFFSET, STATUS_RESET_FULL);
    iface_batch("register batch");

    // contexts, then two descriptors and pushes, then the enable, back to back
    iface_batch_clear();
    for (int k = 0; k < 4; k++) begin
      if (!context_used[k]) continue;
      for (int w = 0; w < 8; w++) iface_write(ctx_offset(k) + 12'(4 * w), contexts[k].modulus[32*w +: 32]);
      iface_write(ctx_offset(k) + 12'h20, contexts[k].mont_ninv[31:0]);
      iface_write(ctx_offset(k) + 12'h24, contexts[k].mont_ninv[63:32]);
      iface_write(ctx_offset(k) + 12'h28, contexts[k].barrett_mu[31:0]);
      iface_write(ctx_offset(k) + 12'h2C, 32'(contexts[k].barrett_mu[32]));
      iface_write(ctx_offset(k) + 12'h30, 32'(contexts[k].nbits));
      iface_read(ctx_offset(k), contexts[k].modulus[31:0]);
      iface_read(ctx_offset(k) + 12'h30, 32'(contexts[k].nbits));
    end
    for (int k = 0; k < 2; k++) begin
      iface_desc(jobs[k]);
      iface_write(JOB_PUSH_OFFSET, 32'h1);
      iface_read(STATUS_OFFSET, (k + 1) << STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_MASK);
      iface_read(NUM_ROWS_OFFSET, jobs[k].num_rows);
    end
    iface_write(ctx_offset(jobs[0].context_idx), 32'h0, 4'hF, 1'b1);
    iface_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    iface_read(CTRL_OFFSET, CTRL_ENABLE_MASK);
    iface_batch("job batch");

    // both records, popped back to back
    wait_records(2, job_limit(0) + job_limit(1), "jobs pushed back to back");
    expect_drained(0, "jobs pushed back to back");
    expect_drained(1, "jobs pushed back to back");
    iface_batch_clear();
    for (int k = 0; k < 2; k++) begin
      iface_read(CMP_INFO_OFFSET, 0, 0);
      iface_read(CMP_ROW_OFFSET, 0, 0);
      iface_read(CMP_CHECK_ROW_OFFSET, 0, 0);
      iface_write(CMP_POP_OFFSET, 32'h1);
      iface_read(STATUS_OFFSET, (1 - k) << STATUS_CMPQ_COUNT_LSB, STATUS_CMPQ_COUNT_MASK);
    end
    iface_write(CMP_POP_OFFSET, 32'h1, 4'hF, 1'b1);
    iface_read(IRQ_STATUS_OFFSET, 0, 0);
    iface_write(IRQ_STATUS_OFFSET, 32'h7);
    iface_read(IRQ_STATUS_OFFSET, 32'h0);
    iface_batch("record batch");
    for (int k = 0; k < 2; k++) begin
      recs[k].info = host.batch[5 * k].rdata;
      recs[k].row = host.batch[5 * k + 1].rdata;
      recs[k].check_row = host.batch[5 * k + 2].rdata;
      check_job(k, recs[k]);
    end
    irq_want = iface_irq_want(recs[0]) | iface_irq_want(recs[1]);
    if (host.batch[11].rdata !== irq_want) begin
      tb_error($sformatf("IRQ_STATUS %08h after the two jobs, expected %08h", host.batch[11].rdata, irq_want));
    end
    @(posedge clk);
    if (irq !== 1'b0) tb_error("irq_o high after the causes were cleared");
    for (int k = 2; k < jobs.size(); k++) run_one(k);
  endtask

  // FLUSH AROUND A JOB'S END
  // Job 0 runs and job 1 waits behind it, under fixed latency. A flush moved by one cycle per
  // pair across job 0's record removes job 1 while it waits and leaves it alone once it starts.
  task automatic flow_iface_flush_edge();
    /*verilator no_inline_task*/
    record_t         rec;
    longint unsigned start;
    longint unsigned span;
    int              flushed = 0;
    int              ran = 0;
    write_contexts();
    reg_write(IRQ_ENABLE_OFFSET, IRQ_ENABLE_DONE_MASK);
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    if (jobs.size() != 2 || jobs[0].context_idx == jobs[1].context_idx) tb_error("iface_flush_edge needs two jobs on two contexts");

    // pair without a flush
    push_job(0);
    start = host.last_access_cycle;
    push_job(1);
    wait_records(1, job_limit(0), "pair without a flush");
    span = irq_rise_cycle - start;
    wait_records(2, job_limit(0) + job_limit(1), "pair without a flush");
    for (int k = 0; k < 2; k++) begin
      pop_record(rec);
      check_job(k, rec);
    end
    clear_irq(32'h7);

    for (int delay = -10; delay <= 10; delay++) begin
      longint unsigned write_cycle;
      int unsigned     count;
      logic [31:0]     status;
      push_job(0);
      start = host.last_access_cycle;
      push_job(1);
      while (longint'(cycle) + 2 < longint'(start + span) + delay) @(posedge clk);
      reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK | CTRL_FLUSH_MASK);
      write_cycle = host.last_access_cycle - 1;
      reg_read(STATUS_OFFSET, status);
      if (field(status, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) != 0) tb_error($sformatf("STATUS %08h after a flush", status));
      wait_records(1, job_limit(0), "job 0 of a pair with a flush");
      expect_returned_before_irq(0, start, "job 0 of a pair with a flush");
      repeat (span + 2000) @(posedge clk);
      cmpq_count(count);
      pop_record(rec);
      check_job(0, rec);
      if (count == 2) begin
        ran++;
        finish_alone(1, "job 1 after a flush that found it started");
        pop_record(rec);
        check_job(1, rec);
      end else begin
        flushed++;
        if (ran != 0) tb_error("a flush removed job 1 after an earlier flush found it started");
        if (count != 1) tb_error($sformatf("%0d records after a flush", count));
        for (int s = 0; s < 3; s++) begin
          if (stream_q[s].size() != 0) tb_error($sformatf("stream %s: %0d transfers of a flushed job", stream_name(s), stream_q[s].size()));
        end
      end
      if (outstanding[0] != 0 || outstanding[1] != 0) tb_error("reads outstanding after a flush");
      $display("flush %0d cycles from job %0d's calibrated record: job %0d %s", longint'(write_cycle) - longint'(start + span),
               jobs[0].job_id, jobs[1].job_id, count == 2 ? "ran" : "removed");

      // a flushed job no longer names its context
      write_context(jobs[1].context_idx);
      clear_irq(32'h7);
    end
    if (flushed == 0 || ran == 0) tb_error($sformatf("the flushes did not straddle the start of job 1 (%0d removed, %0d ran)", flushed, ran));
  endtask

  // WAIT FOR ROOM IN THE COMPLETION QUEUE
  task automatic iface_expect_waiting(int unsigned queued, string what);
    /*verilator no_inline_task*/
    longint unsigned beats = stream_count[0];
    logic [31:0]     status;
    repeat (2000) @(posedge clk);
    reg_read(STATUS_OFFSET, status);
    if (stream_count[0] != beats || outstanding[0] != 0 || outstanding[1] != 0 || status[STATUS_BUSY_LSB] ||
        !status[STATUS_CMPQ_FULL_LSB] || field(status, STATUS_JOBQ_COUNT_LSB, STATUS_JOBQ_COUNT_WIDTH) != queued) begin
      tb_error($sformatf("%s: STATUS %08h, reads outstanding %0d/%0d, %0d rows out, expected %0d jobs waiting on a full completion queue",
                         what, status, outstanding[0], outstanding[1], stream_count[0] - beats, queued));
    end
  endtask

  task automatic flow_iface_cmpq_wait();
    /*verilator no_inline_task*/
    record_t rec;
    write_contexts();
    reg_write(CTRL_OFFSET, CTRL_ENABLE_MASK);
    if (jobs.size() != CmpDepth + 2) tb_error("iface_cmpq_wait needs two jobs more than the completion queue holds");
    for (int k = 0; k < CmpDepth; k++) push_job(k);
    wait_records(CmpDepth, job_limit(0) * CmpDepth, "filling the completion queue");

    // two jobs wait, and an abort naming the first of them does nothing
    push_job(CmpDepth);
    push_job(CmpDepth + 1);
    iface_expect_waiting(2, "two jobs behind a full queue");
    reg_write(CTRL_OFFSET, abort_word(jobs[CmpDepth].job_id));
    iface_expect_waiting(2, "abort of a waiting job");

    // one pop lets exactly one job run
    pop_record(rec);
    check_job(0, rec);
    wait_busy("job after a pop");
    wait_records(CmpDepth, job_limit(CmpDepth), "job after a pop");
    iface_expect_waiting(1, "job behind a queue filled again");

    for (int k = 1; k < CmpDepth + 2; k++) begin
      if (k == CmpDepth + 1) wait_records(1, job_limit(k), "last job");
      pop_record(rec);
      check_job(k, rec);
    end
    reg_expect(STATUS_OFFSET, STATUS_RESET_FULL, 32'hFFFF_FFFF, "STATUS after every record");
  endtask

  /* verilator lint_on IMPURE */
