// Unit testbench of ksv_coef.
module tb_ksv_coef;
  import ksv_pkg::*;
  import tb_coef_pkg::*;

  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam row_t NoKill = 32'hffff_ffff;

  // CONFIGURATION
  // TB_COEF_LINES and TB_COEF_ELEM_WIDTH build the unit with a smaller cache or
  // element. TB_LAYOUT places the layout wrapper, and Cfg repeats the fields
  // that it reduces.
  function automatic ksv_cfg_t tb_cfg();
    ksv_cfg_t cfg = KsvFullCfg;
`ifdef TB_COEF_LINES
    cfg.CoefLines = `TB_COEF_LINES;
`endif
`ifdef TB_COEF_ELEM_WIDTH
    cfg.ElemWidth = `TB_COEF_ELEM_WIDTH;
`endif
`ifdef TB_LAYOUT
    cfg.CoefLines = 128;
    cfg.ElemWidth = 32;
`endif
    return cfg;
  endfunction

  // Element read size: ElemWidth / 8 bytes rounded up to a power of two
  function automatic int unsigned read_shift(int unsigned width);
    int unsigned shift = 0;
    while ((8 << shift) < width) begin
      shift++;
    end
    return shift;
  endfunction

  localparam ksv_cfg_t Cfg = tb_cfg();
  localparam int unsigned Sets = ksv_coef_pkg::coef_sets(Cfg.CoefLines);
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned ElemWidth = Cfg.ElemWidth;
  localparam int unsigned ElemShift = read_shift(ElemWidth);

`ifdef TB_LAYOUT
  `define TB_COEF_UNIT dut.u_unit
`else
  `define TB_COEF_UNIT dut
`endif

  // Fill registers of the unit
`ifdef TB_LAYOUT
  localparam int unsigned Fills = ksv_layout_pkg::CoefFills;
`else
  localparam int unsigned Fills = NumCoefFills;
`endif

  function automatic int unsigned set_of(int unsigned index);
    return int'(ksv_coef_pkg::coef_fold(20'(index), SetBits));
  endfunction

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // The clock starts one unit late so that the reset can drop before its first edge
  initial begin
    clk = 1'b0;
    #1;
    forever #1 clk = ~clk;
  end

  // Drop the reset after time 0, so that every asynchronous reset sees a falling edge before
  // the first clock edge whatever the random initial state.
  initial #1 rst_n = 1'b0;

  // DUT
  ksv_job_t               job;
  logic                   job_start;
  row_t                   kill_row;
  ksv_entry_t             entry;
  logic                   entry_valid;
  logic                   entry_ready;
  axi_rd_req_t            axi_req;
  axi_rd_rsp_t            axi_rsp;
  ksv_centry_t            centry;
  logic                   centry_valid;
  logic                   centry_ready;
  ksv_err_t               err;
  logic                   idle;
  logic                   perf_lookup;
  logic                   perf_miss;
  ksv_fill_result_t       fill_result;
  logic                   fill_result_valid;
  logic             [1:0] release_valid;
  fill_idx_t        [1:0] release_id;

`ifdef TB_LAYOUT
  ksv_coef_pnr dut (
`else
  ksv_coef #(
      .Cfg      (Cfg),
      .axi_req_t(axi_rd_req_t),
      .axi_rsp_t(axi_rd_rsp_t)
  ) dut (
`endif
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .job_i              (job),
      .job_start_i        (job_start),
      .kill_row_i         (kill_row),
      .entry_i            (entry),
      .entry_valid_i      (entry_valid),
      .entry_ready_o      (entry_ready),
      .axi_req_o          (axi_req),
      .axi_rsp_i          (axi_rsp),
      .centry_o           (centry),
      .centry_valid_o     (centry_valid),
      .centry_ready_i     (centry_ready),
      .fill_result_o      (fill_result),
      .fill_result_valid_o(fill_result_valid),
      .fill_release_i     (release_valid),
      .fill_release_id_i  (release_id),
      .err_o              (err),
      .idle_o             (idle),
      .perf_coef_lookup_o (perf_lookup),
      .perf_coef_miss_o   (perf_miss)
  );

  int unsigned table_len;
  int unsigned job_seed;

  tb_coef_axi_mem #(
      .ElemShift(ElemShift)
  ) u_mem (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_i       (axi_req),
      .rsp_o       (axi_rsp),
      .table_base_i(job.desc.table_base),
      .table_len_i (table_len),
      .seed_i      (job_seed)
  );

  // SCOREBOARD
  expect_t         expected         [int unsigned];
  row_t            job_indices      [int unsigned];  // table index to its lowest row
  longint unsigned job_reads_start;
  longint unsigned job_misses_start;
  int unsigned     out_order        [$];  // columns in output order
  int unsigned     next_column;
  int unsigned     sent;
  int unsigned     received;
  int unsigned     table_sent;
  longint unsigned lookups;
  longint unsigned misses;
  ksv_err_t        reports          [$];
  bit              kill_follow;
  int unsigned     in_valid_pct;
  int unsigned     out_ready_pct;

  function automatic void fail(string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "%s", msg);
  endfunction

  function automatic longint unsigned now();
    return u_mem.cycle;
  endfunction

  // GATHER MODEL
  // The testbench takes the place of ksv_gather: it pairs every pending entry
  // with the fill result of its number and generation and releases it later.
  typedef struct {
    bit    valid;
    logic  gen;
    bit    failed;
    elem_t value;
  } result_t;

  result_t results[NumCoefFills];
  held_t held[$];
  int unsigned release_min;
  int unsigned release_max;
  int unsigned release_long_pct;
  int unsigned release_long;
  bit release_stop;  // hold every release back
  bit release_only[int unsigned];  // columns released despite release_stop
  longint unsigned out_cycles[$];
  int unsigned fill_results;
  int unsigned pending_out;
  int unsigned cov_two_releases;
  int unsigned cov_release_before_result;

  function automatic longint unsigned release_delay();
    if ($urandom_range(99) < release_long_pct) begin
      return longint'(release_long);
    end
    return longint'($urandom_range(release_max, release_min));
  endfunction

  function automatic void clear_results();
    foreach (results[fill]) begin
      results[fill] = '{valid: 1'b0, gen: 1'b0, failed: 1'b0, value: '0};
    end
  endfunction

  function automatic void check_value(int unsigned column, elem_t coef, string how);
    if (coef != expected[column].coef) begin
      fail($sformatf(
           "column %0d word %h %s coef %h, expected %h",
           column,
           expected[column].coef_word,
           how,
           coef,
           expected[column].coef
           ));
    end
  endfunction

  // A pending entry is resolved by the result of its own allocation, or
  // discarded when its row is killed
  function automatic void resolve(int unsigned i);
    int unsigned column;
    result_t result;
    column = held[i].column;
    result = results[held[i].fill];
    if (expected[column].row >= kill_row) begin
      if (!result.valid || (result.gen != held[i].gen)) begin
        cov_release_before_result++;
      end
    end else if (!result.valid || (result.gen != held[i].gen)) begin
      return;
    end else if (result.failed) begin
      if (expected[column].kind != KindPoison) begin
        fail($sformatf("column %0d of a good index paired with a failed fill", column));
      end
    end else begin
      if (expected[column].kind != KindTable) begin
        fail($sformatf("column %0d of a failing index paired with data", column));
      end
      check_value(column, result.value, "fill");
    end
    expected[column].done = 1'b1;
    held[i].resolved = 1'b1;
    held[i].due = now() + release_delay();
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      held.delete();
      clear_results();
      release_valid <= '0;
    end else begin
      // Entries leaving ksv_coef
      if (centry_valid && centry_ready) begin
        int unsigned column;
        column = centry.column;
        if (!expected.exists(column)) begin
          fail($sformatf("output column %0d was never sent", column));
        end
        if (expected[column].seen) begin
          fail($sformatf("output column %0d seen twice", column));
        end
        expected[column].seen = 1'b1;
        out_order.push_back(column);
        out_cycles.push_back(now());
        received++;
        if (expected[column].kind == KindRange) begin
          fail($sformatf("column %0d should have been dropped (table range)", column));
        end
        if ((expected[column].kind == KindPoison) && !centry.pending) begin
          fail($sformatf("column %0d of a failing index left with a value", column));
        end
        if ((centry.row != expected[column].row) || (centry.matrix != expected[column].matrix)) begin
          fail($sformatf(
               "column %0d row %0d matrix %0d, expected row %0d matrix %0d",
               column,
               centry.row,
               centry.matrix,
               expected[column].row,
               expected[column].matrix
               ));
        end
        if (centry.is_table != (expected[column].kind inside {KindTable, KindPoison})) begin
          fail($sformatf("column %0d is_table %0d", column, centry.is_table));
        end
        if (centry.pending) begin
          if (centry.coef != '0) begin
            fail($sformatf("pending column %0d carries a value", column));
          end
          expected[column].pending = 1'b1;
          pending_out++;
          held.push_back('{column: column, fill: centry.fill, gen: centry.fill_gen,
                         resolved: 1'b0, due: 0});
        end else begin
          check_value(column, centry.coef, "entry");
          expected[column].done = 1'b1;
        end
      end

      // Fill results, one per allocation, never while the previous allocation is held
      if (fill_result_valid) begin
        fill_idx_t fill;
        fill = fill_result.fill;
        foreach (held[i]) begin
          if ((held[i].fill == fill) && (held[i].gen != fill_result.gen)) begin
            fail($sformatf(
                 "result of fill %0d generation %0d while column %0d of the previous allocation is held",
                 fill,
                 fill_result.gen,
                 held[i].column
                 ));
          end
        end
        if (results[fill].valid && (results[fill].gen == fill_result.gen)) begin
          fail($sformatf("second result of fill %0d generation %0d", fill, fill_result.gen));
        end
        results[fill] = '{
            valid: 1'b1,
            gen: fill_result.gen,
            failed: fill_result.failed,
            value: fill_result.value
        };
        fill_results++;
      end

      foreach (held[i]) begin
        if (!held[i].resolved) begin
          resolve(i);
        end
      end

      // Up to two releases a cycle
      begin
        logic        [1:0] valid;
        fill_idx_t   [1:0] id;
        int unsigned       count;
        valid = '0;
        id    = '0;
        count = 0;
        begin
          for (int i = 0; (i < held.size()) && (count < 2); i++) begin
            if (held[i].resolved && (held[i].due <= now()) && (!release_stop || release_only.exists(
                    held[i].column
                ))) begin
              valid[count] = 1'b1;
              id[count]    = held[i].fill;
              count++;
              held.delete(i);
              i--;
            end
          end
        end
        if (count == 2) begin
          cov_two_releases++;
        end
        release_valid <= valid;
        release_id    <= id;
      end
    end
  end

  // Error reports, optionally followed by kill_row as ksv_regs would
  row_t kill_next;
  row_t kill_delay;

  always @(posedge clk) begin
    if (rst_n) begin
      if (perf_lookup) begin
        lookups++;
      end
      if (perf_miss) begin
        misses++;
        if (!perf_lookup) begin
          fail("miss without a lookup");
        end
      end
      if (err.valid) begin
        reports.push_back(err);
      end
      if (kill_follow) begin
        kill_delay <= (err.valid && (err.row < kill_next)) ? err.row : kill_next;
        kill_next  <= (err.valid && (err.row < kill_next)) ? err.row : kill_next;
        if (kill_delay < kill_row) begin
          kill_row <= kill_delay;
        end
      end
      if (idle && (u_mem.outstanding() != 0)) begin
        fail("idle while a fill is outstanding");
      end
      if (idle && (held.size() != 0)) begin
        fail($sformatf("idle while %0d pending entries are not released", held.size()));
      end
      if (now() > WatchdogCycles) begin
        fail("watchdog expired");
      end
    end
  end

  always @(posedge clk) begin
    centry_ready <= ($urandom_range(99) < out_ready_pct);
  end

  // STIMULUS
  function automatic ksv_entry_t make_entry(row_t row, logic [31:0] word);
    ksv_entry_t e;
    e.row       = row;
    e.matrix    = matrix_e'($urandom_range(2));
    e.column    = next_column;
    e.coef_word = word;
    next_column++;
    return e;
  endfunction

  function automatic void record(ksv_entry_t e);
    expect_t x;
    int unsigned index;
    x.row       = e.row;
    x.matrix    = e.matrix;
    x.coef_word = e.coef_word;
    x.resp      = AxiRespOkay;
    x.seen      = 1'b0;
    x.pending   = 1'b0;
    x.done      = 1'b0;
    index       = e.coef_word[30:0];
    if (!e.coef_word[31]) begin
      x.kind = KindSmall;
      x.coef = small_value(e.coef_word, ElemWidth);
    end else if (index >= table_len) begin
      x.kind = KindRange;
      x.coef = '0;
    end else begin
      x.kind = u_mem.poison.exists(index) ? KindPoison : KindTable;
      if (x.kind == KindPoison) begin
        x.resp = u_mem.poison[index];
      end
      x.coef = at_width(table_value(job_seed, index), ElemWidth);
      table_sent++;
      if (!job_indices.exists(index) || (e.row < job_indices[index])) begin
        job_indices[index] = e.row;
      end
    end
    expected[e.column] = x;
    sent++;
  endfunction

  // The driver presents queued entries, so each cycle assigns the inputs once
  ksv_entry_t  input_q[$];
  int unsigned queued;

  always @(posedge clk) begin
    if (rst_n) begin
      if (entry_valid && entry_ready) begin
        record(entry);
      end
      if (!entry_valid || entry_ready) begin
        if ((input_q.size() != 0) && ($urandom_range(99) < in_valid_pct)) begin
          entry       <= input_q.pop_front();
          entry_valid <= 1'b1;
        end else begin
          entry_valid <= 1'b0;
        end
      end
    end
  end

  task automatic send(ksv_entry_t e);
    input_q.push_back(e);
    queued++;
    while (input_q.size() > 1) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_input();
    while ((input_q.size() != 0) || entry_valid) begin
      @(posedge clk);
    end
  endtask

  function automatic logic [31:0] small_word();
    return {1'b0, 31'($urandom())};
  endfunction

  function automatic logic [31:0] table_word(int unsigned index);
    return {1'b1, 31'(index)};
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic start_job(addr_t base, int unsigned length, int unsigned seed);
    @(posedge clk);
    job                 <= '0;
    job.desc.table_base <= base;
    job.desc.table_len  <= table_len_t'(length);
    job.desc.num_rows   <= NoKill;
    table_len = length;
    job_seed  = seed;
    @(posedge clk);
    job_start <= 1'b1;
    clear_results();
    kill_row   <= NoKill;
    kill_next  <= NoKill;
    kill_delay <= NoKill;
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  // Wait until the unit is idle with every read returned and every entry released
  task automatic drain();
    int unsigned quiet;
    wait_input();
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (idle && (u_mem.outstanding() == 0) && !axi_rsp.r_valid && (held.size() == 0)
          && (release_valid == '0)) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  // Every entry below the final kill_row that is not an error entry left once
  // and got its value, on the entry or from its fill
  function automatic void check_complete();
    int unsigned missing;
    missing = 0;
    foreach (expected[column]) begin
      if (!expected[column].done && (expected[column].row < kill_row)
          && ((expected[column].kind == KindSmall) || (expected[column].kind == KindTable))) begin
        if (missing < 10) begin
          $display("missing column %0d row %0d kind %0d", column, expected[column].row,
                   expected[column].kind);
        end
        missing++;
      end
    end
    if (missing != 0) begin
      fail($sformatf("%0d entries never left", missing));
    end
  endfunction

  // Each report names a row and code that an error entry can produce, and the
  // lowest report is the lowest such row.
  function automatic void check_reports();
    row_t lowest_expected;
    row_t lowest_reported;
    lowest_expected = NoKill;
    lowest_reported = NoKill;
    foreach (expected[column]) begin
      if (((expected[column].kind == KindRange) || (expected[column].kind == KindPoison))
          && (expected[column].row < lowest_expected)) begin
        lowest_expected = expected[column].row;
      end
    end
    foreach (reports[i]) begin
      bit found;
      found = 1'b0;
      foreach (expected[column]) begin
        if (expected[column].row == reports[i].row) begin
          if ((expected[column].kind == KindRange) && (reports[i].code == StatusTableRange)) begin
            found = 1'b1;
          end
          if ((expected[column].kind == KindPoison)
              && (((reports[i].code == StatusTableSlverr)
                   && (expected[column].resp == AxiRespSlverr))
               || ((reports[i].code == StatusTableDecerr)
                   && (expected[column].resp == AxiRespDecerr)))) begin
            found = 1'b1;
          end
        end
      end
      if (!found) begin
        fail($sformatf(
             "report row %0d code %0d matches no error entry", reports[i].row, reports[i].code));
      end
      if (reports[i].row < lowest_reported) begin
        lowest_reported = reports[i].row;
      end
    end
    if (lowest_reported != lowest_expected) begin
      fail($sformatf("lowest reported row %0d, expected %0d", lowest_reported, lowest_expected));
    end
  endfunction

  // Every table index of a job misses at least once and is read at least once,
  // and without a kill every valid table entry is one lookup.
  function automatic void check_job_counts();
    int unsigned live;
    live = 0;
    foreach (job_indices[index]) begin
      if (job_indices[index] < kill_row) begin
        live++;
      end
    end
    if ((misses - job_misses_start) < live) begin
      fail($sformatf("%0d misses for %0d distinct indices", misses - job_misses_start, live));
    end
    if ((u_mem.reads - job_reads_start) < live) begin
      fail($sformatf("%0d reads for %0d distinct indices", u_mem.reads - job_reads_start, live));
    end
    if (u_mem.reads > misses) begin
      fail($sformatf("%0d reads for %0d misses", u_mem.reads, misses));
    end
  endfunction

  function automatic void check_lookup_count();
    longint unsigned valid_table;
    valid_table = 0;
    foreach (expected[column]) begin
      if ((expected[column].kind == KindTable) || (expected[column].kind == KindPoison)) begin
        valid_table++;
      end
    end
    if ((kill_row == NoKill) && (lookups != valid_table)) begin
      fail($sformatf("%0d lookup events for %0d table entries", lookups, valid_table));
    end
  endfunction

  // White-box counts of the cases the tests are meant to reach
  int unsigned cov_alloc;
  int unsigned cov_join;
  int unsigned cov_bypass_return;
  int unsigned cov_bypass_ready;
  int unsigned cov_fail_join;
  int unsigned cov_write_force;
  int unsigned cov_release_held;
  int unsigned cov_input_stall;
  int unsigned cov_head_fail_drop;
  int unsigned cov_head_kill_drop;

  always @(posedge clk) begin
    if (rst_n) begin
      if (`TB_COEF_UNIT.u_fill.alloc) cov_alloc++;
      if (`TB_COEF_UNIT.u_fill.join_fill) cov_join++;
      if (`TB_COEF_UNIT.u_fill.bypass_o && `TB_COEF_UNIT.u_fill.match_returning) cov_bypass_return++;
      if (`TB_COEF_UNIT.u_fill.bypass_o && !`TB_COEF_UNIT.u_fill.match_returning) cov_bypass_ready++;
      if (`TB_COEF_UNIT.u_fill.drop_o) cov_fail_join++;
      if (`TB_COEF_UNIT.give_back && !`TB_COEF_UNIT.head_killed) cov_head_fail_drop++;
      if (`TB_COEF_UNIT.give_back && `TB_COEF_UNIT.head_killed) cov_head_kill_drop++;
      if (`TB_COEF_UNIT.u_lookup.write_force) cov_write_force++;
      if (entry_valid && !entry_ready) cov_input_stall++;
      for (int fill = 0; fill < Fills; fill++) begin
        if ((`TB_COEF_UNIT.u_fill.state_q[fill] == ksv_coef_pkg::FillReady)
            && !`TB_COEF_UNIT.u_fill.write_pending_q[fill] && (`TB_COEF_UNIT.u_fill.count_q[fill] == 0)
            && !`TB_COEF_UNIT.u_fill.free_fill[fill]) begin
          cov_release_held++;
        end
      end
    end
  end

  task automatic finish_test();
    drain();
    check_complete();
    check_reports();
    check_job_counts();
    check_lookup_count();
    $display("cover: alloc %0d join %0d bypass on return %0d bypass from register %0d", cov_alloc,
             cov_join, cov_bypass_return, cov_bypass_ready);
    $display("cover: join failed %0d forced writes %0d release held by lookup %0d input stalls %0d",
             cov_fail_join, cov_write_force, cov_release_held, cov_input_stall);
    $display("cover: dropped at the head on a failed fill %0d on a kill %0d, two releases %0d",
             cov_head_fail_drop, cov_head_kill_drop, cov_two_releases);
    $display("cover: released before the result %0d", cov_release_before_result);
    $display(
        "sent %0d received %0d pending %0d table %0d lookups %0d misses %0d reads %0d results %0d peak reads %0d",
        sent, received, pending_out, table_sent, lookups, misses, u_mem.reads, fill_results,
        u_mem.max_outstanding);
    $display("TEST PASSED");
    $finish;
  endtask

  // SCENARIOS
  task automatic run_mix(int unsigned count, int unsigned table_pct, int unsigned values[$],
                         int unsigned rows_per_entry);
    for (int unsigned i = 0; i < count; i++) begin
      row_t row;
      row = row_t'(queued / rows_per_entry);
      if ($urandom_range(99) < table_pct) begin
        send(make_entry(row, table_word(values[$urandom_range(values.size()-1)])));
      end else begin
        send(make_entry(row, small_word()));
      end
    end
  endtask

  function automatic void random_values(output int unsigned values[$], input int unsigned count,
                                        input int unsigned span);
    bit used[int unsigned];
    values.delete();
    while (values.size() < count) begin
      int unsigned index;
      index = $urandom_range(span - 1);
      if (!used.exists(index)) begin
        used[index] = 1'b1;
        values.push_back(index);
      end
    end
  endfunction

  // Throughput and miss rate after warm-up on one workload
  task automatic run_measured(string name, int unsigned values[$], int unsigned table_pct,
                              int unsigned warm, int unsigned count, real max_miss_rate);
    longint unsigned lookups_start;
    longint unsigned misses_start;
    longint unsigned cycle_start;
    longint unsigned sent_start;
    real             miss_rate;
    real             rate;
    run_mix(warm, table_pct, values, 4);
    drain();
    lookups_start = lookups;
    misses_start  = misses;
    cycle_start   = now();
    sent_start    = sent;
    run_mix(count, table_pct, values, 4);
    wait_input();
    rate = real'(sent - sent_start) / real'(now() - cycle_start);
    drain();
    miss_rate = real'(misses - misses_start) / real'(lookups - lookups_start);
    $display("%s: %0d lookups, miss rate %.4f after warm-up, %.3f entries per cycle", name,
             lookups - lookups_start, miss_rate, rate);
    if (miss_rate > max_miss_rate) begin
      fail($sformatf("%s: miss rate %.4f above %.4f", name, miss_rate, max_miss_rate));
    end
    // With no miss after warm-up every entry hits or is small, so one leaves per cycle
    if ((misses == misses_start) && (rate < 0.99)) begin
      fail($sformatf("%s: %.3f entries per cycle with every lookup hitting", name, rate));
    end
  endtask

  task automatic test_smoke();
    int unsigned values[$];
    random_values(values, 64, 4096);
    run_mix(400, 50, values, 4);
  endtask

  task automatic test_random_mix();
    int unsigned values[$];
    in_valid_pct = 70;
    out_ready_pct = 70;
    u_mem.ar_ready_pct = 60;
    random_values(values, 300, table_len);
    run_mix(6000, 60, values, 3);
    // Rows out of order, which the unit must not rely on
    for (int unsigned i = 0; i < 2000; i++) begin
      send(make_entry(
           row_t'($urandom_range(
               5000
           )),
           ($urandom_range(
               1
           ) != 0) ? table_word(
               values[$urandom_range(299)]) : small_word()
           ));
    end
  endtask

  task automatic test_target(int unsigned table_pct);
    int unsigned values[$];
    random_values(values, 512, 1 << 20);
    run_measured($sformatf("target %0d%%", table_pct), values, table_pct, 8000, 20000, 0.08);
  endtask

  task automatic test_stride();
    int unsigned values[$];
    for (int unsigned k = 0; k < 512; k++) begin
      values.push_back(k * 1024);
    end
    run_measured("stride 1024", values, 100, 6000, 12000, 0.005);
  endtask

  task automatic test_table_range();
    int unsigned values[$];
    random_values(values, 100, table_len);
    for (int unsigned i = 0; i < 3000; i++) begin
      row_t row;
      int unsigned pick;
      row  = row_t'(1000 + i / 3);
      pick = $urandom_range(99);
      if (pick < 3) begin
        case ($urandom_range(
            3
        ))
          0: send(make_entry(row, table_word(table_len)));
          1: send(make_entry(row, table_word(table_len + $urandom_range(1000))));
          2: send(make_entry(row, 32'hffff_ffff));
          default: send(make_entry(row, table_word(32'h0010_0000 + $urandom_range(100))));
        endcase
      end else if (pick < 8) begin
        send(make_entry(row, table_word(table_len - 1)));
      end else if (pick < 60) begin
        send(make_entry(row, table_word(values[$urandom_range(values.size()-1)])));
      end else begin
        send(make_entry(row, small_word()));
      end
    end
  endtask

  // The ends of the index range: a full 2^20 table and an empty one
  task automatic test_table_ends();
    start_job(64'h0000_0005_0000_0000, 1 << 20, 32'h5eed_0005);
    for (int unsigned i = 0; i < 40; i++) begin
      send(make_entry(row_t'(100 + i), table_word((1 << 20) - 1 - (i % 2))));
      send(make_entry(row_t'(100 + i), table_word((1 << 20) + (i % 3))));
      send(make_entry(row_t'(100 + i), 32'hffff_ffff));
      send(make_entry(row_t'(100 + i), small_word()));
    end
    drain();
    start_job(64'h0000_0006_0000_0000, 0, 32'h5eed_0006);
    for (int unsigned i = 0; i < 40; i++) begin
      send(make_entry(row_t'(200 + i), table_word(i)));
      send(make_entry(row_t'(200 + i), small_word()));
    end
    drain();
  endtask

  // Several rows wait on one failing fill, out of row order
  task automatic fill_error_case(int unsigned index, logic [1:0] resp, row_t rows[$]);
    int unsigned first;
    row_t lowest;
    u_mem.poison[index] = resp;
    u_mem.hold[index] = 1'b1;
    first = reports.size();
    lowest = NoKill;
    foreach (rows[i]) begin
      send(make_entry(rows[i], table_word(index)));
      send(make_entry(rows[i], small_word()));
      if (rows[i] < lowest) begin
        lowest = rows[i];
      end
    end
    while (!u_mem.is_held(
        index
    )) begin
      @(posedge clk);
    end
    wait_cycles(20);
    u_mem.release_at(index, now() + 2);
    drain();
    if (reports.size() != first + 1) begin
      fail($sformatf("%0d reports for one failed fill", reports.size() - first));
    end
    if ((reports[first].row != lowest)
        || (reports[first].code != ((resp == AxiRespSlverr) ? StatusTableSlverr
                                                            : StatusTableDecerr))) begin
      fail($sformatf(
           "fill error reported row %0d code %0d, expected row %0d",
           reports[first].row,
           reports[first].code,
           lowest
           ));
    end
  endtask

  task automatic test_fill_errors();
    int unsigned values[$];
    random_values(values, 200, table_len);
    fill_error_case(values[0], AxiRespSlverr, '{50, 20, 35, 20, 61});
    fill_error_case(values[1], AxiRespDecerr, '{90, 70, 80});
    fill_error_case(values[2], AxiRespSlverr, '{7});
    // A lower row meets the failing fill in each cycle around its return
    for (int offset = -8; offset <= 10; offset++) begin
      int unsigned index;
      int unsigned first;
      longint unsigned back;
      row_t lowest;
      index = values[150+offset];
      u_mem.poison[index] = AxiRespDecerr;
      u_mem.hold[index] = 1'b1;
      first = reports.size();
      send(make_entry(row_t'(1000 + 10 * (offset + 8)), table_word(index)));
      while (!u_mem.is_held(
          index
      )) begin
        @(posedge clk);
      end
      back = now() + 16;
      u_mem.release_at(index, back);
      while (now() < back + 64'(offset)) begin
        @(posedge clk);
      end
      send(make_entry(row_t'(995 + 10 * (offset + 8)), table_word(index)));
      drain();
      lowest = NoKill;
      for (int i = first; i < reports.size(); i++) begin
        if (reports[i].row < lowest) begin
          lowest = reports[i].row;
        end
      end
      if ((reports.size() == first) || (lowest != row_t'(995 + 10 * (offset + 8)))) begin
        fail($sformatf(
             "offset %0d: %0d reports, lowest row %0d", offset, reports.size() - first, lowest));
      end
    end
    if (cov_fail_join == 0) begin
      fail("no lookup met a failed fill register");
    end
    // A range error in each cycle around a fill error, below and above its row
    for (int offset = -6; offset <= 6; offset++) begin
      for (int unsigned below = 0; below < 2; below++) begin
        int unsigned index;
        int unsigned first;
        longint unsigned back;
        row_t fill_row;
        row_t range_row;
        row_t lowest;
        index               = values[170+offset+7*below];
        fill_row            = row_t'(3000 + 20 * (offset + 6) + 300 * below);
        range_row           = (below != 0) ? fill_row - 3 : fill_row + 3;
        u_mem.poison[index] = AxiRespSlverr;
        u_mem.hold[index]   = 1'b1;
        first               = reports.size();
        send(make_entry(fill_row, table_word(index)));
        while (!u_mem.is_held(
            index
        )) begin
          @(posedge clk);
        end
        back = now() + 16;
        u_mem.release_at(index, back);
        while (now() < back + 64'(offset)) begin
          @(posedge clk);
        end
        send(make_entry(range_row, table_word(table_len + 5)));
        drain();
        lowest = NoKill;
        for (int i = first; i < reports.size(); i++) begin
          if (reports[i].row < lowest) begin
            lowest = reports[i].row;
          end
        end
        if (lowest != ((below != 0) ? range_row : fill_row)) begin
          fail($sformatf(
               "offset %0d: lowest report %0d for fill row %0d and range row %0d",
               offset,
               lowest,
               fill_row,
               range_row
               ));
        end
      end
    end
    // Random traffic with poisoned indices, including joins after the error
    u_mem.poison[values[3]] = AxiRespSlverr;
    u_mem.poison[values[4]] = AxiRespDecerr;
    u_mem.poison[values[5]] = AxiRespSlverr;
    values = values[3:$];
    run_mix(4000, 70, values, 2);
  endtask

  // Design review DR1: an entry meets the fill of its index in each cycle around the return
  task automatic test_fill_race();
    int unsigned index;
    longint unsigned misses_before;
    longint unsigned lookups_before;
    index = 100;
    for (int offset = -10; offset <= 14; offset++) begin
      longint unsigned back;
      index += 7;
      u_mem.hold[index] = 1'b1;
      send(make_entry(row_t'(index), table_word(index)));
      while (!u_mem.is_held(
          index
      )) begin
        @(posedge clk);
      end
      back = now() + 16;
      u_mem.release_at(index, back);
      while (now() < back + 64'(offset)) begin
        @(posedge clk);
      end
      send(make_entry(row_t'(index), table_word(index)));
      send(make_entry(row_t'(index), table_word(index)));
      drain();
    end
    // Each index was read once and then hit
    lookups_before = lookups;
    misses_before  = misses;
    for (int unsigned i = 0; i < 25; i++) begin
      send(make_entry(row_t'(i), table_word(107 + 7 * i)));
    end
    drain();
    if ((misses != misses_before) || (lookups != lookups_before + 25)) begin
      fail($sformatf(
           "%0d misses in %0d lookups after the race cases",
           misses - misses_before,
           lookups - lookups_before
           ));
    end
    if (u_mem.reads != 25) begin
      fail($sformatf("%0d reads for 25 indices", u_mem.reads));
    end
    if ((cov_join == 0) || (cov_bypass_return == 0) || (cov_bypass_ready == 0)
        || (cov_release_held == 0)) begin
      fail("the sweep missed a join, a bypass or a release held by a lookup");
    end
  endtask

  // Values that fold onto two sets, so fills keep replacing lines that lookups hit
  task automatic test_set_thrash();
    int unsigned values[$];
    for (int unsigned high = 0; high < 12; high++) begin
      for (int unsigned set = 3; set < 5; set++) begin
        int unsigned index;
        index = (high << 8) | (set ^ set_of(high << 8));
        values.push_back(index);
      end
    end
    foreach (values[i]) begin
      if ((set_of(values[i]) != 3) && (set_of(values[i]) != 4)) begin
        fail($sformatf("index %0d folds onto set %0d", values[i], set_of(values[i])));
      end
    end
    u_mem.latency_min = 2;
    u_mem.latency_max = 60;
    out_ready_pct = 80;
    run_mix(6000, 90, values, 3);
  endtask

  function automatic int unsigned free_fills();
    int unsigned count;
    count = 0;
    for (int fill = 0; fill < Fills; fill++) begin
      if (`TB_COEF_UNIT.u_fill.state_q[fill] == ksv_coef_pkg::FillIdle) begin
        count++;
      end
    end
    return count;
  endfunction

  // Held fills: one miss per register takes every register and the next miss stalls
  // the input. Held releases then keep the registers busy after their data returns.
  task automatic test_full_stall();
    int unsigned values[$];
    int unsigned stalls_before;
    int unsigned received_before;
    random_values(values, 40, table_len);
    for (int unsigned i = 0; i < Fills + 8; i++) begin
      u_mem.hold[values[i]] = 1'b1;
    end
    stalls_before = cov_input_stall;
    release_stop  = 1'b1;
    // The misses past the last register wait in S2, S1 and the input slice, the rest
    // at the input
    for (int unsigned i = 0; i < Fills + 8; i++) begin
      input_q.push_back(make_entry(row_t'(i), table_word(values[i])));
      queued++;
    end
    wait_cycles(200);
    if ((free_fills() != 0) || (u_mem.outstanding() != Fills) || (input_q.size() == 0)
        || (pending_out != Fills)) begin
      fail($sformatf(
           "%0d fill registers free, %0d reads and %0d pending entries out with %0d held misses",
           free_fills(),
           u_mem.outstanding(),
           pending_out,
           Fills + 8
           ));
    end
    if (cov_input_stall == stalls_before) begin
      fail("the input never stalled");
    end
    for (int unsigned i = 0; i < Fills; i++) begin
      u_mem.release_at(values[i], now() + 40 + 2 * i);
    end
    // Every fill has returned, but the registers stay busy until their entries are released
    received_before = received;
    wait_cycles(400);
    if ((free_fills() != 0) || (received != received_before) || (fill_results != Fills)) begin
      fail($sformatf(
           "%0d registers free, %0d entries left and %0d results with every release held",
           free_fills(),
           received - received_before,
           fill_results
           ));
    end
    release_stop = 1'b0;
    wait_input();
    for (int unsigned i = Fills; i < Fills + 8; i++) begin
      u_mem.release_at(values[i], now() + 10 + i);
    end
    run_mix(2000, 80, values, 4);
  endtask

  // Small and hitting entries pass a miss whose fill is held
  task automatic test_pass_miss();
    int unsigned values[$];
    int unsigned received_before;
    int unsigned pending_before;
    random_values(values, 9, table_len);
    for (int unsigned i = 1; i < 9; i++) begin
      send(make_entry(0, table_word(values[i])));
    end
    drain();
    u_mem.hold[values[0]] = 1'b1;
    received_before = received;
    pending_before = pending_out;
    send(make_entry(1, table_word(values[0])));
    for (int unsigned i = 0; i < 400; i++) begin
      send(make_entry(
           2, ($urandom_range(1) != 0) ? small_word() : table_word(values[1+$urandom_range(7)])));
    end
    wait_input();
    wait_cycles(20);
    // The miss itself leaves at once without its value
    if ((received - received_before != 401) || (pending_out - pending_before != 1)) begin
      fail($sformatf(
           "%0d of 401 entries left with the miss held, %0d pending",
           received - received_before,
           pending_out - pending_before
           ));
    end
    if (cov_input_stall != 0) begin
      fail($sformatf("%0d input stall cycles behind one miss", cov_input_stall));
    end
    u_mem.release_at(values[0], now() + 3);
  endtask

  // Reference cache for one lookup at a time: tree pseudo-LRU, invalid way first
  int unsigned       ref_tag  [Sets] [4];
  bit                ref_valid[Sets] [4];
  bit          [2:0] ref_plru [Sets];

  function automatic void ref_touch(int unsigned set, int unsigned way);
    if (way < 2) begin
      ref_plru[set][0] = 1'b1;
      ref_plru[set][1] = (way == 0);
    end else begin
      ref_plru[set][0] = 1'b0;
      ref_plru[set][2] = (way == 2);
    end
  endfunction

  function automatic bit ref_lookup(int unsigned index);
    int unsigned set;
    int victim;
    set = set_of(index);
    for (int way = 0; way < 4; way++) begin
      if (ref_valid[set][way] && (ref_tag[set][way] == index)) begin
        ref_touch(set, way);
        return 1'b1;
      end
    end
    victim = -1;
    for (int way = 3; way >= 0; way--) begin
      if (!ref_valid[set][way]) begin
        victim = way;
      end
    end
    if (victim < 0) begin
      victim = ref_plru[set][0] ? (ref_plru[set][2] ? 3 : 2) : (ref_plru[set][1] ? 1 : 0);
    end
    ref_valid[set][victim] = 1'b1;
    ref_tag[set][victim]   = index;
    ref_touch(set, victim);
    return 1'b0;
  endfunction

  // One lookup at a time over three crowded sets, each hit or miss as the reference predicts
  task automatic test_replacement();
    int unsigned values[$];
    for (int unsigned high = 1; high < 8; high++) begin
      for (int unsigned set = 20; set < 23; set++) begin
        values.push_back((high << 12) | (set ^ set_of(high << 12)));
      end
    end
    u_mem.latency_min = 3;
    u_mem.latency_max = 12;
    for (int unsigned i = 0; i < 1500; i++) begin
      int unsigned index;
      longint unsigned misses_before;
      bit hit;
      index = values[$urandom_range(values.size()-1)];
      if ($urandom_range(3) == 0) begin
        index = values[i%values.size()];
      end
      misses_before = misses;
      hit = ref_lookup(index);
      send(make_entry(row_t'(i), table_word(index)));
      drain();
      if ((misses - misses_before) != longint'(!hit)) begin
        fail($sformatf(
             "lookup %0d of index %0d: %0d misses, reference %s",
             i,
             index,
             misses - misses_before,
             hit ? "hit" : "miss"
             ));
      end
    end
  endtask

  // Entries on a held fill leave at once, in lookup order, with its number, and
  // all of them take the one result
  task automatic test_drain_first();
    int unsigned values[$];
    int unsigned waiters[$];
    int unsigned batch[$];
    int unsigned first;
    fill_idx_t fill;
    logic gen;
    random_values(values, 9, table_len);
    for (int unsigned i = 1; i < 9; i++) begin
      send(make_entry(0, table_word(values[i])));
    end
    drain();
    u_mem.hold[values[0]] = 1'b1;
    first = out_order.size();
    for (int unsigned i = 0; i < 90; i++) begin
      batch.push_back(next_column);
      if (i % 3 == 0) begin
        waiters.push_back(next_column);
        send(make_entry(1, table_word(values[0])));
      end else begin
        send(make_entry(
             1, ($urandom_range(1) != 0) ? small_word() : table_word(values[1+$urandom_range(7)])));
      end
    end
    wait_input();
    wait_cycles(20);
    if (out_order.size() - first != 90) begin
      fail($sformatf("%0d of 90 entries left while the fill was held", out_order.size() - first));
    end
    foreach (batch[i]) begin
      if (out_order[first+i] != batch[i]) begin
        fail($sformatf("output %0d is column %0d, sent %0d", i, out_order[first+i], batch[i]));
      end
    end
    if (held.size() != 30) begin
      fail($sformatf("%0d pending entries held for 30 waiters", held.size()));
    end
    fill = held[0].fill;
    gen  = held[0].gen;
    foreach (held[i]) begin
      if ((held[i].fill != fill) || (held[i].gen != gen) || !(held[i].column inside {waiters})) begin
        fail($sformatf(
             "column %0d holds fill %0d generation %0d", held[i].column, held[i].fill, held[i].gen
             ));
      end
    end
    u_mem.release_at(values[0], now() + 5);
    drain();
    foreach (waiters[i]) begin
      if (!expected[waiters[i]].done) begin
        fail($sformatf("waiter column %0d never got its value", waiters[i]));
      end
    end
  endtask

  // Design review DR13: the allocating entry sits in the lookup FIFO behind a
  // held output while its fill fails. It and its join are dropped there, its row
  // is reported, and a later lookup of the index misses and reads again.
  task automatic test_dr13(logic [1:0] resp);
    int unsigned values[$];
    int unsigned index;
    int unsigned first;
    int unsigned alloc_column;
    int unsigned join_column;
    int unsigned later_column;
    int unsigned drops_before;
    longint unsigned misses_before;
    longint unsigned reads_before;
    random_values(values, 9, table_len);
    index = values[0];
    for (int unsigned i = 1; i < 9; i++) begin
      send(make_entry(0, table_word(values[i])));
    end
    drain();
    u_mem.poison[index] = resp;
    u_mem.hold[index] = 1'b1;
    out_ready_pct = 0;
    wait_cycles(3);
    first = reports.size();
    drops_before = cov_head_fail_drop;
    // Two small entries fill the output slice, the rest wait in the lookup FIFO
    send(make_entry(5, small_word()));
    send(make_entry(5, small_word()));
    alloc_column = next_column;
    send(make_entry(10, table_word(index)));
    join_column = next_column;
    send(make_entry(11, table_word(index)));
    send(make_entry(12, small_word()));
    send(make_entry(12, table_word(values[1])));
    wait_input();
    while (!u_mem.is_held(
        index
    )) begin
      @(posedge clk);
    end
    wait_cycles(20);
    if (`TB_COEF_UNIT.lookup_count != 4) begin
      fail($sformatf("%0d entries in the lookup FIFO before the error", `TB_COEF_UNIT.lookup_count));
    end
    u_mem.release_at(index, now() + 2);
    wait_cycles(30);
    if (reports.size() != first + 1) begin
      fail($sformatf("%0d reports for the failed fill", reports.size() - first));
    end
    if ((reports[first].row != 10)
        || (reports[first].code != ((resp == AxiRespSlverr) ? StatusTableSlverr
                                                            : StatusTableDecerr))) begin
      fail($sformatf(
           "failed fill reported row %0d code %0d, expected row 10",
           reports[first].row,
           reports[first].code
           ));
    end
    if (cov_head_fail_drop - drops_before != 2) begin
      fail($sformatf(
           "%0d entries dropped at the head for two on the failed fill",
           cov_head_fail_drop - drops_before
           ));
    end
    out_ready_pct = 100;
    drain();
    if (expected[alloc_column].seen || expected[join_column].seen) begin
      fail("an entry of the failed fill left ksv_coef");
    end
    // The index was never cached, so a later lookup misses and reads it again
    u_mem.poison.delete(index);
    misses_before = misses;
    reads_before  = u_mem.reads;
    later_column  = next_column;
    send(make_entry(20, table_word(index)));
    drain();
    if ((misses != misses_before + 1) || (u_mem.reads != reads_before + 1)) begin
      fail($sformatf(
           "%0d misses and %0d reads for the later lookup",
           misses - misses_before,
           u_mem.reads - reads_before
           ));
    end
    if (!expected[later_column].pending || !expected[later_column].done) begin
      fail("the later lookup did not leave pending and take its fill");
    end
  endtask

  // Design review DR1 on the bypass: one matching lookup in each cycle around the
  // return of a fill. Lookups before it leave pending, later ones take the data.
  // Only the allocation and a lookup that leaves pending count as misses.
  task automatic test_bypass_sweep();
    int unsigned index;
    bit outcome[$];
    int unsigned changes;
    index = 2000;
    for (int offset = -12; offset <= 12; offset++) begin
      longint unsigned back;
      longint unsigned misses_before;
      int unsigned column;
      index += 13;
      misses_before = misses;
      u_mem.hold[index] = 1'b1;
      send(make_entry(row_t'(offset + 20), table_word(index)));
      while (!u_mem.is_held(
          index
      )) begin
        @(posedge clk);
      end
      back = now() + 16;
      u_mem.release_at(index, back);
      while (now() < back + 64'(offset)) begin
        @(posedge clk);
      end
      column = next_column;
      send(make_entry(row_t'(offset + 20), table_word(index)));
      drain();
      if (!expected[column].done) begin
        fail($sformatf("offset %0d: the matching lookup got no value", offset));
      end
      outcome.push_back(expected[column].pending);
      if ((misses - misses_before) != (expected[column].pending ? 2 : 1)) begin
        fail($sformatf("offset %0d: %0d misses for a lookup that left %s", offset,
                       misses - misses_before, expected[column].pending ? "pending" : "as a hit"));
      end
    end
    changes = 0;
    for (int i = 1; i < outcome.size(); i++) begin
      if (outcome[i] != outcome[i-1]) begin
        changes++;
      end
    end
    if (!outcome[0] || outcome[outcome.size()-1] || (changes != 1)) begin
      fail($sformatf("pending outcomes over the sweep %p", outcome));
    end
    if ((cov_bypass_return == 0) || (cov_bypass_ready == 0)) begin
      fail("the sweep missed the bypass in the return cycle or from the register");
    end
  endtask

  // A register number is reused while the entries of its other registers are
  // released late, and its new allocation carries the other generation.
  task automatic test_reuse_late();
    int unsigned values[$];
    int unsigned columns[$];
    int unsigned reuse_column;
    int unsigned late_column;
    fill_idx_t fill;
    logic gen;
    random_values(values, 24, table_len);
    release_stop = 1'b1;
    for (int unsigned i = 0; i < Fills; i++) begin
      columns.push_back(next_column);
      send(make_entry(row_t'(i), table_word(values[i])));
    end
    wait_input();
    while (fill_results != Fills) begin
      @(posedge clk);
    end
    wait_cycles(20);
    // Every register is held by one entry, so the next miss waits
    late_column = next_column;
    send(make_entry(30, table_word(values[Fills])));
    send(make_entry(31, small_word()));
    wait_cycles(300);
    if (expected.exists(late_column) && expected[late_column].seen) begin
      fail("a miss left with every fill register held");
    end
    if (free_fills() != 0) begin
      fail($sformatf("%0d fill registers free with every release held", free_fills()));
    end
    // Release only the entry of values[5]
    fill = 0;
    gen  = 0;
    foreach (held[i]) begin
      if (held[i].column == columns[5]) begin
        fill = held[i].fill;
        gen = held[i].gen;
        held[i].due = now();
        release_only[columns[5]] = 1'b1;
      end
    end
    wait_cycles(40);
    if (!expected[late_column].seen || !expected[late_column].pending) begin
      fail("the waiting miss did not leave when a register was released");
    end
    foreach (held[i]) begin
      if (held[i].column == late_column) begin
        if ((held[i].fill != fill) || (held[i].gen == gen)) begin
          fail($sformatf(
               "the reused register is fill %0d generation %0d after fill %0d generation %0d",
               held[i].fill,
               held[i].gen,
               fill,
               gen
               ));
        end
      end
    end
    reuse_column = next_column;
    send(make_entry(32, table_word(values[Fills])));
    wait_cycles(1000);
    // The other entries are released late, two at a time where they are due together
    release_only.delete();
    release_stop = 1'b0;
    drain();
    if (!expected[late_column].done || !expected[reuse_column].done) begin
      fail("the entries of the reused register got no value");
    end
    if (cov_two_releases == 0) begin
      fail("no cycle carried two releases");
    end
    release_long_pct = 5;
    release_long     = 1500;
    run_mix(3000, 80, values, 3);
  endtask

  // Misses with free registers leave at one entry per cycle between hits and small entries
  task automatic test_miss_rate();
    int unsigned values[$];
    int unsigned burst;
    int unsigned stalls_before;
    int unsigned out_before;
    longint unsigned out_first;
    longint unsigned out_last;
    random_values(values, 30, table_len);
    for (int unsigned i = 0; i < 8; i++) begin
      send(make_entry(0, table_word(values[i])));
    end
    drain();
    u_mem.latency_min = 400;
    u_mem.latency_max = 450;
    stalls_before = cov_input_stall;
    out_before = out_cycles.size();
    burst = 0;
    for (int unsigned i = 0; i < 260; i++) begin
      if ((i % 20) == 7) begin
        input_q.push_back(make_entry(row_t'(1 + i / 4), table_word(values[8+i/20])));
      end else if ((i % 2) == 0) begin
        input_q.push_back(make_entry(row_t'(1 + i / 4), table_word(values[i%8])));
      end else begin
        input_q.push_back(make_entry(row_t'(1 + i / 4), small_word()));
      end
      queued++;
      burst++;
    end
    wait_input();
    wait_cycles(10);
    if (cov_input_stall != stalls_before) begin
      fail($sformatf(
           "%0d input stall cycles with free fill registers", cov_input_stall - stalls_before));
    end
    if (out_cycles.size() - out_before != burst) begin
      fail(
          $sformatf(
          "%0d of %0d entries left before the fills returned", out_cycles.size() - out_before, burst
          ));
    end
    out_first = out_cycles[out_before];
    out_last  = out_cycles[out_cycles.size()-1];
    if (out_last - out_first != longint'(burst - 1)) begin
      fail($sformatf("%0d entries left over %0d cycles", burst, out_last - out_first + 1));
    end
    $display("miss rate: %0d entries with 13 misses left in %0d cycles", burst,
             out_last - out_first + 1);
  endtask

  // Random errors with kill_row following the reports, and output backpressure
  task automatic test_errors_kill();
    int unsigned values[$];
    kill_follow   = 1'b1;
    out_ready_pct = 60;
    in_valid_pct  = 80;
    random_values(values, 302, table_len);
    u_mem.poison[values[300]] = AxiRespSlverr;
    u_mem.poison[values[301]] = AxiRespDecerr;
    for (int unsigned i = 0; i < 6000; i++) begin
      row_t row;
      int unsigned pick;
      row  = row_t'(i / 3);
      pick = $urandom_range(999);
      if ((i > 3000) && (pick < 2)) begin
        send(make_entry(row, table_word(table_len + $urandom_range(50))));
      end else if ((i > 2500) && (pick < 5)) begin
        send(make_entry(row, table_word(values[300+(pick%2)])));
      end else if (pick < 650) begin
        send(make_entry(row, table_word(values[$urandom_range(299)])));
      end else begin
        send(make_entry(row, small_word()));
      end
    end
  endtask

  // Reset in the middle of traffic, then a clean job
  task automatic test_reset_traffic();
    int unsigned values[$];
    random_values(values, 200, table_len);
    out_ready_pct = 70;
    run_mix(1500, 70, values, 3);
    rst_n = 1'b0;
    input_q.delete();
    entry_valid = 1'b0;
    wait_cycles(3);
    expected.delete();
    reports.delete();
    lookups = 0;
    misses  = 0;
    sent    = 0;
    received = 0;
    table_sent = 0;
    rst_n = 1'b1;
    wait_cycles(3);
    if (!idle) begin
      fail("not idle after reset");
    end
    start_job(64'h0000_0003_0000_0040, 1 << 20, 32'h5eed_0004);
    u_mem.reads = 0;
    job_reads_start = 0;
    run_mix(3000, 70, values, 3);
  endtask

  task automatic test_backpressure();
    int unsigned values[$];
    random_values(values, 400, table_len);
    out_ready_pct = 20;
    run_mix(3000, 50, values, 4);
    // Output held for 2,000 cycles: nothing may leave and the input must stall
    wait_input();
    out_ready_pct = 0;
    for (int unsigned i = 0; i < 200; i++) begin
      input_q.push_back(make_entry(
                        row_t'(queued / 4),
                        ($urandom_range(
                            1
                        ) != 0) ? table_word(
                            values[$urandom_range(values.size()-1)]) : small_word()
                        ));
      queued++;
    end
    begin
      int unsigned received_before;
      // centry_ready was drawn one cycle ahead
      wait_cycles(2);
      received_before = received;
      wait_cycles(2000);
      if ((received != received_before) || (input_q.size() == 0)) begin
        fail($sformatf(
             "%0d left and %0d still queued with the output held",
             received - received_before,
             input_q.size()
             ));
      end
    end
    out_ready_pct = 90;
    run_mix(3000, 80, values, 4);
  endtask

  // Kill with fills outstanding, a waiter below kill_row on a fill opened by a killed row
  task automatic test_kill_drain();
    localparam int unsigned KilledMisses = 4;
    int unsigned values[$];
    int unsigned mix_values[$];
    random_values(values, 600 + KilledMisses, table_len);
    mix_values = values[0:599];
    u_mem.latency_min = 250;
    u_mem.latency_max = 300;
    u_mem.hold[values[0]] = 1'b1;
    send(make_entry(55, table_word(values[0])));
    send(make_entry(45, table_word(values[0])));
    run_mix(300, 90, mix_values, 1);

    // The mix takes every register, and at 8 registers the misses after it
    // stall in S2 until after the kill. The killed rows are therefore sent
    // once the mix has left and a register is idle. Their indices are not in
    // the mix, so the first of them allocates.
    wait_input();
    while ((received != sent) || (free_fills() == 0)) begin
      @(posedge clk);
    end

    // Pending entries of killed rows wait in the lookup FIFO behind a held
    // output, once two small entries below the kill fill the output slice
    out_ready_pct = 0;
    wait_cycles(3);
    for (int unsigned i = 0; i < 2; i++) begin
      input_q.push_back(make_entry(51, small_word()));
      queued++;
    end
    for (int unsigned i = 0; i < KilledMisses; i++) begin
      input_q.push_back(make_entry(row_t'(60 + i), table_word(values[600+i])));
      queued++;
    end
    wait_cycles(30);
    kill_row <= 52;
    @(posedge clk);
    $display("kill at row 52 with %0d fills outstanding", u_mem.outstanding());
    if (u_mem.outstanding() < Fills / 2) begin
      fail($sformatf("only %0d fills outstanding at the kill", u_mem.outstanding()));
    end
    wait_cycles(5);
    out_ready_pct = 100;
    if (cov_head_kill_drop == 0) begin
      fail("no pending entry of a killed row was dropped in the lookup FIFO");
    end
    u_mem.release_at(values[0], now() + 5);
    for (int unsigned i = 0; i < 600; i++) begin
      send(make_entry(
           row_t'($urandom_range(
               120
           )),
           ($urandom_range(
               3
           ) != 0) ? table_word(
               values[$urandom_range(599)]) : small_word()
           ));
    end
  endtask

  // A second job with another table at another base must miss everywhere
  task automatic test_second_job();
    int unsigned values[$];
    longint unsigned reads_before;
    random_values(values, 256, 1 << 16);
    run_mix(3000, 100, values, 4);
    drain();
    check_complete();
    start_job(64'h0000_0004_0000_1020, 1 << 16, 32'h5eed_0002);
    reads_before = u_mem.reads;
    run_mix(3000, 100, values, 4);
    drain();
    if (u_mem.reads - reads_before < values.size() / 2) begin
      fail($sformatf("only %0d reads in the second job", u_mem.reads - reads_before));
    end
  endtask

  // MAIN
  initial begin
    string test;
    // A test of a reduced build names the case it runs
    if (!$value$plusargs("case=%s", test) && !$value$plusargs("test=%s", test)) begin
      test = "coef_smoke";
    end
    job              = '0;
    job_start        = 1'b0;
    kill_row         = NoKill;
    kill_next        = NoKill;
    kill_delay       = NoKill;
    entry            = '0;
    entry_valid      = 1'b0;
    centry_ready     = 1'b1;
    in_valid_pct     = 100;
    out_ready_pct    = 100;
    kill_follow      = 1'b0;
    release_min      = 1;
    release_max      = 40;
    release_long_pct = 0;
    release_long     = 3000;
    release_stop     = 1'b0;
    table_len        = 0;
    job_seed         = 0;
    next_column      = 0;
    queued           = 0;
`ifdef TB_LAYOUT
    if (dut.Cfg != Cfg || `TB_COEF_UNIT.NumFills != Fills) begin
      fail("the layout wrapper binds another configuration than Cfg and Fills");
    end
`endif
    $display("CoefLines %0d, ElemWidth %0d, read size %0d bytes, %0d fill registers",
             Cfg.CoefLines, ElemWidth, 1 << ElemShift, Fills);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    // The base sits below a 2^25 boundary, so the fill address carries into the upper bits
    start_job(64'h0000_0001_01ff_f020, 1 << 20, 32'h5eed_0001);

    case (test)
      "coef_smoke":         test_smoke();
      "coef_random_mix":    test_random_mix();
      "coef_target_25":     test_target(25);
      "coef_target_100":    test_target(100);
      "coef_stride_1024":   test_stride();
      "coef_table_range": begin
        test_table_ends();
        start_job(64'h0000_0002_0000_0000, 5000, 32'h5eed_0003);
        test_table_range();
      end
      "coef_fill_errors":   test_fill_errors();
      "coef_fill_race":     test_fill_race();
      "coef_backpressure":  test_backpressure();
      "coef_kill_drain":    test_kill_drain();
      "coef_second_job":    test_second_job();
      "coef_set_thrash":    test_set_thrash();
      "coef_replacement":   test_replacement();
      "coef_drain_first":   test_drain_first();
      "coef_dr13_slverr":   test_dr13(AxiRespSlverr);
      "coef_dr13_decerr":   test_dr13(AxiRespDecerr);
      "coef_bypass_sweep":  test_bypass_sweep();
      "coef_reuse_late":    test_reuse_late();
      "coef_miss_rate":     test_miss_rate();
      "coef_full_stall":    test_full_stall();
      "coef_pass_miss":     test_pass_miss();
      "coef_errors_kill":   test_errors_kill();
      "coef_reset_traffic": test_reset_traffic();
      default:              fail($sformatf("unknown test %s", test));
    endcase
    finish_test();
  end

endmodule
