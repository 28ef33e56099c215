// Testbench of ksv_coef and ksv_gather joined at their fill interface.
module tb_coef_gather;
  import ksv_pkg::*;
  import tb_coef_pkg::*;

`ifdef TB_LITE
  localparam ksv_cfg_t Cfg = KsvLiteCfg;
`else
  localparam ksv_cfg_t Cfg = KsvFullCfg;
`endif

  localparam longint unsigned WatchdogCycles = 400_000;
  localparam int unsigned Rounds = 96;
  localparam int unsigned WaitLimit = 4000;
  localparam addr_t TableBase = 64'h0000_0003_0000_0000;
  localparam int unsigned TableLen = 4096;
  localparam addr_t WitnessBase = 64'h0000_0005_0000_0000;
  localparam int unsigned WitnessLen = 2048;
  localparam int unsigned NumTags = Cfg.NumTags;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  initial begin
    clk = 1'b0;
    #1;
    forever #1 clk = ~clk;
  end

  // Drop the reset after time 0, so that every asynchronous reset sees a falling edge
  initial #1 rst_n = 1'b0;

  // UNITS
  ksv_job_t               job;
  logic                   job_start;
  row_t                   kill_row;
  ksv_entry_t             entry;
  logic                   entry_valid;
  logic                   entry_ready;
  axi_rd_req_t            table_req;
  axi_rd_rsp_t            table_rsp;
  axi_rd_req_t            wit_req;
  axi_rd_rsp_t            wit_rsp;
  ksv_centry_t            centry;
  logic                   coef_valid;
  logic                   coef_ready;
  logic                   link_valid;
  logic                   gather_ready;
  ksv_fill_result_t       fill_result;
  logic                   fill_result_valid;
  logic             [1:0] fill_release;
  fill_idx_t        [1:0] fill_release_id;
  ksv_err_t               coef_err;
  ksv_err_t               gather_err;
  logic                   coef_idle;
  logic                   gather_idle;
  logic                   small_valid;
  small_coef_t            small_coef;
  elem_t                  small_elem;
  ksv_mul_meta_t          small_meta;
  logic                   mont_valid;
  elem_t                  mont_coef;
  elem_t                  mont_elem;
  ksv_mul_meta_t          mont_meta;
  logic                   small_credit;
  logic                   mont_credit;
  logic                   coef_perf_lookup;
  logic                   coef_perf_miss;
  logic                   perf_wit_read;
  logic                   perf_cache_lookup;
  logic                   perf_cache_hit;
  logic                   perf_cache_merge;

  ksv_coef #(
      .Cfg      (Cfg),
      .axi_req_t(axi_rd_req_t),
      .axi_rsp_t(axi_rd_rsp_t)
  ) u_coef (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .job_i              (job),
      .job_start_i        (job_start),
      .kill_row_i         (kill_row),
      .entry_i            (entry),
      .entry_valid_i      (entry_valid),
      .entry_ready_o      (entry_ready),
      .axi_req_o          (table_req),
      .axi_rsp_i          (table_rsp),
      .centry_o           (centry),
      .centry_valid_o     (coef_valid),
      .centry_ready_i     (coef_ready),
      .fill_result_o      (fill_result),
      .fill_result_valid_o(fill_result_valid),
      .fill_release_i     (fill_release),
      .fill_release_id_i  (fill_release_id),
      .err_o              (coef_err),
      .idle_o             (coef_idle),
      .perf_coef_lookup_o (coef_perf_lookup),
      .perf_coef_miss_o   (coef_perf_miss)
  );

  ksv_gather #(
      .Cfg      (Cfg),
      .axi_req_t(axi_rd_req_t),
      .axi_rsp_t(axi_rd_rsp_t)
  ) u_gather (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .job_i              (job),
      .job_start_i        (job_start),
      .kill_row_i         (kill_row),
      .centry_i           (centry),
      .centry_valid_i     (link_valid),
      .centry_ready_o     (gather_ready),
      .fill_result_i      (fill_result),
      .fill_result_valid_i(fill_result_valid),
      .fill_release_o     (fill_release),
      .fill_release_id_o  (fill_release_id),
      .axi_req_o          (wit_req),
      .axi_rsp_i          (wit_rsp),
      .small_valid_o      (small_valid),
      .small_coef_o       (small_coef),
      .small_elem_o       (small_elem),
      .small_meta_o       (small_meta),
      .mont_valid_o       (mont_valid),
      .mont_coef_o        (mont_coef),
      .mont_elem_o        (mont_elem),
      .mont_meta_o        (mont_meta),
      .small_credit_i     (small_credit),
      .mont_credit_i      (mont_credit),
      .err_o              (gather_err),
      .idle_o             (gather_idle),
      .perf_wit_read_o    (perf_wit_read),
      .perf_cache_lookup_o(perf_cache_lookup),
      .perf_cache_hit_o   (perf_cache_hit),
      .perf_cache_merge_o (perf_cache_merge)
  );

  int unsigned job_seed;

  tb_coef_axi_mem #(
      .ElemShift(5)
  ) u_mem (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_i       (table_req),
      .rsp_o       (table_rsp),
      .table_base_i(job.desc.table_base),
      .table_len_i (TableLen),
      .seed_i      (job_seed)
  );

  function automatic void fail(string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "%s", msg);
  endfunction

  function automatic longint unsigned now();
    return u_mem.cycle;
  endfunction

  // LINK HOLD
  // The scenario can hold the link between the units, as a busy ksv_gather
  // would. The hold changes only while no offer is waiting, so the offer on
  // the ksv_gather side never drops without a handshake.
  logic link_block;
  logic link_held;

  assign link_valid = coef_valid && !link_held;
  assign coef_ready = gather_ready && !link_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_held <= 1'b0;
    end else if (!(link_valid && !gather_ready)) begin
      link_held <= link_block;
    end
  end

  // WITNESS MEMORY
  // Each 32-byte slot is a hash of its address and the job. Reads return in
  // any order once due, and a column can be given its own latency.
  typedef struct {
    bit              valid;
    addr_t           addr;
    logic [2:0]      size;
    longint unsigned due;
  } wit_read_t;

  wit_read_t   wit_reads      [NumTags];
  int unsigned wit_latency    [int unsigned];  // column to latency in cycles
  int unsigned wit_outstanding;

  function automatic elem_t wit_image(addr_t addr);
    elem_t value;
    for (int word = 0; word < 4; word++) begin
      value[64*word+:64] = mix64((addr >> 5) ^ (64'(job_seed) << 32) ^ (64'(word) << 61));
    end
    return value;
  endfunction

  function automatic elem_t element(col_t column);
    return wit_image(WitnessBase + 64'(column) * 32);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wit_rsp <= '0;
      foreach (wit_reads[id]) begin
        wit_reads[id].valid = 1'b0;
      end
      wit_outstanding = 0;
    end else begin
      int due[$];

      due.delete();
      if (wit_req.ar_valid && wit_rsp.ar_ready) begin
        int unsigned id;
        int unsigned column;
        int unsigned latency;
        id = int'(wit_req.ar.id);
        if (id >= NumTags) begin
          fail($sformatf("witness ARID %0d out of range", id));
        end
        if (wit_reads[id].valid) begin
          fail($sformatf("witness ARID %0d reused while in flight", id));
        end
        if ((wit_req.ar.len != 0) || (wit_req.ar.burst != AxiBurstIncr)
            || !(wit_req.ar.size inside {3'd5, 3'd6})
            || (!Cfg.WitnessCache && (wit_req.ar.size != 3'd5))) begin
          fail($sformatf("witness AR len %0d size %0d burst %0d", wit_req.ar.len,
                         wit_req.ar.size, wit_req.ar.burst));
        end
        if ((wit_req.ar.addr < WitnessBase)
            || (wit_req.ar.addr + (64'd1 << wit_req.ar.size) > WitnessBase + 64'(WitnessLen) * 32)
            || ((wit_req.ar.addr & ((64'd1 << wit_req.ar.size) - 1)) != 0)) begin
          fail($sformatf("witness read at %h", wit_req.ar.addr));
        end
        column  = int'((wit_req.ar.addr - WitnessBase) >> 5);
        latency = $urandom_range(30, 10);
        for (int slot = 0; slot < (1 << (wit_req.ar.size - 5)); slot++) begin
          if (wit_latency.exists(column + slot)) begin
            latency = wit_latency[column+slot];
          end
        end
        wit_reads[id] = '{valid: 1'b1, addr: wit_req.ar.addr, size: wit_req.ar.size,
                          due: now() + 64'(latency)};
        wit_outstanding++;
      end
      wit_rsp.ar_ready <= 1'b1;

      if (!wit_req.r_ready) begin
        fail("witness RREADY low");
      end
      foreach (wit_reads[id]) begin
        if (wit_reads[id].valid && (wit_reads[id].due <= now())) begin
          due.push_back(id);
        end
      end
      if (due.size() == 0) begin
        wit_rsp.r_valid <= 1'b0;
      end else begin
        int     id;
        axi_r_t r;
        addr_t  beat;
        id   = due[$urandom_range(due.size()-1)];
        beat = {wit_reads[id].addr[AddrBits-1:6], 6'b0};
        r    = '0;
        r.id = AxiIdBits'(id);
        r.last = 1'b1;
        r.resp = AxiRespOkay;
        r.data = {16{$urandom()}};
        for (int slot = 0; slot < 2; slot++) begin
          addr_t slot_addr;
          slot_addr = beat + 64'(slot) * 32;
          if ((slot_addr >= wit_reads[id].addr)
              && (slot_addr < wit_reads[id].addr + (64'd1 << wit_reads[id].size))) begin
            r.data[256*slot+:256] = wit_image(slot_addr);
          end
        end
        wit_rsp.r       <= r;
        wit_rsp.r_valid <= 1'b1;
        wit_reads[id].valid = 1'b0;
        wit_outstanding--;
      end
    end
  end

  // MULTIPLIER CREDITS
  longint unsigned small_due[$];
  longint unsigned mont_due [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      small_credit <= 1'b0;
      mont_credit  <= 1'b0;
      small_due.delete();
      mont_due.delete();
    end else begin
      if (small_valid) begin
        small_due.push_back(now() + 64'($urandom_range(8, 1)));
      end
      if (mont_valid) begin
        mont_due.push_back(now() + 64'($urandom_range(8, 1)));
      end
      small_credit <= (small_due.size() != 0) && (small_due[0] <= now());
      if ((small_due.size() != 0) && (small_due[0] <= now())) begin
        void'(small_due.pop_front());
      end
      mont_credit <= (mont_due.size() != 0) && (mont_due[0] <= now());
      if ((mont_due.size() != 0) && (mont_due[0] <= now())) begin
        void'(mont_due.pop_front());
      end
    end
  end

  // SCOREBOARD
  // Every pair is keyed by row, matrix, path, coefficient and element. A pair
  // of a failed fill has no valid coefficient, so its entry is never expected.
  int unsigned expected  [string];
  row_t        key_row   [string];
  ksv_err_t    reports   [$];
  int unsigned dispatched;

  function automatic string pair_key(row_t row, matrix_e matrix, logic is_table, elem_t coef,
                                     elem_t elem);
    return $sformatf("%0d/%0d/%0d/%h/%h", row, matrix, is_table, coef, elem);
  endfunction

  function automatic void check_pair(string path, row_t row, matrix_e matrix, logic is_table,
                                     elem_t coef, elem_t elem);
    string key;
    key = pair_key(row, matrix, is_table, coef, elem);
    dispatched++;
    if (!expected.exists(key) || (expected[key] == 0)) begin
      fail($sformatf("%s pair row %0d matrix %0d coef %h elem %h matches no entry", path, row,
                     matrix, coef, elem));
    end
    expected[key]--;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (small_valid) begin
        check_pair("ksv_small", small_meta.row, small_meta.matrix, 1'b0,
                   ElemBits'(signed'(small_coef)), small_elem);
      end
      if (mont_valid) begin
        check_pair("ksv_mont", mont_meta.row, mont_meta.matrix, 1'b1, mont_coef, mont_elem);
      end
    end
  end

  // JOB CONTROL MODEL
  // Reports lower the kill row two cycles later, the slowest the job control may be
  logic report_q;
  row_t report_row_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      report_q <= 1'b0;
      kill_row <= '0;
    end else if (job_start) begin
      report_q <= 1'b0;
      kill_row <= job.desc.num_rows;
    end else begin
      row_t lowest;
      lowest = kill_row;
      if (coef_err.valid) begin
        reports.push_back(coef_err);
        if (coef_err.row < lowest) lowest = coef_err.row;
      end
      if (gather_err.valid) begin
        reports.push_back(gather_err);
        if (gather_err.row < lowest) lowest = gather_err.row;
      end
      report_q     <= coef_err.valid || gather_err.valid;
      report_row_q <= lowest;
      if (report_q && (report_row_q < kill_row)) begin
        kill_row <= report_row_q;
      end
      if (now() > WatchdogCycles) begin
        fail("watchdog expired");
      end
    end
  end

  // PORT 0 READS
  int unsigned table_reads[int unsigned];  // reads of each table index in the job

  always @(posedge clk) begin
    if (rst_n && table_req.ar_valid && table_rsp.ar_ready) begin
      int unsigned index;
      index = int'((table_req.ar.addr - TableBase) >> 5);
      table_reads[index] = table_reads.exists(index) ? table_reads[index] + 1 : 1;
    end
  end

  function automatic int unsigned reads_of(int unsigned index);
    return table_reads.exists(index) ? table_reads[index] : 0;
  endfunction

  function automatic bit reported(row_t row);
    foreach (reports[i]) begin
      if (reports[i].row == row) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // CASES REACHED
  // Read from the design only to show that the rounds reached the sequence
  // they are written for, never to decide a pass.
  typedef struct {
    fill_idx_t       fill;
    logic            gen;
    row_t            row;
    longint unsigned idle_cycles;  // cycles the register was free before this allocation
  } alloc_t;

  alloc_t          allocs        [$];

  // Three allocations of one register, the third with the first's generation
  function automatic bit one_register();
    return (allocs.size() == 3) && (allocs[0].fill == allocs[1].fill)
        && (allocs[1].fill == allocs[2].fill) && (allocs[0].gen == allocs[2].gen)
        && (allocs[0].gen != allocs[1].gen);
  endfunction

  longint unsigned freed_at      [NumCoefFills];
  logic            was_busy      [NumCoefFills];
  int unsigned     cov_previous_result;  // third allocation's tag returned over the second's result
  int unsigned     cov_own_result;  // third allocation's tag returned over its own result
  int unsigned     cov_woken;  // third allocation's tag woken by its own result
  int unsigned     cov_head_drop;
  int unsigned     cov_head_kill;
  int unsigned     cov_head_return;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (was_busy[fill]) begin
        was_busy[fill] = 1'b0;
        freed_at[fill] = 0;
      end
    end else begin
      for (int fill = 0; fill < NumCoefFills; fill++) begin
        logic busy;
        busy = (u_coef.u_fill.state_q[fill] != ksv_coef_pkg::FillIdle);
        if (was_busy[fill] && !busy) begin
          freed_at[fill] = now();
        end
        was_busy[fill] = busy;
      end
      if (u_coef.u_fill.alloc) begin
        fill_idx_t fill;
        fill = u_coef.u_fill.alloc_id;
        allocs.push_back('{fill: fill, gen: !u_coef.u_fill.gen_q[fill],
                           row: u_coef.u_fill.miss_row_i, idle_cycles: now() - freed_at[fill]});
      end
      if (u_coef.give_back && (u_coef.lookup_head.row == 2)) begin
        if (u_coef.head_killed) cov_head_kill++;
        else cov_head_drop++;
        if (u_coef.u_fill.ret_valid_q && u_coef.u_fill.ret_err_q) cov_head_return++;
      end
      if (u_gather.u_fill.ret_i && one_register()
          && (u_gather.u_fill.ret_fill_i == allocs[2].fill)
          && (u_gather.u_fill.ret_gen_i == allocs[2].gen)) begin
        if (u_gather.u_fill.ret_ready_o) begin
          cov_own_result++;
        end else if (u_gather.u_fill.buf_valid_q[allocs[2].fill]
                     && (u_gather.u_fill.buf_gen_q[allocs[2].fill] == allocs[1].gen)) begin
          cov_previous_result++;
        end
      end
      if (u_gather.u_fill.arrive_q && one_register()
          && (u_gather.u_fill.arrival_q.fill == allocs[2].fill)
          && (u_gather.u_fill.arrival_q.gen == allocs[2].gen)
          && ((u_gather.u_fill.match & u_gather.u_fill.wait_q) != '0)) begin
        cov_woken++;
      end
    end
  end

  // STIMULUS
  ksv_entry_t input_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
    end else if (!entry_valid || entry_ready) begin
      if (input_q.size() != 0) begin
        entry       <= input_q.pop_front();
        entry_valid <= 1'b1;
      end else begin
        entry_valid <= 1'b0;
      end
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until(longint unsigned cycle);
    while (now() < cycle) @(posedge clk);
  endtask

  function automatic void send_small(row_t row, matrix_e matrix, col_t column);
    logic [31:0] word;
    string key;
    word = {1'b0, 31'($urandom())};
    input_q.push_back('{row: row, matrix: matrix, column: column, coef_word: word});
    key = pair_key(row, matrix, 1'b0, small_value(word, ElemBits), element(column));
    expected[key] = expected.exists(key) ? expected[key] + 1 : 1;
    key_row[key] = row;
  endfunction

  // A table entry whose fill fails is sent without an expected pair
  function automatic void send_table(row_t row, matrix_e matrix, col_t column, int unsigned index,
                                     bit good);
    string key;
    input_q.push_back('{row: row, matrix: matrix, column: column, coef_word: {1'b1, 31'(index)}});
    if (good) begin
      key = pair_key(row, matrix, 1'b1, table_value(job_seed, index), element(column));
      expected[key] = expected.exists(key) ? expected[key] + 1 : 1;
      key_row[key] = row;
    end
  endfunction

  function automatic bit quiet();
    return coef_idle && gather_idle && (u_mem.outstanding() == 0) && !table_rsp.r_valid
        && (wit_outstanding == 0) && !wit_rsp.r_valid && (input_q.size() == 0) && !entry_valid
        && !link_held && (fill_release == '0);
  endfunction

  task automatic drain();
    int unsigned calm;
    longint unsigned start;
    calm  = 0;
    start = now();
    while (calm < 8) begin
      @(posedge clk);
      calm = quiet() ? calm + 1 : 0;
      if (now() - start > WaitLimit) begin
        fail($sformatf("no drain within %0d cycles (coef idle %0d, gather idle %0d)", WaitLimit,
                       coef_idle, gather_idle));
      end
    end
  endtask

  task automatic start_job(int unsigned seed);
    @(posedge clk);
    job                  <= '0;
    job.desc.table_base   <= TableBase;
    job.desc.table_len    <= table_len_t'(TableLen);
    job.desc.witness_base <= WitnessBase;
    job.desc.witness_len  <= wit_len_t'(WitnessLen);
    job.desc.num_rows     <= 3;
    job_seed = seed;
    @(posedge clk);
    job_start <= 1'b1;
    expected.delete();
    key_row.delete();
    reports.delete();
    allocs.delete();
    table_reads.delete();
    wit_latency.delete();
    @(posedge clk);
    job_start <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_read(int unsigned index, int unsigned count, row_t row, output bit read);
    longint unsigned start;
    start = now();
    while (!((reads_of(index) >= count) && u_mem.is_held(index)) && !reported(row)) begin
      @(posedge clk);
      if (now() - start > WaitLimit) begin
        fail($sformatf("row %0d neither read index %0d nor was reported", row, index));
      end
    end
    read = (reads_of(index) >= count);
  endtask

  // SCENARIO
  // Rows 2, 1 and 0 take fill register 0 in turn on a job of three rows. The
  // fills of rows 2 and 1 fail and the fill of row 0 succeeds, so the third
  // allocation has the generation of the first. The rows run downwards because
  // each report lowers the kill row within two cycles, and only a row below
  // every report can still allocate.
  int unsigned mc1_rounds;
  longint unsigned min_idle_second;
  longint unsigned min_idle_third;
  int unsigned rounds_second_dropped;
  int unsigned rounds_third_dropped;

  function automatic status_e table_code(logic [1:0] resp);
    return (resp == AxiRespDecerr) ? StatusTableDecerr : StatusTableSlverr;
  endfunction

  task automatic run_round(int unsigned round);
    int unsigned     index_first;
    int unsigned     index_third;
    col_t            base;
    bit              hold_link;
    bit              same_index;
    bit              late_witness;
    int unsigned     gap_second;
    int unsigned     gap_third;
    int unsigned     link_release;
    int unsigned     fillers;
    int unsigned     first_hold;
    int unsigned     fill_delay;
    logic      [1:0] resp_first;
    logic      [1:0] resp_second;
    logic      [1:0] resp_met;
    matrix_e         matrix;
    longint unsigned back_first;
    longint unsigned back_second;
    bit              first_read;
    bit              second_read;
    bit              third_read;
    bit              second_sent;
    string           key_third;

    gap_second   = round % 16;
    gap_third    = (round * 7 + 5) % 16;
    hold_link    = ((round / 16) % 2) == 1;
    link_release = 2 * (round % 4);
    fillers      = 1 + (round / 4) % 3;
    first_hold   = ((round / 2) % 4 == 3) ? 200 : 24;
    same_index   = (round % 5) == 1;
    late_witness = (round % 6) == 5;
    fill_delay   = (round % 3 == 0) ? 2 : ((round % 3 == 1) ? 40 : 150);
    resp_first   = AxiRespSlverr;
    resp_second  = (round % 7 == 3) ? AxiRespDecerr : AxiRespSlverr;
    index_first  = 8 * round + 5;
    index_third  = same_index ? index_first : index_first + 1;
    base         = col_t'(16 * round);
    matrix       = matrix_e'($urandom_range(2));

    start_job(32'h6d63_0000 + round);
    u_mem.poison[index_first] = resp_first;
    u_mem.hold[index_first]   = 1'b1;
    wit_latency[base+1]       = late_witness ? 300 : 12;
    wit_latency[base+3]       = 12;
    wit_latency[base+6]       = 60;

    // First allocation, by row 2. With the link held and one small entry
    // ahead, the entry waits in the output slice and leaves pending. With two
    // or three ahead, it waits in the lookup FIFO and is dropped there, on its
    // failure or on the kill that follows the report. With two it is the FIFO
    // head when its failed return arrives.
    if (hold_link) begin
      link_block = 1'b1;
      for (int i = 0; i < fillers; i++) begin
        send_small(0, matrix, base + 8 + col_t'(i));
      end
    end
    send_table(2, matrix, base + 1, index_first, 1'b0);
    wait_read(index_first, 1, 2, first_read);
    if (!first_read) begin
      fail("row 2 did not read its table element");
    end
    wait_cycles(first_hold);
    back_first = now() + 2;
    u_mem.release_at(index_first, back_first);
    u_mem.hold[index_first] = 1'b1;

    // Second allocation, by row 1, from the cycle of the failed return on
    second_sent = 1'b0;
    while (!second_sent || link_block) begin
      if (link_block && (now() >= back_first + 64'(link_release))) begin
        link_block = 1'b0;
      end
      if (!second_sent && (now() >= back_first + 64'(gap_second))) begin
        send_table(1, matrix, base + 3, index_first, 1'b0);
        second_sent = 1'b1;
      end
      @(posedge clk);
    end
    wait_read(index_first, 2, 1, second_read);
    if (second_read) begin
      wait_cycles(16);
      back_second = now() + 2;
      u_mem.poison[index_first] = resp_second;
      u_mem.release_at(index_first, back_second);
      if (same_index) begin
        u_mem.hold[index_first] = 1'b1;
      end
      wait_until(back_second + 2);
    end else begin
      back_second = now();
      rounds_second_dropped++;
    end
    u_mem.poison.delete(index_first);

    // Third allocation, by row 0, which must get its own element
    u_mem.hold[index_third] = 1'b1;
    wait_until(back_second + 64'(gap_third));
    send_table(0, matrix, base + 6, index_third, 1'b1);
    key_third = pair_key(0, matrix, 1'b1, table_value(job_seed, index_third), element(base + 6));
    wait_read(index_third, same_index ? (second_read ? 3 : 2) : 1, 0, third_read);
    if (third_read) begin
      wait_cycles(fill_delay);
      u_mem.release_at(index_third, now() + 1);
    end else begin
      rounds_third_dropped++;
    end
    drain();

    // Reports. Row 2 reports its own fill. Row 1 reports the fill it allocated,
    // or the failed register it met. Row 0 reports only when it met one.
    resp_met = second_read ? resp_second : resp_first;
    foreach (reports[i]) begin
      status_e code;
      case (reports[i].row)
        2: code = table_code(resp_first);
        1: code = table_code(resp_met);
        0: code = third_read ? StatusOk : table_code(resp_met);
        default: code = StatusOk;
      endcase
      if ((code == StatusOk) || (reports[i].code != code)) begin
        fail($sformatf("round %0d: report of row %0d with code %0d", round, reports[i].row,
                       reports[i].code));
      end
    end
    if (!reported(2) || !reported(1) || (reported(0) == third_read)) begin
      fail($sformatf("round %0d: reports of rows 2, 1 and 0: %0d %0d %0d", round, reported(2),
                     reported(1), reported(0)));
    end

    // Every entry below the final kill row left exactly once
    foreach (expected[key]) begin
      if ((key_row[key] < kill_row) && (expected[key] != 0)) begin
        fail($sformatf("round %0d: %0d pairs of row %0d never dispatched (%s)", round,
                       expected[key], key_row[key], key));
      end
    end
    if (third_read && (expected[key_third] != 0)) begin
      fail($sformatf("round %0d: row 0 was not dispatched with its own element", round));
    end

    if (one_register() && (allocs[0].row == 2) && (allocs[1].row == 1) && (allocs[2].row == 0)) begin
      mc1_rounds++;
      if (allocs[1].idle_cycles < min_idle_second) min_idle_second = allocs[1].idle_cycles;
      if (allocs[2].idle_cycles < min_idle_third) min_idle_third = allocs[2].idle_cycles;
    end
    $display("round %0d: link held %0d same index %0d allocations %0d, row 1 read %0d, row 0 read %0d, kill row %0d",
             round, hold_link, same_index, allocs.size(), second_read, third_read, kill_row);
  endtask

  initial begin
    job          = '0;
    job_start    = 1'b0;
    entry        = '0;
    link_block   = 1'b0;
    job_seed     = 0;
    dispatched   = 0;
    mc1_rounds   = 0;
    min_idle_second = 64'hffff_ffff;
    min_idle_third  = 64'hffff_ffff;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(4);

    for (int unsigned round = 0; round < Rounds; round++) begin
      run_round(round);
    end

    $display("cover: three allocations of one register %0d of %0d rounds", mc1_rounds, Rounds);
    $display("cover: fewest free cycles before the second allocation %0d, the third %0d",
             min_idle_second, min_idle_third);
    $display("cover: row 1 met the failed register %0d, row 0 met it %0d", rounds_second_dropped,
             rounds_third_dropped);
    $display("cover: third tag over the second result %0d, over its own %0d, woken %0d",
             cov_previous_result, cov_own_result, cov_woken);
    $display("cover: first entry dropped at the FIFO head on its failed fill %0d, on the kill %0d, in the return cycle %0d",
             cov_head_drop, cov_head_kill, cov_head_return);
    if ((mc1_rounds < 16) || (min_idle_second > 1) || (min_idle_third != 0)
        || (cov_previous_result == 0) || (cov_own_result == 0) || (cov_woken == 0)
        || (cov_head_drop == 0) || (cov_head_kill == 0) || (cov_head_return == 0)
        || (rounds_second_dropped == 0)
        || (rounds_third_dropped == 0)) begin
      fail("the rounds did not reach every case of the sequence");
    end
    $display("dispatched %0d pairs", dispatched);
    $display("TEST PASSED");
    $finish;
  end

endmodule
