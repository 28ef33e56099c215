// Unit testbench of ksv_acc against a wide-integer model of the row sums.
module tb_ksv_acc;
  import ksv_pkg::*;

`ifdef TB_OPEN_ROWS
  localparam int unsigned OpenRows = `TB_OPEN_ROWS;
`else
  localparam int unsigned OpenRows = KsvFullCfg.NumOpenRows;
`endif
`ifdef TB_ELEM_WIDTH
  localparam int unsigned ElemWidth = `TB_ELEM_WIDTH;
`else
  localparam int unsigned ElemWidth = 256;
`endif

  localparam ksv_cfg_t Cfg = '{
      NumTags: 256,
      NumOpenRows: OpenRows,
      Lanes: 4,
      StructBursts: 16,
      CoefLines: 1024,
      WitnessCacheLines: 2048,
      OutDepth: 32,
      JobDepth: 8,
      NumContexts: 4,
      ElemWidth: ElemWidth,
      WitnessCache: 1'b1,
      SatChecker: 1'b1
  };

`ifdef TB_LAYOUT
  localparam int unsigned RamFlopMaxBits = ksv_acc_layout_pkg::AccRamFlopMaxBits;
`else
  localparam int unsigned RamFlopMaxBits = 4096;
`endif

  localparam int unsigned SmallLatency = 15;
  localparam int unsigned MontLatency = 40;
  localparam int unsigned NumTags = 256;
  localparam longint MaxCycles = 4_000_000;
  localparam longint StallLimit = 20_000;

  typedef logic [ElemBits-1:0] value_t;
  typedef logic [ElemBits+63:0] wide_t;

  localparam value_t P255 = 256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001;
  localparam value_t P64 = 256'hffffffff00000001;
  localparam value_t P64Low = 256'hffffffffffffffc5;  // 2^64 - 59

  // Scenarios run on P255 where the element holds it, and on a 64-bit prime otherwise
  localparam value_t PMain = (ElemWidth > 255) ? P255 : P64Low;

  typedef struct {
    row_t    row;
    matrix_e matrix;
    value_t  value;
    longint  ready;
    bit      mont;
  } entry_t;

  typedef struct {
    longint        due;
    ksv_mul_meta_t meta;
    value_t        value;
  } flight_t;

  typedef struct {
    int unsigned entries[NumMatrices];
    wide_t       total[NumMatrices];
    int unsigned outstanding;           // counted but not yet delivered to the DUT
  } row_model_t;

  // DUT
  logic          clk;
  logic          rst_n;
  ksv_job_t      job;
  logic          job_start;
  row_t          kill_row;
  logic          abort;
  ksv_row_open_t row_open;
  logic          row_open_valid;
  logic          row_open_ready;
  ksv_count_t    count;
  logic          count_valid;
  logic          small_valid;
  elem_t         small_value;
  ksv_mul_meta_t small_meta;
  logic          mont_valid;
  elem_t         mont_value;
  ksv_mul_meta_t mont_meta;
  logic          small_credit;
  logic          mont_credit;
  ksv_row_out_t  row_out;
  logic          row_valid;
  logic          row_ready;
  row_t          head;
  ksv_err_t      err;
  logic          idle;

  ksv_acc #(
      .Cfg           (Cfg),
      .RamFlopMaxBits(RamFlopMaxBits)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_i           (job),
      .job_start_i     (job_start),
      .kill_row_i      (kill_row),
      .abort_i         (abort),
      .row_open_i      (row_open),
      .row_open_valid_i(row_open_valid),
      .row_open_ready_o(row_open_ready),
      .count_i         (count),
      .count_valid_i   (count_valid),
      .small_valid_i   (small_valid),
      .small_value_i   (small_value),
      .small_meta_i    (small_meta),
      .mont_valid_i    (mont_valid),
      .mont_value_i    (mont_value),
      .mont_meta_i     (mont_meta),
      .small_credit_o  (small_credit),
      .mont_credit_o   (mont_credit),
      .row_o           (row_out),
      .row_push_o     (row_valid),
      .row_room_i     (row_ready),
      .head_o          (head),
      .err_o           (err),
      .idle_o          (idle)
  );

  // CLOCK AND WATCHDOG
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Internal events, counted for coverage only
  int unsigned merges;
  int unsigned direct_writes;
  int unsigned open_stalls;
  int unsigned release_yields;
  int unsigned wrapped_merges;  // merge slot below the head slot
  int unsigned mergeable_peak;  // most slots with lanes to merge in one cycle

  always @(posedge clk) begin
    if (rst_n) begin
      merges         <= merges + 32'(dut.merge);
      direct_writes  <= direct_writes + 32'(dut.prod_direct);
      open_stalls    <= open_stalls + 32'(row_open_valid && !row_open_ready);
      release_yields <= release_yields + 32'(dut.release_req && !dut.release_go);
      wrapped_merges <= wrapped_merges + 32'(dut.merge && dut.merge_slot < dut.head_slot);
      if (32'($countones(dut.u_lanes.mergeable)) > mergeable_peak) begin
        mergeable_peak <= 32'($countones(dut.u_lanes.mergeable));
      end
    end
  end

  task automatic fail(string what);
    $display("TEST FAILED: %s (cycle %0d)", what, cycle);
    $fatal(1, "%s", what);
  endtask

`ifdef TB_LAYOUT
  // LAYOUT CONFIGURATION
  // The testbench places ksv_acc itself, so Cfg and RamFlopMaxBits must be what
  // ksv_acc_pnr binds.
  task automatic check_layout_config();
    if (Cfg != ksv_acc_layout_pkg::acc_layout_cfg(1'b0)) begin
      fail("Cfg differs from the configuration of ksv_acc_pnr");
    end
    $display("layout configuration: %0d slots, %0d bits, RAMs above %0d bits on macros",
             Cfg.NumOpenRows, Cfg.ElemWidth, RamFlopMaxBits);
  endtask
`endif

  // SETTINGS
  int unsigned empty_pct;  // share of empty matrix rows
  int unsigned len_max;  // ordinary row length 1 to len_max
  int unsigned long_pct;  // share of long matrix rows
  int unsigned long_len;  // long row length long_len/2 to long_len
  int unsigned lat_min;  // gather latency from count to ready
  int unsigned lat_max;
  int unsigned mont_pct;  // share of entries on the Montgomery path
  int unsigned special_pct;  // share of products 0, 1, p-1 or p-2
  int unsigned ready_pct;  // row_ready probability
  int unsigned open_pct;
  int unsigned count_pct;
  int unsigned small_pct;  // dispatch probability per cycle
  int unsigned mont_disp_pct;
  bit          hold_open;  // an open stays presented until taken, as in ksv_struct
  bit          pick_oldest;  // gather dispatches the oldest ready entry, not a random one

  task automatic default_settings();
    empty_pct     = 15;
    len_max       = 6;
    long_pct      = 3;
    long_len      = 80;
    lat_min       = 4;
    lat_max       = 300;
    mont_pct      = 30;
    special_pct   = 10;
    ready_pct     = 100;
    open_pct      = 90;
    count_pct     = 95;
    small_pct     = 100;
    mont_disp_pct = 100;
    hold_open     = 1'b0;
    pick_oldest   = 1'b0;
  endtask

  // MODEL STATE
  row_model_t  rows                                                                   [];
  int unsigned num_rows;
  value_t      modulus;
  int unsigned open_ptr;
  bit          open_taken;
  int unsigned count_row;
  int unsigned count_matrix;
  int unsigned count_entry;
  entry_t      pool                                                                   [$ ];
  flight_t     small_pipe                                                             [$ ];
  flight_t     mont_pipe                                                              [$ ];
  int          small_credits;
  int          mont_credits;
  longint      mont_last;
  longint      delivered;
  longint      returned;
  int unsigned next_row_out;
  int unsigned err_count;
  row_t        err_row;
  int unsigned released_at_abort;  // rows taken by the sink before the abort
  longint      kill_at;
  row_t        kill_next;

  // Scenario controls
  int          hold_row;  // entries of this row wait while hold_active
  bit          hold_active;
  int          abort_after;  // pulse abort once this many rows are out
  bit          abort_sent;
  bit          kill_on_abort;  // lower kill_row to the reported row, as ksv_regs does
  int unsigned sink_limit;  // the sink takes no row past this many, like full stream buffers
  bit          gate_dispatch;  // gather holds every entry back
  longint      credit_dry;  // cycles with a path out of credits

  // Measurements
  longint      first_pop;
  longint      last_pop;
  longint      pops;
  longint      first_release;
  longint      last_release;
  longint      releases;
  longint      last_progress;
  int unsigned ring_peak;  // most rows open at once

  function automatic value_t random_value();
    value_t value;
    for (int i = 0; i < ElemBits; i += 32) begin
      value[i+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic value_t random_below(value_t p);
    return value_t'(wide_t'(random_value()) % wide_t'(p));
  endfunction

  function automatic value_t random_modulus(int unsigned n);
    value_t p;
    p      = random_value() & ((value_t'(1) << n) - 1'b1);
    p[n-1] = 1'b1;
    p[0]   = 1'b1;
    return p;
  endfunction

  function automatic value_t product_value();
    if ($urandom_range(99) < special_pct) begin
      case ($urandom_range(
          3
      ))
        0: return '0;
        1: return value_t'(1);
        2: return modulus - 1'b1;
        default: return modulus - value_t'(2);
      endcase
    end
    return random_below(modulus);
  endfunction

  function automatic int unsigned random_length();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < empty_pct) begin
      return 0;
    end
    if (pick < empty_pct + long_pct) begin
      return $urandom_range(long_len, long_len / 2);
    end
    return $urandom_range(len_max, 1);
  endfunction

  function automatic int unsigned limit_rows();
    int unsigned limit;
    limit = (32'(kill_row) < num_rows) ? 32'(kill_row) : num_rows;
    if (err_count != 0 && 32'(err_row) < limit) begin
      limit = 32'(err_row);
    end
    return limit;
  endfunction

  // Moves the count pointer onto the next entry that exists.
  function automatic void skip_empty();
    while (count_row < num_rows && count_entry >= rows[count_row].entries[count_matrix]) begin
      count_entry = 0;
      count_matrix++;
      if (count_matrix == NumMatrices) begin
        count_matrix = 0;
        count_row++;
      end
    end
  endfunction

  function automatic int others_in_pool(int unsigned held);
    int others;
    others = 0;
    foreach (pool[i]) begin
      if (32'(pool[i].row) != held) begin
        others++;
      end
    end
    return others;
  endfunction

  // JOB CONTROL
  // Row lengths come from the settings unless the test filled rows itself.
  task automatic build_rows(int unsigned n);
    rows = new[n];
    for (int unsigned r = 0; r < n; r++) begin
      for (int m = 0; m < NumMatrices; m++) begin
        rows[r].entries[m] = random_length();
        rows[r].total[m]   = '0;
      end
      rows[r].outstanding = 0;
    end
  endtask

  task automatic start_job(int unsigned n, value_t p);
    @(negedge clk);
    num_rows          = n;
    modulus           = p;
    job               = '0;
    job.desc.num_rows = row_t'(n);
    job.desc.job_id   = job_id_t'($urandom());
    job.ctx.modulus   = p;
    kill_row          = row_t'(n);
    abort             = 1'b0;
    row_open_valid    = 1'b0;
    count_valid       = 1'b0;
    small_valid       = 1'b0;
    mont_valid        = 1'b0;
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start    = 1'b0;
    open_ptr     = 0;
    open_taken   = 1'b0;
    count_row    = 0;
    count_matrix = 0;
    count_entry  = 0;
    skip_empty();
    pool.delete();
    small_pipe.delete();
    mont_pipe.delete();
    small_credits = SmallIntakeDepth;
    mont_credits  = MontIntakeDepth;
    mont_last     = 0;
    delivered     = 0;
    returned      = 0;
    next_row_out  = 0;
    err_count     = 0;
    err_row       = '0;
    kill_at       = -1;
    hold_active   = 1'b0;
    hold_row      = -1;
    abort_after   = -1;
    abort_sent    = 1'b0;
    kill_on_abort = 1'b1;
    sink_limit    = '1;
    gate_dispatch = 1'b0;
    credit_dry    = 0;
    first_pop     = -1;
    last_pop      = -1;
    pops          = 0;
    first_release = -1;
    last_release  = -1;
    releases      = 0;
    last_progress = cycle;
    ring_peak     = 0;
  endtask

  // ONE CYCLE OF UPSTREAM AND SINK
  // Called at the falling edge: outputs of this cycle are sampled first,
  // then the inputs of this cycle are set, so every handshake of the cycle
  // is known at the end of the call.
  task automatic pick_ready(bit mont, output int index);
    int seen;
    index = -1;
    seen  = 0;
    for (int i = 0; i < pool.size(); i++) begin
      if (pool[i].mont == mont && pool[i].ready <= cycle
          && !(hold_active && int'(pool[i].row) == hold_row)) begin
        seen++;
        if (pick_oldest) begin
          index = i;
          break;
        end
        if ($urandom_range(seen - 1) == 0) begin
          index = i;
        end
      end
    end
  endtask

  task automatic check_row();
    int unsigned r;
    r = 32'(row_out.row);
    if (r != next_row_out) begin
      fail($sformatf("row %0d released, row %0d expected", r, next_row_out));
    end
    if (r >= limit_rows()) begin
      fail($sformatf("row %0d released at or above the limit %0d", r, limit_rows()));
    end
    if (rows[r].outstanding != 0) begin
      fail($sformatf("row %0d released with %0d products not yet delivered", r, rows[r].outstanding
           ));
    end
    if (r >= count_row) begin
      fail($sformatf("row %0d released before all of its counts were sent", r));
    end
    for (int m = 0; m < NumMatrices; m++) begin
      value_t expected;
      value_t got;
      expected = value_t'(rows[r].total[m] % wide_t'(modulus));
      got      = (m == 0) ? row_out.az : ((m == 1) ? row_out.bz : row_out.cz);
      if (got !== expected) begin
        fail($sformatf("row %0d matrix %0d: sum %h, model %h", r, m, got, expected));
      end
    end
    next_row_out++;
    releases++;
    if (first_release < 0) begin
      first_release = cycle;
    end
    last_release  = cycle;
    last_progress = cycle;
  endtask

  task automatic tick_body();
    bit     credit_small;
    bit     credit_mont;
    bit     open_ready;
    bit     out_valid;
    int     index;
    entry_t entry;

    @(negedge clk);

    // Outputs of this cycle
    if ((dut.prod_add || dut.prod_direct)
        && (dut.prod.row >= kill_row || (err_count != 0 && dut.prod.row >= err_row))) begin
      fail($sformatf("product of killed row %0d entered a lane", dut.prod.row));
    end
    credit_small = small_credit;
    credit_mont  = mont_credit;
    open_ready   = row_open_ready;

    if (idle && delivered != returned) begin
      fail($sformatf("idle with %0d products in the intakes", delivered - returned));
    end
    if (err.valid) begin
      err_count++;
      if (err_count > 1) begin
        fail("more than one error report in a job");
      end
      if (err.code != StatusAbort) begin
        fail($sformatf("error code %0d, abort expected", err.code));
      end
      if (!abort_sent) begin
        fail("error report without an abort");
      end
      if (32'(err.row) != released_at_abort) begin
        fail($sformatf("abort reported row %0d, the sink had taken %0d rows", err.row,
                       released_at_abort));
      end
      err_row   = err.row;
      kill_at   = kill_on_abort ? cycle + 2 : -1;
      kill_next = err.row;
    end
    if (kill_at == cycle) begin
      if (kill_next < kill_row) begin
        kill_row = kill_next;
      end
    end

    // Products due from the multipliers
    small_valid = 1'b0;
    mont_valid  = 1'b0;
    small_value = random_value();
    mont_value  = random_value();
    small_meta  = '{row: row_t'($urandom()), matrix: MatA};
    mont_meta   = '{row: row_t'($urandom()), matrix: MatA};
    if (small_pipe.size() != 0 && small_pipe[0].due == cycle) begin
      flight_t flight;
      flight      = small_pipe.pop_front();
      small_valid = 1'b1;
      small_value = flight.value;
      small_meta  = flight.meta;
      delivered++;
      rows[flight.meta.row].outstanding--;
    end
    if (mont_pipe.size() != 0 && mont_pipe[0].due == cycle) begin
      flight_t flight;
      flight     = mont_pipe.pop_front();
      mont_valid = 1'b1;
      mont_value = flight.value;
      mont_meta  = flight.meta;
      delivered++;
      rows[flight.meta.row].outstanding--;
    end

    // Gather dispatch, one per cycle to each multiplier and one per two
    // cycles to the Montgomery one, each with a credit
    if (small_credits == 0 || mont_credits == 0) begin
      credit_dry++;
    end
    if (!gate_dispatch && small_credits > 0 && $urandom_range(99) < small_pct) begin
      pick_ready(1'b0, index);
      if (index >= 0) begin
        entry = pool[index];
        pool.delete(index);
        small_pipe.push_back(
            '{due: cycle + longint'(SmallLatency),
            meta: '{row: entry.row, matrix: entry.matrix},
            value: entry.value});
        small_credits--;
      end
    end
    if (!gate_dispatch && mont_credits > 0 && cycle >= mont_last + 2 && $urandom_range(
            99
        ) < mont_disp_pct) begin
      pick_ready(1'b1, index);
      if (index >= 0) begin
        entry = pool[index];
        pool.delete(index);
        mont_pipe.push_back(
            '{due: cycle + longint'(MontLatency),
            meta: '{row: entry.row, matrix: entry.matrix},
            value: entry.value});
        mont_credits--;
        mont_last = cycle;
      end
    end

    // Row opens, in order, holding valid until taken
    if (open_taken || (!hold_open && row_open_valid && 32'(row_open.row) >= limit_rows())) begin
      row_open_valid = 1'b0;
      open_taken     = 1'b0;
    end
    if (!row_open_valid && open_ptr < limit_rows() && $urandom_range(99) < open_pct) begin
      row_open_valid = 1'b1;
      row_open.row   = row_t'(open_ptr);
      for (int m = 0; m < NumMatrices; m++) begin
        row_open.empty[m] = (rows[open_ptr].entries[m] == 0);
      end
    end

    // Entry counts, each after its row's open was taken, within the tags
    count_valid = 1'b0;
    count       = '{row: row_t'($urandom()), matrix: MatA, last: 1'b0};
    if (count_row < open_ptr && count_row < limit_rows() && pool.size() < NumTags && $urandom_range(
            99
        ) < count_pct) begin
      entry.row    = row_t'(count_row);
      entry.matrix = matrix_e'(count_matrix);
      entry.value  = product_value();
      entry.ready  = cycle + longint'($urandom_range(lat_max, lat_min));
      entry.mont   = ($urandom_range(99) < mont_pct);
      pool.push_back(entry);
      rows[count_row].total[count_matrix] += wide_t'(entry.value);
      rows[count_row].outstanding++;
      count_valid = 1'b1;
      count.row = row_t'(count_row);
      count.matrix = matrix_e'(count_matrix);
      count.last = (count_entry + 1 == rows[count_row].entries[count_matrix]);
      count_entry++;
      skip_empty();
      last_progress = cycle;
    end

    // Abort once enough rows are out
    abort = 1'b0;
    if (abort_after >= 0 && !abort_sent && next_row_out >= abort_after) begin
      abort             = 1'b1;
      abort_sent        = 1'b1;
      released_at_abort = next_row_out;
      last_progress     = cycle;
    end

    // Sink. The DUT offers a row only while ready is high, so valid is read
    // after ready has been set.
    row_ready = ($urandom_range(99) < ready_pct) && (next_row_out < sink_limit);
    #1;
    out_valid = row_valid;
    if (out_valid && !row_ready) begin
      fail("row offered while ready was low");
    end
    if (out_valid && abort) begin
      fail("row offered in the cycle of an abort");
    end

    // Ring occupancy. An open below kill_row waits exactly when OpenRows rows
    // are open.
    if (row_open_valid && 32'(row_open.row) < 32'(kill_row)) begin
      if (!row_open_ready && open_ptr - 32'(head) != OpenRows) begin
        fail($sformatf("open of row %0d held back with %0d rows open", row_open.row,
                       open_ptr - 32'(head)));
      end
      if (row_open_ready && open_ptr - 32'(head) >= OpenRows) begin
        fail($sformatf("open of row %0d taken with %0d rows open", row_open.row,
                       open_ptr - 32'(head)));
      end
    end
    if (open_ptr - 32'(head) > ring_peak) begin
      ring_peak = open_ptr - 32'(head);
    end

    // Handshakes of this cycle
    if (row_open_valid && open_ready) begin
      open_ptr++;
      open_taken    = 1'b1;
      last_progress = cycle;
    end
    if (out_valid) begin
      check_row();
    end
    if (credit_small || credit_mont) begin
      pops++;
      if (first_pop < 0) begin
        first_pop = cycle;
      end
      last_pop      = cycle;
      last_progress = cycle;
    end
    if (credit_small && credit_mont) begin
      fail("two intake pops in one cycle");
    end
    small_credits += int'(credit_small);
    mont_credits += int'(credit_mont);
    returned += longint'(credit_small) + longint'(credit_mont);
    if (small_credits > int'(SmallIntakeDepth) || mont_credits > int'(MontIntakeDepth)) begin
      fail("more credits returned than taken");
    end

    if (cycle - last_progress > StallLimit) begin
      fail($sformatf(
           "no progress for %0d cycles, head %0d, rows out %0d of %0d",
           StallLimit,
           head,
           next_row_out,
           limit_rows()
           ));
    end
  endtask

  // One process runs every tick, so the body is compiled once and not
  // inlined at each of the many call sites. Scenario code asks for a tick
  // and waits until it is done.
  bit   tick_request;
  event tick_done;

  initial begin
    tick_request = 1'b0;
    forever begin
      wait (tick_request);
      tick_body();
      tick_request = 1'b0;
      ->tick_done;
    end
  end

  task automatic tick();
    tick_request = 1'b1;
    @(tick_done);
  endtask

  // Runs until every row below the limit is out, the upstream is drained,
  // every credit is home and the DUT is idle, then checks that it stays so.
  task automatic finish_job();
    int unsigned idle_cycles;
    idle_cycles = 0;
    while (idle_cycles < 4) begin
      tick();
      if (next_row_out == limit_rows() && pool.size() == 0 && small_pipe.size() == 0
          && mont_pipe.size() == 0 && !row_open_valid && kill_at < cycle
          && small_credits == int'(SmallIntakeDepth) && mont_credits == int'(MontIntakeDepth)
          && idle) begin
        idle_cycles++;
      end else begin
        idle_cycles = 0;
        if (pool.size() == 0 && small_pipe.size() == 0 && mont_pipe.size() == 0) begin
          // Nothing left upstream: the DUT must finish on its own.
          if (cycle - last_progress > 2000) begin
            fail($sformatf(
                 "stuck: head %0d, rows out %0d of %0d, idle %0d",
                 head,
                 next_row_out,
                 limit_rows(),
                 idle
                 ));
          end
        end
      end
    end
    // An abort drops the rows that had left the ring but not reached the
    // sink, at most the four of the output buffer
    if (err_count == 0 ? (32'(head) != limit_rows())
                       : (32'(head) < limit_rows() || 32'(head) > limit_rows() + 4)) begin
      fail($sformatf("head %0d at the end of the job, limit %0d", head, limit_rows()));
    end
    repeat (40) begin
      tick();
      if (row_valid || !idle) begin
        fail("activity after the job drained");
      end
    end
  endtask

  task automatic run_job(int unsigned n, value_t p);
    build_rows(n);
    start_job(n, p);
    finish_job();
  endtask

  function automatic real rate(longint events, longint first, longint last);
    if (first < 0 || last <= first) begin
      return 0.0;
    end
    return real'(events) / real'(last - first + 1);
  endfunction

  task automatic report(string name);
    $display("%s: %0d rows out, %0d products, %0.3f products per cycle, %0.3f rows per cycle",
             name, next_row_out, pops, rate(pops, first_pop, last_pop), rate(
             releases, first_release, last_release));
    $display("%s: %0d merges, %0d direct writes, %0d release yields so far", name, merges,
             direct_writes, release_yields);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n          = 1'b0;
    job_start      = 1'b0;
    open_taken     = 1'b0;
    abort          = 1'b0;
    row_open_valid = 1'b0;
    count_valid    = 1'b0;
    small_valid    = 1'b0;
    mont_valid     = 1'b0;
    row_ready      = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // TESTS
  task automatic test_random_255();
    run_job(600, PMain);
    report("random_255");
    run_job(0, PMain);
    ready_pct = 70;
    run_job(400, PMain);
    report("random_255 backpressure");
  endtask

  task automatic test_random_64();
    ready_pct = 60;
    lat_max   = 120;
    run_job(1500, P64);
    report("random_64");
  endtask

  task automatic test_random_moduli();
    for (int job_index = 0; job_index < 6; job_index++) begin
      int unsigned bits;
      bits      = $urandom_range(ElemWidth - 1, 64);
      ready_pct = $urandom_range(100, 40);
      empty_pct = $urandom_range(40, 0);
      run_job($urandom_range(500, 50), random_modulus(bits));
      report($sformatf("random modulus of %0d bits", bits));
    end
  endtask

  // One row takes a product in every cycle. Counts run ahead to the tag
  // limit before gather lets any entry go, so both multipliers then offer
  // one and a half products per cycle and the intakes fill up.
  task automatic stream_row(int unsigned a, int unsigned b, int unsigned c, string name);
    real measured;
    rows = new[1];
    rows[0].entries[MatA] = a;
    rows[0].entries[MatB] = b;
    rows[0].entries[MatC] = c;
    for (int m = 0; m < NumMatrices; m++) begin
      rows[0].total[m] = '0;
    end
    rows[0].outstanding = 0;
    start_job(1, PMain);
    gate_dispatch = 1'b1;
    while (pool.size() < NumTags) begin
      tick();
    end
    gate_dispatch = 1'b0;
    finish_job();
    measured = rate(pops, first_pop, last_pop);
    report(name);
    $display("%s: %0d cycles with a path out of credits", name, credit_dry);
    if (measured < 0.98) begin
      fail($sformatf("%s: %0.3f products per cycle, at least 0.98 needed", name, measured));
    end
    if (credit_dry == 0) begin
      fail($sformatf("%s: the intakes never filled", name));
    end
  endtask

  task automatic test_stream_one_row();
    lat_min   = 1;
    lat_max   = 2;
    count_pct = 100;
    open_pct  = 100;
    mont_pct  = 34;
    stream_row(3000, 0, 0, "one matrix row");
    stream_row(1000, 1000, 1000, "three matrix row");
    special_pct = 50;
    stream_row(1500, 0, 700, "row of special values");
  endtask

  // Bursts of products for one row within the adder latency spread over
  // lanes, which then have to merge.
  task automatic test_merge();
    lat_min   = 0;
    lat_max   = 3;
    len_max   = 16;
    empty_pct = 5;
    long_pct  = 0;
    count_pct = 100;
    mont_pct  = 40;
    run_job(300, PMain);
    report("merge");
    $display("merges %0d, direct writes %0d", merges, direct_writes);
    if (merges == 0) begin
      fail("no merge happened");
    end
  endtask

  task automatic test_release_rate();
    real measured;
    empty_pct = 100;
    open_pct  = 100;
    run_job(3000, P64);
    measured = rate(releases, first_release, last_release);
    report("empty rows");
    if (measured < 0.95) begin
      fail($sformatf("%0.3f empty rows per cycle, at least 0.95 needed", measured));
    end
    // One entry per row, in a random matrix
    rows = new[3000];
    for (int unsigned r = 0; r < 3000; r++) begin
      int unsigned pick;
      pick = $urandom_range(2);
      for (int m = 0; m < NumMatrices; m++) begin
        rows[r].entries[m] = (m == int'(pick)) ? 1 : 0;
        rows[r].total[m]   = '0;
      end
      rows[r].outstanding = 0;
    end
    count_pct = 100;
    lat_min   = 1;
    lat_max   = 2;
    mont_pct  = 34;
    start_job(3000, PMain);
    finish_job();
    measured = rate(releases, first_release, last_release);
    report("one-entry rows");
    if (measured < 0.95) begin
      fail($sformatf("%0.3f one-entry rows per cycle, at least 0.95 needed", measured));
    end
  endtask

  // Holds one row, waits until the rows behind it have gathered their
  // products, kills at kill_offset rows above it and lets the held row go.
  task automatic kill_job(int unsigned n, value_t p, int unsigned held, int unsigned kill_offset);
    build_rows(n);
    for (int m = 0; m < NumMatrices; m++) begin
      if (rows[held].entries[m] == 0) begin
        rows[held].entries[m] = 2;
      end
    end
    start_job(n, p);
    hold_row    = int'(held);
    hold_active = 1'b1;
    while (!(32'(head) == held && open_ptr >= held + OpenRows - 1 && count_row >= open_ptr
             && others_in_pool(
        held
    ) == 0)) begin
      tick();
      if (32'(head) > held) begin
        fail("released past the held row");
      end
    end
    repeat (200) tick();
    kill_row    = row_t'(held + kill_offset);
    hold_active = 1'b0;
    finish_job();
    report($sformatf("kill at row %0d with row %0d held", held + kill_offset, held));
  endtask

  task automatic test_kill();
    kill_job(900, PMain, 300, 17);
    kill_job(700, PMain, 260, 0);
    ready_pct = 50;
    kill_job(900, P64, 150, OpenRows / 2);
    // The next job reuses every slot the killed ones left open.
    ready_pct = 100;
    run_job(3 * OpenRows, P64);
    report("job after kills");
  endtask

  task automatic test_abort();
    // The unit has to stop on its own, so kill_row stays where it is.
    build_rows(1000);
    start_job(1000, PMain);
    abort_after   = 400;
    kill_on_abort = 1'b0;
    finish_job();
    if (err_count != 1 || 32'(err_row) != next_row_out) begin
      fail($sformatf("abort: %0d reports, row %0d, %0d rows out", err_count, err_row, next_row_out
           ));
    end
    report("abort while rows flow");
    // Abort while the head row waits for a product
    build_rows(600);
    rows[200].entries[MatB] = (rows[200].entries[MatB] == 0) ? 1 : rows[200].entries[MatB];
    start_job(600, P64);
    hold_row    = 200;
    hold_active = 1'b1;
    while (!(32'(head) == 200 && open_ptr >= 200 + OpenRows - 1)) begin
      tick();
    end
    repeat (100) tick();
    abort_after = 0;
    tick();
    hold_active = 1'b0;
    finish_job();
    if (err_count != 1 || err_row != 200 || next_row_out != 200) begin
      fail($sformatf(
           "abort at a held row: %0d reports, row %0d, %0d rows out",
           err_count,
           err_row,
           next_row_out
           ));
    end
    report("abort at a held row");
    // Abort with the output blocked and complete rows queued behind it
    build_rows(500);
    start_job(500, PMain);
    kill_on_abort = 1'b0;
    while (next_row_out < 50) begin
      tick();
    end
    ready_pct = 0;
    repeat (3000) tick();
    abort_after = 0;
    ready_pct   = 100;
    finish_job();
    if (err_count != 1 || next_row_out == 0 || 32'(err_row) != next_row_out) begin
      fail($sformatf(
           "abort with the output blocked: %0d reports, row %0d, %0d rows out",
           err_count,
           err_row,
           next_row_out
           ));
    end
    report("abort with the output blocked");

    // The sink holds 32 rows, as three full stream buffers do, and the
    // output buffer behind it fills. The abort reports row 32 and drops the
    // rows that had left the ring after it.
    build_rows(400);
    start_job(400, PMain);
    sink_limit = 32;
    while (!(next_row_out == 32 && 32'(head) == 36)) begin
      tick();
    end
    repeat (200) tick();
    abort_after = 0;
    tick();
    sink_limit = '1;
    finish_job();
    if (err_count != 1 || err_row != 32 || next_row_out != 32) begin
      fail($sformatf("abort with the sink full: %0d reports, row %0d, %0d rows out", err_count,
                     err_row, next_row_out));
    end
    report("abort with the sink full");

    // The abort meets the handshake of the last row, which is not released
    build_rows(60);
    start_job(60, P64);
    sink_limit = 59;
    while (!(next_row_out == 59 && 32'(head) == 60)) begin
      tick();
    end
    repeat (20) tick();
    sink_limit  = '1;
    abort_after = 0;
    tick();
    finish_job();
    if (err_count != 1 || err_row != 59 || next_row_out != 59) begin
      fail($sformatf("abort at the last handshake: %0d reports, row %0d, %0d rows out",
                     err_count, err_row, next_row_out));
    end
    report("abort at the last handshake");

    // Abort after the last row was taken reports N, which ksv_regs ignores
    build_rows(60);
    start_job(60, PMain);
    while (next_row_out != 60) begin
      tick();
    end
    repeat (5) tick();
    abort_after = 0;
    finish_job();
    if (err_count != 1 || err_row != 60 || next_row_out != 60) begin
      fail($sformatf("abort after the last row: %0d reports, row %0d, %0d rows out", err_count,
                     err_row, next_row_out));
    end
    report("abort after the last row");

    // Abort in the first cycle of a job, then a clean job over every slot
    build_rows(100);
    start_job(100, P64);
    abort_after = 0;
    finish_job();
    if (err_count != 1 || err_row != 0 || next_row_out != 0) begin
      fail($sformatf("abort at the start: %0d reports, row %0d, %0d rows out", err_count,
                     err_row, next_row_out));
    end
    run_job(2 * OpenRows, PMain);
    report("job after aborts");
  endtask

  // A job on the wide modulus ends early with its slots full of partial sums, then a
  // 64-bit job opens every slot again.
  task automatic test_kill_then_new_modulus();
    len_max   = 12;
    lat_min   = 0;
    lat_max   = 6;
    count_pct = 100;
    kill_job(500, PMain, 100, 0);
    default_settings();
    ready_pct = 80;
    run_job(4 * OpenRows + 17, P64);
    report("64-bit job after a killed job");
  endtask

  // The ring is full and the next open is presented when the job stops at
  // the head row. The open must still be taken, because ksv_struct never
  // withdraws one.
  task automatic test_killed_open();
    hold_open = 1'b1;
    build_rows(600);
    rows[200].entries[MatB] = (rows[200].entries[MatB] == 0) ? 1 : rows[200].entries[MatB];
    start_job(600, PMain);
    hold_row    = 200;
    hold_active = 1'b1;
    while (!(32'(head) == 200 && open_ptr == 200 + OpenRows && row_open_valid)) begin
      tick();
    end
    repeat (50) tick();
    if (row_open_ready) begin
      fail("open taken with the ring full");
    end
    abort_after = 0;
    tick();
    hold_active = 1'b0;
    finish_job();
    if (err_count != 1 || err_row != 200 || next_row_out != 200) begin
      fail($sformatf(
           "abort with the ring full: %0d reports, row %0d, %0d rows out",
           err_count,
           err_row,
           next_row_out
           ));
    end
    if (open_ptr != 200 + OpenRows + 1) begin
      fail("the open presented at the abort was not taken");
    end
    report("abort with the ring full");

    kill_job(700, PMain, 260, 0);
    if (open_ptr != 260 + OpenRows + 1) begin
      fail("the open presented at the kill was not taken");
    end

    hold_open = 1'b0;
    run_job(3 * OpenRows, P64);
    report("job after the held opens");
  endtask

  task automatic test_ring_full();
    ready_pct = 3;
    lat_max   = 40;
    run_job(5 * OpenRows, PMain);
    report("ring full");
    $display("open stalls %0d, at most %0d rows open", open_stalls, ring_peak);
    if (open_stalls == 0 || ring_peak != OpenRows) begin
      fail($sformatf("the ring never filled: %0d stalls, at most %0d of %0d rows open",
                     open_stalls, ring_peak, OpenRows));
    end
  endtask

  // Gather holds its entries until the tags or the ring are full and then
  // lets them go oldest first, three per (row, matrix) back to back. The
  // second adds into the first lane and the third finds it busy, so every
  // (row, matrix) ends with two lanes to merge, in slots on both sides of the
  // head slot as the rows pass the end of the ring. With one product per
  // cycle the merges keep up, so few slots wait at once.
  task automatic test_merge_ring();
    int unsigned n;
    int unsigned merges_before;
    n = 3 * OpenRows + 40;
    lat_min     = 0;
    lat_max     = 0;
    count_pct   = 100;
    open_pct    = 100;
    mont_pct    = 0;
    pick_oldest = 1'b1;
    rows        = new[n];
    for (int unsigned r = 0; r < n; r++) begin
      for (int m = 0; m < NumMatrices; m++) begin
        rows[r].entries[m] = 3;
        rows[r].total[m]   = '0;
      end
      rows[r].outstanding = 0;
    end
    merges_before = merges;
    start_job(n, PMain);
    gate_dispatch = 1'b1;
    while (pool.size() < NumTags && count_row < OpenRows) begin
      tick();
    end
    gate_dispatch = 1'b0;
    finish_job();
    report("merges around the ring");
    $display("%0d merges below the head slot, at most %0d slots with lanes to merge at once",
             wrapped_merges, mergeable_peak);
    if (merges - merges_before < n) begin
      fail($sformatf("%0d merges for %0d rows", merges - merges_before, n));
    end
    if (wrapped_merges == 0) begin
      fail("no merge in a slot below the head slot");
    end
  endtask

  task automatic test_reset_traffic();
    build_rows(800);
    start_job(800, PMain);
    repeat (3000) tick();
    if (next_row_out == 0) begin
      fail("no row out before the reset");
    end
    reset_dut();
    if (!idle || row_valid || err.valid || head != '0) begin
      fail("outputs not cleared by reset");
    end
    run_job(2 * OpenRows + 5, P64);
    report("job after reset under traffic");
  endtask

  // MAIN
  initial begin
    string test;
    int    seed;
    // The reset falls after time 0, so the asynchronous reset sees an edge
    // whatever the random initial value of every flop is.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("scenario=%s", test)) begin
      test = "random_255";
    end
    merges         = 0;
    direct_writes  = 0;
    open_stalls    = 0;
    release_yields = 0;
    wrapped_merges = 0;
    mergeable_peak = 0;
    job            = '0;
    kill_row       = '0;
    row_open       = '0;
    count          = '0;
    small_value    = '0;
    small_meta     = '0;
    mont_value     = '0;
    mont_meta      = '0;
`ifdef TB_LAYOUT
    check_layout_config();
`endif
    default_settings();
    reset_dut();

    case (test)
      "random_255":            test_random_255();
      "random_64":             test_random_64();
      "random_moduli":         test_random_moduli();
      "stream_one_row":        test_stream_one_row();
      "merge":                 test_merge();
      "release_rate":          test_release_rate();
      "kill":                  test_kill();
      "abort":                 test_abort();
      "kill_then_new_modulus": test_kill_then_new_modulus();
      "killed_open":           test_killed_open();
      "ring_full":             test_ring_full();
      "merge_ring":            test_merge_ring();
      "reset_traffic":         test_reset_traffic();
      default:                 fail($sformatf("unknown test %s", test));
    endcase

    $display("TEST PASSED");
    $finish;
  end

endmodule
