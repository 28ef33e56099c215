// Testbench of the twiddle unit, its table and both factor streams against the wide-integer model.
module tb_ksv_ntt_twiddle;
  import ksv_ntt_pkg::*;
  import ksv_ntt_model_pkg::*;

`ifdef TB_TILE_LOG
  localparam int unsigned TileLog = `TB_TILE_LOG;
`else
  localparam int unsigned TileLog = 6;
`endif
`ifdef TB_WIDTH
  localparam int unsigned Width = `TB_WIDTH;
`else
  localparam int unsigned Width = 64;
`endif
`ifdef TB_LANES
  localparam int unsigned Lanes = `TB_LANES;
`else
  localparam int unsigned Lanes = 2;
`endif

  localparam ksv_ntt_cfg_t Cfg = '{
      NumLanes: Lanes,
      TileLog: TileLog,
      MaxLog: (TileLog >= 12) ? 32 : 16,
      ElemWidth: Width,
      JobDepth: 8,
      NumContexts: 4,
      ReadBursts: 64,
      WriteBursts: 64
  };

  localparam int unsigned TileSize = 1 << TileLog;
  localparam int unsigned Latency = mont_latency(Width);
  localparam int unsigned StallLimit = 200 * Latency + 4 * TileSize + 5000;
  localparam int unsigned MaxErrors = 8;
  localparam real MinRate = 0.95;

  localparam int Load = 0;
  localparam int Store = 1;

  typedef logic [Width-1:0] word_t;

  // DUT
  logic                                         clk;
  logic                                         rst_n;
  logic                                         job_start;
  ksv_ntt_job_t                                 job;
  ksv_ntt_plan_t                                plan;
  logic                                         table_ready;
  logic                [Lanes-1:0]              tw_rd_en;
  logic                [Lanes-1:0][TileLog-2:0] tw_rd_addr;
  word_t               [Lanes-1:0]              tw_rd_data;
  ksv_ntt_factor_cmd_t                          cmd         [2];
  logic                                         cmd_valid   [2];
  logic                                         cmd_ready   [2];
  word_t                                        factor      [2];
  logic                                         factor_valid[2];
  logic                                         factor_ready[2];
  logic                                         abandon;
  logic                                         idle;

  ksv_ntt_twiddle #(
      .Cfg(Cfg)
  ) u_twiddle (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_start_i      (job_start),
      .job_i            (job),
      .plan_i           (plan),
      .table_ready_o    (table_ready),
      .tw_rd_en_i       (tw_rd_en),
      .tw_rd_addr_i     (tw_rd_addr),
      .tw_rd_data_o     (tw_rd_data),
      .ld_cmd_i         (cmd[Load]),
      .ld_cmd_valid_i   (cmd_valid[Load]),
      .ld_cmd_ready_o   (cmd_ready[Load]),
      .ld_factor_o      (factor[Load]),
      .ld_factor_valid_o(factor_valid[Load]),
      .ld_factor_ready_i(factor_ready[Load]),
      .st_cmd_i         (cmd[Store]),
      .st_cmd_valid_i   (cmd_valid[Store]),
      .st_cmd_ready_o   (cmd_ready[Store]),
      .st_factor_o      (factor[Store]),
      .st_factor_valid_o(factor_valid[Store]),
      .st_factor_ready_i(factor_ready[Store]),
      .abandon_i        (abandon),
      .idle_o           (idle)
  );

  // CLOCK, WATCHDOG AND ERRORS
  longint cycle;
  longint max_cycles;
  longint last_progress;
  int     num_checks;
  int     num_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Drop the reset after time 0, so that every asynchronous reset sees a falling edge before
  // the first clock edge whatever the random initial state.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  function automatic void fail(string what);
    num_errors++;
    $display("TEST FAILED: %s (cycle %0d)", what, cycle);
    if (num_errors >= MaxErrors) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic bit check(bit condition, string what);
    num_checks++;
    if (!condition) begin
      fail(what);
    end
    return condition;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    if (rst_n && cycle - last_progress > longint'(StallLimit)) begin
      $display("TEST FAILED: no progress for %0d cycles", cycle - last_progress);
      $fatal(1, "stalled");
    end
  end

  // MODULI
  typedef struct {
    num_t modulus;
    num_t root;
    int   log_order;
  } modulus_entry_t;

  modulus_entry_t moduli[$];

  function automatic num_t random_num();
    num_t value;
    for (int i = 0; i < NumBits; i += 32) begin
      value[i+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic num_t random_below(num_t p);
    return num_t'({random_num(), random_num()} % wide_t'(p));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic read_fields();
    string  path;
    string  keyword;
    int     fd;
    int     count;
    field_t f;
    num_t   p;
    num_t   root;
    num_t   mont_one;
    num_t   ninv_value;
    int     log_order;
    if (!$value$plusargs("test_dir=%s", path)) begin
      $fatal(1, "no +test_dir");
    end
    fd = $fopen({path, "/field.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/field.txt", path);
    end
    count = 0;
    while ($fscanf(
        fd, "%s", keyword
    ) == 1) begin
      num_t            a;
      num_t            b;
      num_t            value;
      longint unsigned exponent;
      case (keyword)
        "field": begin
          void'($fscanf(fd, "%h %h %h %h %h", p, root, log_order, mont_one, ninv_value));
          f = field_init(p, Width);
          void'(check(
              f.mont_one == mont_one && f.ninv == ninv_value[63:0],
              $sformatf(
                  "model constants of %h", p)
          ));
          void'(check(root_log_order(f, root) == log_order, $sformatf("root order mod %h", p)));
          moduli.push_back('{modulus: p, root: root, log_order: log_order});
        end
        "mont": begin
          void'($fscanf(fd, "%h %h %h", a, b, value));
          void'(check(mont_mul(f, a, b) == value, $sformatf("model mont(%h, %h) mod %h", a, b, p)));
        end
        "pow": begin
          void'($fscanf(fd, "%h %h %h %h", a, b, exponent, value));
          void'(check(
              mul(
                  f, a, pow(f, b, exponent)
              ) == value,
              $sformatf(
                  "model %h * %h^%0d mod %h", a, b, exponent, p)
          ));
          void'(check(
              mont_mul(
                  f, to_mont(f, a), mont_pow(f, to_mont(f, b), exponent)
              ) == to_mont(
                  f, value
              ),
              "model Montgomery power"
          ));
        end
        default: $fatal(1, "unknown line %s in the field file", keyword);
      endcase
      count++;
    end
    $fclose(fd);
    if (moduli.size() < 3 || count < 20) begin
      fail($sformatf("field file has %0d moduli and %0d lines", moduli.size(), count));
    end
  endtask

  // JOB
  // Scale values and the root are kept in the standard domain here and given in Montgomery
  // form, and so are the expected factors.
  field_t f;
  int     log_n;
  int     num_passes;
  int     pass_log          [MaxPasses];
  num_t   root;
  num_t   scale_value       [        4];  // a, g, c, h
  num_t   squares           [        5]                [64];  // a, g, c, h, root to the powers 2^j
  bit     job_active;
  longint job_start_cycle;
  longint table_ready_cycle;

  localparam int PreMul = 0;
  localparam int PreRatio = 1;
  localparam int PostMul = 2;
  localparam int PostRatio = 3;
  localparam int Root = 4;

  function automatic num_t power(int base, longint unsigned exponent);
    num_t result;
    result = num_t'(1);
    for (int j = 0; j < 64; j++) begin
      if (exponent[j]) begin
        result = mul(f, result, squares[base][j]);
      end
    end
    return result;
  endfunction

  function automatic longint unsigned pass_size(int first);
    longint unsigned size;
    size = 1;
    for (int p = first; p < num_passes; p++) begin
      size <<= pass_log[p];
    end
    return size;
  endfunction

  // Tile of one side's factor stream, with the place of the tile in the job
  typedef struct {
    ksv_ntt_factor_cmd_t cmd;
    int                  pass;
    int                  vector;
    longint              tile;
    bit                  full;
  } factor_tile_t;

  factor_tile_t side_tiles[2][$];

  // The factor of element e of segment r of a tile, from the element's place in the memory order
  function automatic num_t expected_factor(factor_tile_t t, longint r, longint e);
    longint unsigned n;
    longint unsigned cols;
    longint unsigned index;
    num_t            value;
    n = longint'(1) << log_n;
    cols = longint'(1) << t.cmd.col_log;
    case (t.cmd.kind)
      FactorPre: begin
        // Input index i of the vector
        if (num_passes == 1) begin
          index = e;
        end else begin
          index = t.tile * cols + r * pass_size(1) + e;
        end
        value = mul(f, scale_value[PreMul], power(PreRatio, index));
      end
      FactorPost: begin
        // Output index j of the vector
        if (num_passes == 1) begin
          index = e;
        end else begin
          index = cols * t.tile + (n >> pass_log[num_passes-1]) * r + e;
        end
        value = mul(f, scale_value[PostMul], power(PostRatio, index));
      end
      default: begin
        // Column c of the sub-problem and output row k_p, with w_(R_p) = w^(N / R_p)
        longint unsigned column;
        longint unsigned blocks;
        blocks = pass_size(t.pass + 1) / cols;
        column = (t.tile % blocks) * cols + e;
        value  = power(Root, column * r * (n / pass_size(t.pass)));
      end
    endcase
    return to_mont(f, value);
  endfunction

  // Lists the factor tiles of each side in tile order, as the sequencer issues them: the
  // first tiles_per_vector tiles of the first max_vectors vectors of every pass
  task automatic plan_tiles(int num_vectors, bit prescale, bit postscale, longint tiles_per_vector,
                            int max_vectors);
    longint tiles;
    side_tiles[Load].delete();
    side_tiles[Store].delete();
    if (num_passes == 1) begin
      int group;
      group = 1 << (TileLog - log_n);
      for (int v0 = 0; v0 < num_vectors; v0 += group) begin
        factor_tile_t t;
        int           count;
        count = (num_vectors - v0 < group) ? num_vectors - v0 : group;
        t.pass = 0;
        t.vector = v0;
        t.tile = v0 / group;
        t.full = (count == group);
        t.cmd.pass = '0;
        t.cmd.num_rows = count_t'(count);
        t.cmd.col_log = shape_t'(log_n);
        t.cmd.restart = 1'b1;
        if (prescale) begin
          t.cmd.kind = FactorPre;
          side_tiles[Load].push_back(t);
        end
        if (postscale) begin
          t.cmd.kind = FactorPost;
          side_tiles[Store].push_back(t);
        end
      end
      return;
    end
    tiles = (longint'(1) << log_n) >> TileLog;
    for (int p = 0; p < num_passes; p++) begin
      for (int v = 0; v < num_vectors && v < max_vectors; v++) begin
        for (longint t = 0; t < tiles && t < tiles_per_vector; t++) begin
          factor_tile_t entry;
          longint       blocks;
          entry.pass = p;
          entry.vector = v;
          entry.tile = t;
          entry.full = 1'b1;
          entry.cmd.pass = pass_t'(p);
          entry.cmd.num_rows = count_t'(1 << pass_log[p]);
          entry.cmd.col_log = shape_t'(TileLog - pass_log[p]);
          if (p < num_passes - 1) begin
            blocks = pass_size(p + 1) >> (TileLog - pass_log[p]);
            if (p == 0 && prescale) begin
              entry.cmd.kind = FactorPre;
              entry.cmd.restart = (t == 0);
              side_tiles[Load].push_back(entry);
            end
            entry.cmd.kind = FactorInter;
            entry.cmd.restart = (t % blocks == 0);
            side_tiles[Store].push_back(entry);
          end else if (postscale) begin
            entry.cmd.kind = FactorPost;
            entry.cmd.restart = (t == 0);
            side_tiles[Store].push_back(entry);
          end
        end
      end
    end
  endtask

  // Starts a job of 2^k points on a modulus, with random scale values
  task automatic start_job(int modulus_index, int k, int num_vectors, bit prescale, bit postscale,
                           bit unit_root);
    ksv_ntt_split_t split;
    modulus_entry_t entry;
    entry = moduli[modulus_index];
    f = field_init(entry.modulus, Width);
    log_n = k;
    split = ntt_split(k, TileLog);
    num_passes = int'(split.num_passes);
    for (int p = 0; p < MaxPasses; p++) begin
      pass_log[p] = int'(split.pass_log[p]);
    end
    root = unit_root ? num_t'(1) : pow(f, entry.root, longint'(1) << (entry.log_order - k));
    if (!unit_root) begin
      void'(check(root_log_order(f, root) == k, "root of the wrong order"));
    end
    foreach (scale_value[i]) begin
      case ($urandom_range(
          0, 7
      ))
        0: scale_value[i] = num_t'(1);
        1: scale_value[i] = f.modulus - 1;
        default: begin
          scale_value[i] = random_below(f.modulus);
          if (scale_value[i] == '0) begin
            scale_value[i] = num_t'(1);
          end
        end
      endcase
    end
    for (int base = 0; base < 5; base++) begin
      squares[base][0] = (base == Root) ? root : scale_value[base];
      for (int j = 1; j < 64; j++) begin
        squares[base][j] = mul(f, squares[base][j-1], squares[base][j-1]);
      end
    end

    while (!idle) begin
      @(negedge clk);
    end
    job.desc.src_base = {$urandom(), $urandom()} & ~addr_t'(63);
    job.desc.dst_base = {$urandom(), $urandom()} & ~addr_t'(63);
    job.desc.scratch_base = {$urandom(), $urandom()} & ~addr_t'(63);
    job.desc.stride = {$urandom(), $urandom()} & ~addr_t'(63);
    job.desc.log_n = log_t'(k);
    job.desc.num_vectors = vector_t'(num_vectors);
    job.desc.context_idx = 2'($urandom());
    job.desc.prescale_en = prescale;
    job.desc.postscale_en = postscale;
    job.desc.job_id = job_id_t'($urandom());
    job.desc.root = elem_t'(to_mont(f, root));
    job.desc.pre_mul = elem_t'(to_mont(f, scale_value[PreMul]));
    job.desc.pre_ratio = elem_t'(to_mont(f, scale_value[PreRatio]));
    job.desc.post_mul = elem_t'(to_mont(f, scale_value[PostMul]));
    job.desc.post_ratio = elem_t'(to_mont(f, scale_value[PostRatio]));
    job.ctx.modulus = elem_t'(f.modulus);
    job.ctx.mont_ninv = f.ninv;
    job.ctx.mont_one = elem_t'(f.mont_one);
    plan.log_n = log_t'(k);
    plan.split = split;
    plan.num_vectors = vector_t'(num_vectors);
    plan.prescale_en = prescale;
    plan.postscale_en = postscale;
    job_start = 1'b1;
    job_start_cycle = cycle + 1;
    table_ready_cycle = -1;
    job_active = 1'b1;
    last_progress = cycle;
    @(negedge clk);
    job_start = 1'b0;
    $display(
        "job: k %0d (%0d passes: %0d %0d %0d %0d), %0d vectors, pre %0d, post %0d, modulus %0d", k,
        num_passes, pass_log[0], pass_log[1], pass_log[2], pass_log[3], num_vectors, prescale,
        postscale, modulus_index);
  endtask

  // TABLE
  typedef struct {
    bit valid;
    int addr;
  } table_read_t;

  table_read_t table_pipe       [TwiddleReadLatency][Lanes];
  int          table_entries;
  num_t        table_expected   [                ];
  int          table_reads_done;

  task automatic expect_table();
    num_t u;
    u = (num_passes == 1) ? root : pow(f, root, longint'(1) << (log_n - pass_log[0]));
    table_entries = 1 << (pass_log[0] - 1);
    table_expected = new[table_entries];
    foreach (table_expected[i]) begin
      table_expected[i] = to_mont(f, pow(f, u, i));
    end
  endtask

  // Reads the whole table through one lane in a random order
  task automatic read_table(int lane, int gap_pct);
    int order[];
    order = new[table_entries];
    foreach (order[i]) begin
      order[i] = i;
    end
    order.shuffle();
    foreach (order[i]) begin
      while (chance(
          gap_pct
      )) begin
        @(negedge clk);
        tw_rd_en[lane] = 1'b0;
      end
      @(negedge clk);
      tw_rd_en[lane]   = 1'b1;
      tw_rd_addr[lane] = (TileLog - 1)'(order[i]);
    end
    @(negedge clk);
    tw_rd_en[lane] = 1'b0;
    repeat (TwiddleReadLatency + 1) @(negedge clk);
    table_reads_done++;
  endtask

  task automatic wait_table();
    while (!table_ready) begin
      @(negedge clk);
    end
  endtask

  // STREAMS
  typedef struct {
    num_t   value;
    int     tile;
    longint index;
    longint size;
    bit     full;
  } factor_entry_t;

  factor_entry_t offered_factors[2] [$];
  factor_entry_t expected       [2] [$];
  bit            cmd_taken      [2];
  int            tiles_issued   [2];
  int            ready_pct      [2];
  int            cmd_gap_pct;
  bit            stop_streams;
  longint        stop_cycle;
  int            issuers_active;
  bit            measure_rate;
  longint        tile_first     [2];
  real           worst_rate     [2];
  int            rate_tiles     [2];
  int            factors_checked[2];

  task automatic issue_side(int side);
    issuers_active++;
    foreach (side_tiles[side][i]) begin
      factor_tile_t t;
      longint       rows;
      longint       cols;
      t = side_tiles[side][i];
      while (chance(
          cmd_gap_pct
      )) begin
        repeat ($urandom_range(1, 30)) @(negedge clk);
      end
      if (stop_streams || cycle >= stop_cycle) begin
        break;
      end
      rows = longint'(t.cmd.num_rows);
      cols = longint'(1) << t.cmd.col_log;
      // Every factor of the tile, put in the expected order when the command is taken
      offered_factors[side].delete();
      for (longint r = 0; r < rows; r++) begin
        for (longint e = 0; e < cols; e++) begin
          factor_entry_t entry;
          entry.value = expected_factor(t, r, e);
          entry.tile  = i;
          entry.index = r * cols + e;
          entry.size  = rows * cols;
          entry.full  = t.full;
          offered_factors[side].push_back(entry);
        end
      end
      cmd[side] = t.cmd;
      cmd_taken[side] = 1'b0;
      cmd_valid[side] = 1'b1;
      do begin
        @(negedge clk);
      end while (!cmd_taken[side] && !abandon);
      cmd_valid[side] = 1'b0;
      cmd[side] = ksv_ntt_factor_cmd_t'($bits(ksv_ntt_factor_cmd_t)'({$urandom(), $urandom()}));
      if (!cmd_taken[side]) begin
        // Withdrawn by the abandon
        break;
      end
      tiles_issued[side]++;
      // The sequencer keeps at most a few tiles ahead of the consumer
      while (expected[side].size() > 3 * int'(TileSize) && !stop_streams && cycle < stop_cycle) begin
        @(negedge clk);
      end
    end
    issuers_active--;
  endtask

  task automatic drive_ready(int side);
    forever begin
      @(negedge clk);
      factor_ready[side] = chance(ready_pct[side]);
    end
  endtask

  // MONITOR
  word_t held_factor   [2];
  bit    factor_waiting[2];
  int    idle_run;

  always @(posedge clk) begin
    if (rst_n) begin
      // Idle while the unit holds work, checked before this cycle's handshakes
      if (idle && !abandon) begin
        if (expected[Load].size() != 0 || expected[Store].size() != 0) begin
          fail($sformatf(
               "idle with %0d and %0d factors owed", expected[Load].size(), expected[Store].size()
               ));
        end
        if (job_active && cycle >= job_start_cycle && !table_ready) begin
          fail("idle while the table is built");
        end
      end
      idle_run = idle ? idle_run + 1 : 0;

      // Table reads, data TwiddleReadLatency cycles after the address
      for (int l = 0; l < int'(Lanes); l++) begin
        table_read_t entry;
        entry = table_pipe[TwiddleReadLatency-1][l];
        if (entry.valid) begin
          void'(check(
              tw_rd_data[l] === word_t'(table_expected[entry.addr]),
              $sformatf(
                  "lane %0d table entry %0d is %h, expected %h",
                  l,
                  entry.addr,
                  tw_rd_data[l],
                  table_expected[entry.addr])
          ));
        end
      end
      for (int s = TwiddleReadLatency - 1; s > 0; s--) begin
        table_pipe[s] = table_pipe[s-1];
      end
      for (int l = 0; l < int'(Lanes); l++) begin
        table_pipe[0][l].valid = tw_rd_en[l];
        table_pipe[0][l].addr  = int'(tw_rd_addr[l]);
        if (tw_rd_en[l]) begin
          void'(check(table_ready, "table read before table_ready"));
          void'(check(int'(tw_rd_addr[l]) < table_entries, "table read past the table"));
          last_progress = cycle;
        end
      end

      // Table ready
      if (job_active && cycle >= job_start_cycle) begin
        if (table_ready && table_ready_cycle < 0) begin
          table_ready_cycle = cycle;
          $display("table of %0d entries ready %0d cycles after the job start", table_entries,
                   cycle - job_start_cycle);
        end
        if (table_ready_cycle >= 0) begin
          void'(check(table_ready, "table_ready dropped during the job"));
        end
      end
      if (job_active && cycle == job_start_cycle && table_entries > 1) begin
        void'(check(!table_ready, "table_ready high in the cycle after the job start"));
      end

      // Factors
      for (int side = 0; side < 2; side++) begin
        if (factor_waiting[side]) begin
          void'(check(
              factor_valid[side] && factor[side] === held_factor[side] || abandon,
              $sformatf(
                  "side %0d factor changed or withdrawn before its handshake", side)
          ));
        end
        factor_waiting[side] = factor_valid[side] && !factor_ready[side];
        held_factor[side] = factor[side];
        if (factor_valid[side] && factor_ready[side] && !abandon) begin
          last_progress = cycle;
          if (check(
                  expected[side].size() != 0, $sformatf("side %0d factor with none expected", side)
              )) begin
            factor_entry_t entry;
            entry = expected[side].pop_front();
            factors_checked[side]++;
            void'(check(
                factor[side] === word_t'(entry.value),
                $sformatf(
                    "side %0d tile %0d (%s) factor %0d is %h, expected %h",
                    side,
                    entry.tile,
                    describe(
                        side, entry.tile
                    ),
                    entry.index,
                    factor[side],
                    entry.value)
            ));
            if (entry.index == 0) begin
              tile_first[side] = cycle;
            end
            if (entry.index == entry.size - 1 && entry.full && entry.size > 1) begin
              real rate;
              rate = real'(entry.size - 1) / real'(cycle - tile_first[side]);
              rate_tiles[side]++;
              if (rate < worst_rate[side]) begin
                worst_rate[side] = rate;
              end
              if (measure_rate) begin
                $display("side %0d tile %0d (%s): %0d factors, %.3f per cycle", side, entry.tile,
                         describe(side, entry.tile), entry.size, rate);
                void'(check(rate >= MinRate, $sformatf("side %0d factor rate %.3f", side, rate)));
              end
            end
          end
        end
        if (cmd_valid[side] && cmd_ready[side] && !cmd_taken[side]) begin
          last_progress = cycle;
          while (offered_factors[side].size() != 0) begin
            expected[side].push_back(offered_factors[side].pop_front());
          end
          cmd_taken[side] = 1'b1;
        end
      end

    end
  end

  function automatic string describe(int side, int index);
    factor_tile_t t;
    if (index >= side_tiles[side].size()) begin
      return "?";
    end
    t = side_tiles[side][index];
    return $sformatf(
        "%s pass %0d vector %0d tile %0d rows %0d col_log %0d restart %0d",
        t.cmd.kind.name(),
        t.pass,
        t.vector,
        t.tile,
        t.cmd.num_rows,
        t.cmd.col_log,
        t.cmd.restart
    );
  endfunction

  // RUNNING A JOB
  // Runs a job, issuing the factor commands of the sides in the mask (bit 0 load, bit 1 store)
  task automatic run_job(int modulus_index, int k, int num_vectors, bit prescale, bit postscale,
                         longint tiles_per_vector, int max_vectors, bit unit_root,
                         bit read_whole_table, logic [1:0] sides = 2'b11);
    start_job(modulus_index, k, num_vectors, prescale, postscale, unit_root);
    plan_tiles(num_vectors, prescale, postscale, tiles_per_vector, max_vectors);
    for (int side = 0; side < 2; side++) begin
      if (!sides[side]) begin
        side_tiles[side].delete();
      end
    end
    expect_table();
    stop_cycle = longint'(64'h7fff_ffff_ffff_ffff);
    tiles_issued[Load] = 0;
    tiles_issued[Store] = 0;
    table_reads_done = 0;
    fork
      begin
        // The load side may start before the table is ready
        if (measure_rate) begin
          wait_table();
        end
        issue_side(Load);
      end
      begin
        if (measure_rate) begin
          wait_table();
        end
        issue_side(Store);
      end
      begin
        wait_table();
        if (read_whole_table) begin
          fork
            read_table(0, 30);
            if (Lanes > 1) begin
              read_table(1, 30);
            end
          join
        end
      end
    join
    while (expected[Load].size() != 0 || expected[Store].size() != 0) begin
      @(negedge clk);
    end
    repeat (Latency + 10) @(negedge clk);
    void'(check(idle, "not idle after the last factor"));
    void'(check(
        tiles_issued[Load] == side_tiles[Load].size()
                && tiles_issued[Store] == side_tiles[Store].size(),
        "not every tile issued"
    ));
    job_active = 1'b0;
  endtask

  // Abandons a job in the middle of its streams, then checks that the unit drains and stays idle
  task automatic abandon_job(int modulus_index, int k, int num_vectors);
    longint       owed;
    bit           withdraw;
    logic   [1:0] withdrawn;
    start_job(modulus_index, k, num_vectors, 1'b1, 1'b1, 1'b0);
    plan_tiles(num_vectors, 1'b1, 1'b1, 4, 2);
    expect_table();
    owed = 0;
    for (int side = 0; side < 2; side++) begin
      foreach (side_tiles[side][i]) begin
        owed += longint'(side_tiles[side][i].cmd.num_rows) << side_tiles[side][i].cmd.col_log;
      end
    end
    // The abandon rises at a random point. The sequencer drops a command still offered in the
    // cycle the abandon rises, so half the rounds wait for an offered command to withdraw and the
    // others stop the streams first.
    withdraw = chance(50);
    stop_streams = 1'b0;
    stop_cycle = longint'(64'h7fff_ffff_ffff_ffff);
    fork
      issue_side(Load);
      issue_side(Store);
    join_none
    repeat ($urandom_range(1, int'(owed / 2) + 2 * Latency)) @(negedge clk);
    if (withdraw) begin
      longint limit;
      limit = cycle + 4 * longint'(TileSize) + 1000;
      while (!(cmd_valid[Load] && !cmd_taken[Load]) && !(cmd_valid[Store] && !cmd_taken[Store])
             && issuers_active != 0 && cycle < limit) begin
        @(negedge clk);
      end
      withdrawn = {cmd_valid[Store] && !cmd_taken[Store], cmd_valid[Load] && !cmd_taken[Load]};
      abandon = 1'b1;
      stop_streams = 1'b1;
      cmd_valid[Load] = 1'b0;
      cmd_valid[Store] = 1'b0;
    end else begin
      stop_streams = 1'b1;
      while (issuers_active != 0 || cmd_valid[Load] || cmd_valid[Store]) begin
        @(negedge clk);
      end
      withdrawn = '0;
      abandon   = 1'b1;
    end
    $display("abandon with %0d and %0d factors owed, table ready %0d, commands withdrawn %b",
             expected[Load].size(), expected[Store].size(), table_ready, withdrawn);
    repeat (2) @(negedge clk);
    while (issuers_active != 0) begin
      @(negedge clk);
    end
    expected[Load].delete();
    expected[Store].delete();
    begin
      longint start;
      start = cycle;
      while (idle_run < 2) begin
        @(negedge clk);
        if (cycle - start > longint'(4 * Latency + TileSize + 100)) begin
          fail("not idle after abandon");
          break;
        end
      end
    end
    repeat ($urandom_range(
        10, 50
    )) begin
      @(negedge clk);
      void'(check(
          idle && !factor_valid[Load] && !factor_valid[Store],
          "busy or a factor offered after draining"
      ));
    end
    abandon = 1'b0;
    stop_streams = 1'b0;
    job_active = 1'b0;
    @(negedge clk);
  endtask

  // SCENARIOS
  function automatic int random_modulus();
    return $urandom_range(0, moduli.size() - 1);
  endfunction

  function automatic int batch_size(int k);
    if (k <= int'(TileLog)) begin
      int group;
      group = 1 << (TileLog - k);
      // Two full tiles and a part-filled one
      return (group == 1) ? 3 : 2 * group + $urandom_range(1, group - 1);
    end
    return (k + 1 < int'(TileLog) * 2) ? 2 : 1;
  endfunction

  int log_list[$];

  task automatic scenario_table();
    foreach (log_list[i]) begin
      run_job(random_modulus(), log_list[i], 1, 1'b0, 1'b0, 0, 0, 1'b0, 1'b1);
    end
    // A root of one gives a table of ones
    run_job(random_modulus(), log_list[$], 1, 1'b0, 1'b0, 0, 0, 1'b1, 1'b1);
  endtask

  // Both streams at once with random backpressure, for every kind of job
  // With all_kinds every combination of the scale enables runs, otherwise both enables and one
  // other combination.
  task automatic scenario_factors(longint tiles_per_vector, int max_vectors, bit all_kinds);
    foreach (log_list[i]) begin
      int     k;
      int     other;
      longint limit;
      k = log_list[i];
      // Whole jobs where they fit in the run time, otherwise the first tiles of every pass
      limit = (TileLog < 12 && k > 12 && tiles_per_vector > 40) ? 40 : tiles_per_vector;
      // Multi-pass jobs always have inter-pass factors, single passes only the scale ones
      other = $urandom_range((k <= int'(TileLog)) ? 1 : 0, 2);
      for (int kinds = 0; kinds < 4; kinds++) begin
        if ((kinds == 0 && k <= int'(TileLog)) || !(all_kinds || kinds == 3 || kinds == other))
        begin
          continue;
        end
        run_job(random_modulus(), k, batch_size(k), kinds[0], kinds[1], limit, max_vectors, 1'b0,
                kinds == 3);
      end
    end
  endtask

  // One stream alone, always ready, on tiles of 2^TileLog elements
  task automatic scenario_rate(longint tiles_per_vector);
    measure_rate = 1'b1;
    ready_pct[Load] = 100;
    ready_pct[Store] = 100;
    cmd_gap_pct = 0;
    foreach (log_list[i]) begin
      int k;
      k = log_list[i];
      run_job(random_modulus(), k, batch_size(k), 1'b1, 1'b0, tiles_per_vector, 1, 1'b0, 1'b0,
              2'b01);
      run_job(random_modulus(), k, batch_size(k), 1'b0, 1'b1, tiles_per_vector, 1, 1'b0, 1'b0,
              2'b10);
    end
    void'(check(rate_tiles[Load] > 0 && rate_tiles[Store] > 0, "no tile measured"));
    $display("worst factor rate: load %.3f over %0d tiles, store %.3f over %0d tiles",
             worst_rate[Load], rate_tiles[Load], worst_rate[Store], rate_tiles[Store]);
  endtask

  task automatic scenario_abandon(int rounds);
    for (int r = 0; r < rounds; r++) begin
      int modulus_index;
      int k;
      modulus_index = random_modulus();
      k = log_list[$urandom_range(0, log_list.size()-1)];
      abandon_job(modulus_index, k, batch_size(k));
      k = log_list[$urandom_range(0, log_list.size()-1)];
      run_job((modulus_index + 1) % moduli.size(), k, batch_size(k), 1'b1, 1'b1, 4, 2, 1'b0, 1'b1);
    end
  endtask

  // MAIN
  initial begin
    string mode;
    int    seed;
    bit    one_sided;
    cycle = 0;
    last_progress = 0;
    num_checks = 0;
    num_errors = 0;
    job_active = 1'b0;
    job_start = 1'b0;
    job = '0;
    plan = '0;
    tw_rd_en = '0;
    tw_rd_addr = '0;
    abandon = 1'b0;
    stop_streams = 1'b0;
    stop_cycle = 0;
    issuers_active = 0;
    measure_rate = 1'b0;
    table_entries = 0;
    job_start_cycle = 0;
    table_ready_cycle = -1;
    idle_run = 0;
    for (int side = 0; side < 2; side++) begin
      cmd[side] = '0;
      cmd_valid[side] = 1'b0;
      cmd_taken[side] = 1'b0;
      factor_ready[side] = 1'b0;
      factor_waiting[side] = 1'b0;
      worst_rate[side] = 1.0;
      rate_tiles[side] = 0;
      factors_checked[side] = 0;
      ready_pct[side] = 70;
    end
    for (int s = 0; s < TwiddleReadLatency; s++) begin
      for (int l = 0; l < int'(Lanes); l++) begin
        table_pipe[s][l].valid = 1'b0;
      end
    end
    cmd_gap_pct = 20;
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "factors";
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 20000000;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (TileLog >= 12) begin
      log_list = '{1, 10, 12, 13, 16, 23};
    end else begin
      for (int k = 1; k <= 16; k++) begin
        log_list.push_back(k);
      end
    end
    $display("tb_ksv_ntt_twiddle: TileLog %0d, ElemWidth %0d, NumLanes %0d, mode %s", TileLog,
             Width, Lanes, mode);

    read_fields();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    fork
      drive_ready(Load);
      drive_ready(Store);
    join_none

    case (mode)
      "table": scenario_table();
      "factors": begin
        if (TileLog >= 12) begin
          scenario_factors(2, 2, 1'b0);
        end else if (Width > 64) begin
          scenario_factors(16, 2, 1'b1);
        end else begin
          scenario_factors(1 << 20, 1 << 16, 1'b1);
        end
      end
      // Ready on both streams with command gaps, so that short chains run at their rate
      "factors_tight": begin
        ready_pct[Load]  = 100;
        ready_pct[Store] = 100;
        scenario_factors(TileLog >= 12 ? 2 : 1 << 20, TileLog >= 12 ? 2 : 1 << 16, TileLog < 12);
      end
      // Sub-problem restarts of the inter-pass factors at the shipped size
      "restart": begin
        log_list = '{23};
        ready_pct[Load] = 100;
        ready_pct[Store] = 100;
        scenario_factors(9, 1, 1'b0);
      end
      "short_chains": begin
        log_list = (TileLog >= 12) ? '{1, 2, 21, 22} : '{1, 2, 9, 10, 16};
        ready_pct[Load] = 90;
        ready_pct[Store] = 90;
        cmd_gap_pct = 0;
        scenario_factors(TileLog >= 12 ? 2 : 1 << 20, 2, TileLog < 12);
      end
      "rate": scenario_rate(TileLog >= 12 ? 3 : 8);
      "abandon": scenario_abandon(TileLog >= 12 ? 3 : 10);
      default: $fatal(1, "unknown mode %s", mode);
    endcase

    repeat (10) @(negedge clk);
    void'(check(idle, "not idle at the end"));
    $display("%0d load and %0d store factors, %0d checks, %0d errors, %0d cycles",
             factors_checked[Load], factors_checked[Store], num_checks, num_errors, cycle);
    if (num_errors == 0 && num_checks > 100) begin
      $display("TEST PASSED");
    end else if (num_errors == 0) begin
      $display("TEST FAILED: only %0d checks", num_checks);
    end
    $finish;
  end

endmodule
