// Whole-tile testbench of the NTT lanes and tile buffers against the wide-integer model.
module tb_ksv_ntt_bfly;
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

  localparam int unsigned NumPorts = 2 * Lanes;
  localparam int unsigned TileSize = 1 << TileLog;
  localparam int unsigned TableSize = TileSize / 2;
  localparam int unsigned LaneLatency = TileReadLatency + ModAddLatency + mont_latency(Width);
  localparam int unsigned StallLimit = 20 * LaneLatency + 2000;
  localparam int unsigned MaxErrors = 8;

  typedef logic [Width-1:0] word_t;
  typedef logic [TileLog-1:0] tile_addr_t;

  // DUT
  logic                                            clk;
  logic                                            rst_n;
  word_t                                           modulus;
  logic              [  NinvBits-1:0]              ninv;

  ksv_ntt_bfly_cmd_t                               cmd;
  logic                                            cmd_valid;
  logic                                            cmd_ready;
  logic                                            done;
  buf_idx_t                                        done_buffer;
  logic                                            abandon;
  logic                                            idle;
  logic              [     Lanes-1:0]              tw_rd_en;
  logic              [     Lanes-1:0][TileLog-2:0] tw_rd_addr;
  word_t             [     Lanes-1:0]              tw_rd_data;
  logic              [           1:0]              perf_butterflies;

  buf_phase_e        [NumBuffers-1:0]              buf_phase;
  shape_t            [NumBuffers-1:0]              buf_log_cols;
  buf_idx_t                                        ld_wr_buffer;
  logic              [           1:0]              ld_wr_en;
  tile_addr_t        [           1:0]              ld_wr_addr;
  word_t             [           1:0]              ld_wr_data;
  buf_idx_t                                        st_rd_buffer;
  logic              [           1:0]              st_rd_en;
  tile_addr_t        [           1:0]              st_rd_addr;
  word_t             [           1:0]              st_rd_data;
  buf_idx_t                                        ln_rd_buffer;
  logic              [  NumPorts-1:0]              ln_rd_en;
  tile_addr_t        [  NumPorts-1:0]              ln_rd_addr;
  word_t             [  NumPorts-1:0]              ln_rd_data;
  buf_idx_t                                        ln_wr_buffer;
  logic              [  NumPorts-1:0]              ln_wr_en;
  tile_addr_t        [  NumPorts-1:0]              ln_wr_addr;
  word_t             [  NumPorts-1:0]              ln_wr_data;

  ksv_ntt_bfly #(
      .Cfg(Cfg)
  ) u_bfly (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .modulus_i         (modulus),
      .ninv_i            (ninv),
      .cmd_i             (cmd),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .done_o            (done),
      .done_buffer_o     (done_buffer),
      .abandon_i         (abandon),
      .idle_o            (idle),
      .ln_rd_buffer_o    (ln_rd_buffer),
      .ln_rd_en_o        (ln_rd_en),
      .ln_rd_addr_o      (ln_rd_addr),
      .ln_rd_data_i      (ln_rd_data),
      .ln_wr_buffer_o    (ln_wr_buffer),
      .ln_wr_en_o        (ln_wr_en),
      .ln_wr_addr_o      (ln_wr_addr),
      .ln_wr_data_o      (ln_wr_data),
      .tw_rd_en_o        (tw_rd_en),
      .tw_rd_addr_o      (tw_rd_addr),
      .tw_rd_data_i      (tw_rd_data),
      .perf_butterflies_o(perf_butterflies)
  );

  ksv_ntt_tile #(
      .Cfg(Cfg)
  ) u_tile (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .buf_phase_i   (buf_phase),
      .buf_log_cols_i(buf_log_cols),
      .ld_wr_buffer_i(ld_wr_buffer),
      .ld_wr_en_i    (ld_wr_en),
      .ld_wr_addr_i  (ld_wr_addr),
      .ld_wr_data_i  (ld_wr_data),
      .st_rd_buffer_i(st_rd_buffer),
      .st_rd_en_i    (st_rd_en),
      .st_rd_addr_i  (st_rd_addr),
      .st_rd_data_o  (st_rd_data),
      .ln_rd_buffer_i(ln_rd_buffer),
      .ln_rd_en_i    (ln_rd_en),
      .ln_rd_addr_i  (ln_rd_addr),
      .ln_rd_data_o  (ln_rd_data),
      .ln_wr_buffer_i(ln_wr_buffer),
      .ln_wr_en_i    (ln_wr_en),
      .ln_wr_addr_i  (ln_wr_addr),
      .ln_wr_data_i  (ln_wr_data)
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

  function automatic bit check(bit condition, string what);
    num_checks++;
    if (!condition) begin
      fail(what);
    end
    return condition;
  endfunction

  // JOBS AND TILES
  // A job fixes the modulus and the twiddle table. Its table holds u^i in Montgomery form for
  // i below 2^(log_order - 1), with u of order exactly 2^log_order, and random values above,
  // so that a read past the job's table gives a wrong result.
  class tile_c;
    int     id;
    int     buffer;
    int     log_rows;
    int     log_cols;
    int     tw_shift;
    bit     column_load;
    bit     column_store;
    int     used_cols;  // columns past this are padding, never stored
    bit     stale_padding;  // padding left unwritten rather than loaded with values of any size
    num_t   data                                                                                [];
    num_t   result                                                                              [];
    longint butterflies;
    longint accept_cycle;
    longint done_cycle;
    bit     stored;

    function int unsigned size();
      return 1 << (log_rows + log_cols);
    endfunction
  endclass

  class job_c;
    field_t f;
    int     log_order;
    bit     ones;
    num_t   u;
    tile_c  tiles     [$];
  endclass

  typedef struct {
    num_t modulus;
    num_t root;
    int   log_order;
  } modulus_entry_t;

  modulus_entry_t moduli        [        $];
  num_t           twiddle_table [TableSize];
  int             table_entries;
  field_t         current_field;
  bit             job_running;

  // Stimulus knobs, in percent
  int             load_gap_pct;
  int             store_gap_pct;
  int             cmd_gap_pct;
  int             max_cmd_gap;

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

  // Data patterns: 0 random with edges, 1 zeros, 2 p - 1, 3 alternating 0 and p - 1, 4 one hot
  function automatic num_t pattern_value(field_t f, int pattern, int index, int hot);
    case (pattern)
      1: return '0;
      2: return f.modulus - 1;
      3: return index[0] ? f.modulus - 1 : '0;
      4: return (index == hot) ? num_t'(1) : '0;
      default: begin
        case ($urandom_range(
            0, 9
        ))
          0: return '0;
          1: return f.modulus - 1;
          2: return num_t'(1);
          default: return random_below(f.modulus);
        endcase
      end
    endcase
  endfunction

  function automatic job_c new_job(int modulus_index, int log_order, bit ones);
    job_c           job;
    modulus_entry_t entry;
    entry = moduli[modulus_index];
    job = new();
    job.f = field_init(entry.modulus, Width);
    job.log_order = log_order;
    job.ones = ones;
    job.u = pow(job.f, entry.root, longint'(1) << (entry.log_order - log_order));
    if (!ones) begin
      void'(check(root_log_order(job.f, job.u) == log_order, "root of the wrong order"));
    end
    return job;
  endfunction

  int next_tile_id;
  int next_buffer;

  // Adds a tile of 2^log_rows rows and 2^log_cols columns, the twiddle stride following from
  // the job's table order. With mont_domain the data is the Montgomery form of the pattern,
  // and the expected result the Montgomery form of the standard one.
  task automatic add_tile(job_c job, int log_rows, int log_cols, bit mont_domain, int pattern);
    tile_c      tile;
    num_array_t column;
    num_array_t result;
    num_t       w;
    int         cols;
    int         hot;
    tile = new();
    tile.id = next_tile_id++;
    tile.log_rows = log_rows;
    tile.log_cols = log_cols;
    tile.tw_shift = job.log_order - log_rows;
    tile.column_load = chance(50);
    tile.column_store = chance(50);
    tile.butterflies = longint'(1 << (log_rows - 1)) * log_rows * (1 << log_cols);
    tile.data = new[tile.size()];
    tile.result = new[tile.size()];
    hot = $urandom_range(0, tile.size() - 1);
    foreach (tile.data[i]) begin
      tile.data[i] = pattern_value(job.f, pattern, i, hot);
    end
    if (tile.tw_shift < 0) begin
      $fatal(1, "tile of %0d stages in a job of order %0d", log_rows, job.log_order);
    end
    w = pow(job.f, job.u, longint'(1) << tile.tw_shift);
    cols = 1 << log_cols;
    column = new[1 << log_rows];
    for (int b = 0; b < cols; b++) begin
      foreach (column[n]) begin
        column[n] = tile.data[n*cols+b];
      end
      result = job.ones ? hadamard(job.f, column, log_rows) : transform(job.f, column, w, log_rows);
      foreach (result[j]) begin
        int row;
        row = int'(bit_reverse(j, log_rows));
        tile.result[row*cols+b] = mont_domain ? to_mont(job.f, result[j]) : result[j];
      end
    end
    if (mont_domain) begin
      tile.data = array_to_mont(job.f, tile.data);
    end
    tile.used_cols = cols;
    tile.stale_padding = 1'b0;
    job.tiles.push_back(tile);
  endtask

  // Turns the job's last tile into the last tile of a single pass, which holds used_cols vectors
  // as columns in column layout. Its other columns hold stale data, which may be at or above the
  // modulus, and are transformed but never stored.
  task automatic pad_last_tile(job_c job, int used_cols);
    tile_c tile;
    int    cols;
    tile = job.tiles[$];
    cols = 1 << tile.log_cols;
    tile.used_cols = used_cols;
    tile.stale_padding = chance(50);
    tile.column_load = 1'b1;
    tile.column_store = 1'b1;
    foreach (tile.data[i]) begin
      if (i % cols >= used_cols) begin
        tile.data[i] = random_num() | (num_t'(1) << (Width - 1));
      end
    end
  endtask

  // Repeats the job's last tile with its data and result in the Montgomery domain
  task automatic add_mont_copy(job_c job);
    tile_c tile;
    tile_c last;
    last = job.tiles[$];
    tile = new last;
    tile.id = next_tile_id++;
    tile.data = array_to_mont(job.f, last.data);
    tile.result = array_to_mont(job.f, last.result);
    tile.column_load = chance(50);
    tile.column_store = chance(50);
    job.tiles.push_back(tile);
  endtask

  // SEQUENCER SIDE
  tile_c  load_queue         [         $];
  tile_c  compute_queue      [         $];
  tile_c  in_lanes           [         $];
  tile_c  store_queue        [         $];
  tile_c  offered;
  bit     cmd_taken;
  tile_c  compute_tile       [NumBuffers];
  tile_c  store_tile_of      [NumBuffers];
  bit     loader_busy;
  int     tiles_stored;
  bit     pipeline_stop;

  // Lane access scoreboard of every buffer in the compute phase
  int     reads              [NumBuffers] [TileSize];
  int     writes             [NumBuffers] [TileSize];

  int     max_in_lanes;
  longint perf_total;
  longint perf_expected_done;
  longint first_issue;
  longint last_issue;
  longint abandon_cycle;

  task automatic set_phase(int buffer, buf_phase_e phase, int log_cols);
    buf_phase[buffer] = phase;
    buf_log_cols[buffer] = shape_t'(log_cols);
  endtask

  task automatic load_tile(tile_c tile);
    int cols;
    int rows;
    int pairs;
    cols  = 1 << tile.log_cols;
    rows  = 1 << tile.log_rows;
    pairs = tile.size() / 2;
    for (int k = 0; k < pairs; k++) begin
      int first;
      int second;
      bit single;
      // A pair is columns e and e + 1 of a row, or rows e and e + 1 of a column
      if (tile.column_load && cols > 1) begin
        int col;
        int row;
        col = k / (rows / 2);
        row = 2 * (k % (rows / 2));
        first = row * cols + col;
        second = first + cols;
        if (col >= tile.used_cols && tile.stale_padding) begin
          continue;
        end
      end else begin
        first  = 2 * k;
        second = first + 1;
      end
      while (chance(
          load_gap_pct
      )) begin
        @(negedge clk);
        ld_wr_en = '0;
      end
      // Elements through the scale unit arrive one at a time, on either port
      single = chance(15);
      @(negedge clk);
      ld_wr_buffer = buf_idx_t'(tile.buffer);
      ld_wr_en = 2'b11;
      ld_wr_addr[0] = tile_addr_t'(first);
      ld_wr_addr[1] = tile_addr_t'(second);
      ld_wr_data[0] = word_t'(tile.data[first]);
      ld_wr_data[1] = word_t'(tile.data[second]);
      if (single) begin
        ld_wr_en = 2'b01;
        @(negedge clk);
        ld_wr_en = 2'b10;
      end
      last_progress = cycle;
    end
    @(negedge clk);
    ld_wr_en   = '0;
    ld_wr_data = {random_num(), random_num()};
  endtask

  task automatic loader();
    forever begin
      tile_c tile;
      while (load_queue.size() == 0 || pipeline_stop) begin
        @(negedge clk);
      end
      tile = load_queue.pop_front();
      while (buf_phase[tile.buffer] != BufFree) begin
        @(negedge clk);
      end
      if (pipeline_stop) begin
        continue;
      end
      loader_busy = 1'b1;
      set_phase(tile.buffer, BufLoad, tile.log_cols);
      load_tile(tile);
      for (int a = 0; a < int'(TileSize); a++) begin
        reads[tile.buffer][a]  = 0;
        writes[tile.buffer][a] = 0;
      end
      compute_tile[tile.buffer] = tile;
      set_phase(tile.buffer, BufCompute, tile.log_cols);
      compute_queue.push_back(tile);
      loader_busy = 1'b0;
    end
  endtask

  task automatic issuer();
    forever begin
      tile_c tile;
      while (compute_queue.size() == 0 || pipeline_stop) begin
        @(negedge clk);
      end
      tile = compute_queue.pop_front();
      while (chance(
          cmd_gap_pct
      )) begin
        repeat ($urandom_range(1, max_cmd_gap)) @(negedge clk);
      end
      if (pipeline_stop) begin
        continue;
      end
      cmd.buffer = buf_idx_t'(tile.buffer);
      cmd.log_rows = shape_t'(tile.log_rows);
      cmd.log_cols = shape_t'(tile.log_cols);
      cmd.tw_shift = shape_t'(tile.tw_shift);
      offered = tile;
      cmd_taken = 1'b0;
      cmd_valid = 1'b1;
      do begin
        @(negedge clk);
      end while (!cmd_taken && !abandon);
      cmd_valid = 1'b0;
      offered = null;
      cmd = ksv_ntt_bfly_cmd_t'($bits(ksv_ntt_bfly_cmd_t)'($urandom()));
    end
  endtask

  // Store reads in flight, checked TileReadLatency cycles after their address
  typedef struct {
    bit    valid;
    tile_c tile;
    int    addr;
  } store_read_t;

  store_read_t store_pipe[TileReadLatency][2];

  task automatic store_tile(tile_c tile);
    int cols;
    int rows;
    int pairs;
    cols  = 1 << tile.log_cols;
    rows  = 1 << tile.log_rows;
    pairs = tile.size() / 2;
    for (int k = 0; k < pairs; k++) begin
      int first;
      int second;
      // A pair is columns e and e + 1 of a row, or rows r and r + 2^(m - 1) of a column, with
      // rows taken in bit-reversed order
      if (tile.column_store || cols == 1) begin
        int col;
        int row;
        col = k / (rows / 2);
        row = int'(bit_reverse(2 * (k % (rows / 2)), tile.log_rows));
        first = row * cols + col;
        second = first + (rows / 2) * cols;
        if (col >= tile.used_cols) begin
          continue;
        end
      end else begin
        int row;
        row = int'(bit_reverse(k / (cols / 2), tile.log_rows));
        first = row * cols + 2 * (k % (cols / 2));
        second = first + 1;
      end
      while (chance(
          store_gap_pct
      )) begin
        @(negedge clk);
        st_rd_en = '0;
      end
      @(negedge clk);
      st_rd_buffer = buf_idx_t'(tile.buffer);
      st_rd_en = 2'b11;
      st_rd_addr[0] = tile_addr_t'(first);
      st_rd_addr[1] = tile_addr_t'(second);
      last_progress = cycle;
    end
    @(negedge clk);
    st_rd_en = '0;
    repeat (TileReadLatency + 1) @(negedge clk);
  endtask

  task automatic storer();
    forever begin
      tile_c tile;
      while (store_queue.size() == 0) begin
        @(negedge clk);
      end
      tile = store_queue.pop_front();
      @(negedge clk);
      store_tile_of[tile.buffer] = tile;
      set_phase(tile.buffer, BufStore, tile.log_cols);
      store_tile(tile);
      set_phase(tile.buffer, BufFree, 0);
      tile.stored = 1'b1;
      tiles_stored++;
    end
  endtask

  // MONITOR
  function automatic bit banks_distinct(logic [NumPorts-1:0] enables, tile_addr_t addrs[NumPorts],
                                        int buffer);
    logic [NumBanks-1:0] used;
    used = '0;
    for (int i = 0; i < NumPorts; i++) begin
      if (enables[i]) begin
        logic [BankBits-1:0] bank;
        bank = tile_bank(MaxTileLog'(addrs[i]), buf_log_cols[buffer], TileLog);
        if (used[bank]) begin
          return 1'b0;
        end
        used[bank] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  int num_idle_cycles;

  // Read pattern of each of the last LaneLatency cycles, which the writes must repeat
  typedef struct packed {
    buf_idx_t                  buffer;
    logic [NumPorts-1:0]       en;
    tile_addr_t [NumPorts-1:0] addr;
  } access_t;

  access_t read_history[LaneLatency];

  always @(posedge clk) begin
    if (rst_n && job_running) begin
      // Store data
      for (int i = 0; i < 2; i++) begin
        store_read_t entry;
        entry = store_pipe[TileReadLatency-1][i];
        if (entry.valid) begin
          void'(check(
              st_rd_data[i] === word_t'(entry.tile.result[entry.addr]),
              $sformatf(
                  "tile %0d (m %0d, log_cols %0d, tw_shift %0d): element %0d (row %0d, column %0d) is %h, expected %h",
                  entry.tile.id,
                  entry.tile.log_rows,
                  entry.tile.log_cols,
                  entry.tile.tw_shift,
                  entry.addr,
                  entry.addr >> entry.tile.log_cols,
                  entry.addr % (1 << entry.tile.log_cols),
                  st_rd_data[i],
                  entry.tile.result[entry.addr])
          ));
        end
      end
      for (int stage = TileReadLatency - 1; stage > 0; stage--) begin
        store_pipe[stage] = store_pipe[stage-1];
      end
      for (int i = 0; i < 2; i++) begin
        store_pipe[0][i].valid = st_rd_en[i];
        store_pipe[0][i].addr  = int'(st_rd_addr[i]);
        if (st_rd_en[i]) begin
          void'(check(
              buf_phase[st_rd_buffer] == BufStore, "store read of a buffer not in BufStore"
          ));
          store_pipe[0][i].tile = store_tile_of[st_rd_buffer];
        end
      end

      // Lane reads
      if (ln_rd_en != '0) begin
        tile_addr_t addrs[NumPorts];
        int         b;
        tile_c      tile;
        last_progress = cycle;
        b = int'(ln_rd_buffer);
        tile = compute_tile[b];
        for (int i = 0; i < NumPorts; i++) begin
          addrs[i] = ln_rd_addr[i];
        end
        if (abandon && cycle - abandon_cycle > 2) begin
          fail("lane read after abandon");
        end
        if (check(
                buf_phase[b] == BufCompute && tile != null,
                $sformatf(
                    "lane read of buffer %0d, which is not in BufCompute", b)
            )) begin
          void'(check(banks_distinct(ln_rd_en, addrs, b), "two lane reads on one bank"));
          for (int i = 0; i < NumPorts; i++) begin
            if (ln_rd_en[i]) begin
              int a;
              a = int'(addrs[i]);
              if (check(
                      a < int'(tile.size()),
                      $sformatf(
                          "lane read of address %0d past tile %0d", a, tile.id)
                  )) begin
                void'(check(
                    reads[b][a] == writes[b][a] && reads[b][a] < tile.log_rows,
                    $sformatf(
                        "tile %0d: lane read %0d of element %0d after %0d writes",
                        tile.id,
                        reads[b][a] + 1,
                        a,
                        writes[b][a])
                ));
                reads[b][a]++;
              end
            end
          end
        end
      end

      // The writes of a cycle are the reads of the cycle LaneLatency earlier
      begin
        access_t read_now;
        access_t write_now;
        access_t read_then;
        read_now  = '{buffer: ln_rd_buffer, en: ln_rd_en, addr: ln_rd_addr};
        write_now = '{buffer: ln_wr_buffer, en: ln_wr_en, addr: ln_wr_addr};
        read_then = read_history[LaneLatency-1];
        for (int i = 0; i < NumPorts; i++) begin
          if (!read_now.en[i]) begin
            read_now.addr[i] = '0;
          end
          if (!write_now.en[i]) begin
            write_now.addr[i] = '0;
          end
        end
        if (read_now.en == '0) begin
          read_now.buffer = '0;
        end
        if (write_now.en == '0) begin
          write_now.buffer = '0;
        end
        void'(check(
            write_now == read_then,
            $sformatf(
                "lane writes %p differ from the reads %0d cycles earlier %p",
                write_now,
                LaneLatency,
                read_then)
        ));
        for (int i = LaneLatency - 1; i > 0; i--) begin
          read_history[i] = read_history[i-1];
        end
        read_history[0] = read_now;
      end

      // Lane writes
      if (ln_wr_en != '0) begin
        tile_addr_t addrs[NumPorts];
        int         b;
        tile_c      tile;
        last_progress = cycle;
        b = int'(ln_wr_buffer);
        tile = compute_tile[b];
        for (int i = 0; i < NumPorts; i++) begin
          addrs[i] = ln_wr_addr[i];
        end
        if (check(
                buf_phase[b] == BufCompute && tile != null,
                $sformatf(
                    "lane write to buffer %0d, which is not in BufCompute", b)
            )) begin
          void'(check(banks_distinct(ln_wr_en, addrs, b), "two lane writes on one bank"));
          for (int i = 0; i < NumPorts; i++) begin
            if (ln_wr_en[i]) begin
              int a;
              a = int'(addrs[i]);
              if (check(
                      a < int'(tile.size()),
                      $sformatf(
                          "lane write of address %0d past tile %0d", a, tile.id)
                  )) begin
                void'(check(
                    writes[b][a] < reads[b][a],
                    $sformatf(
                        "tile %0d: lane write %0d of element %0d after %0d reads",
                        tile.id,
                        writes[b][a] + 1,
                        a,
                        reads[b][a])
                ));
                writes[b][a]++;
              end
            end
          end
        end
      end

      // Load writes, the testbench's own pattern
      if (ld_wr_en != '0) begin
        tile_addr_t addrs[NumPorts];
        for (int i = 0; i < NumPorts; i++) begin
          addrs[i] = (i < 2) ? ld_wr_addr[i] : '0;
        end
        void'(check(
            banks_distinct(
                NumPorts'(ld_wr_en), addrs, int'(ld_wr_buffer)
            ),
            "testbench load pair on one bank"
        ));
      end
      if (st_rd_en != '0) begin
        tile_addr_t addrs[NumPorts];
        for (int i = 0; i < NumPorts; i++) begin
          addrs[i] = (i < 2) ? st_rd_addr[i] : '0;
        end
        void'(check(
            banks_distinct(
                NumPorts'(st_rd_en), addrs, int'(st_rd_buffer)
            ),
            "testbench store pair on one bank"
        ));
      end

      // Twiddle reads stay inside the job's table
      for (int l = 0; l < int'(Lanes); l++) begin
        if (tw_rd_en[l]) begin
          void'(check(
              int'(tw_rd_addr[l]) < table_entries,
              $sformatf(
                  "lane %0d reads twiddle %0d of a table of %0d", l, tw_rd_addr[l], table_entries)
          ));
        end
      end

      // Idle, checked before this cycle's done and command
      if (idle && !abandon && in_lanes.size() > (done ? 1 : 0)) begin
        fail($sformatf("idle with %0d tiles in the lanes", in_lanes.size()));
      end
      num_idle_cycles = idle ? num_idle_cycles + 1 : 0;

      // Butterfly count
      if (perf_butterflies != 0) begin
        void'(check(perf_butterflies <= 2'(Lanes), "more butterflies in a cycle than lanes"));
        perf_total += longint'(perf_butterflies);
        if (first_issue < 0) begin
          first_issue = cycle;
        end
        last_issue = cycle;
      end

      // Done
      if (done) begin
        if (abandon) begin
          fail($sformatf("done for buffer %0d after abandon", done_buffer));
        end else if (check(in_lanes.size() != 0, "done with no tile in the lanes")) begin
          tile_c  tile;
          longint pending;
          tile = in_lanes.pop_front();
          tile.done_cycle = cycle;
          void'(check(
              int'(done_buffer) == tile.buffer,
              $sformatf(
                  "done for buffer %0d, tile %0d is in buffer %0d",
                  done_buffer,
                  tile.id,
                  tile.buffer)
          ));
          for (int a = 0; a < int'(tile.size()); a++) begin
            if (reads[tile.buffer][a] != tile.log_rows || writes[tile.buffer][a] != tile.log_rows)
            begin
              fail($sformatf(
                   "tile %0d done with element %0d read %0d and written %0d times",
                   tile.id,
                   a,
                   reads[tile.buffer][a],
                   writes[tile.buffer][a]
                   ));
              break;
            end
          end
          num_checks++;
          perf_expected_done += tile.butterflies;
          pending = 0;
          foreach (in_lanes[i]) begin
            pending += in_lanes[i].butterflies;
          end
          void'(check(
              perf_total >= perf_expected_done && perf_total <= perf_expected_done + pending,
              $sformatf(
                  "tile %0d done with %0d butterflies counted, %0d expected",
                  tile.id,
                  perf_total,
                  perf_expected_done)
          ));
          compute_tile[tile.buffer] = null;
          store_queue.push_back(tile);
          last_progress = cycle;
        end
      end

      // Command
      if (cmd_valid && cmd_ready) begin
        if (check(offered != null && !cmd_taken, "command taken twice")) begin
          offered.accept_cycle = cycle;
          in_lanes.push_back(offered);
          if (in_lanes.size() > max_in_lanes) begin
            max_in_lanes = in_lanes.size();
          end
          cmd_taken = 1'b1;
        end
      end
    end
  end

  // Twiddle table, data TwiddleReadLatency cycles after the address
  logic [Lanes-1:0]              tw_en_q;
  logic [Lanes-1:0][TileLog-2:0] tw_addr_q;

  always @(posedge clk) begin
    for (int l = 0; l < int'(Lanes); l++) begin
      tw_en_q[l] <= tw_rd_en[l] && rst_n;
      tw_addr_q[l] <= tw_rd_addr[l];
      tw_rd_data[l] <= tw_en_q[l] ? word_t'(twiddle_table[tw_addr_q[l]]) : word_t'(random_num());
    end
  end

  // RUNNING A JOB
  task automatic start_job(job_c job);
    while (!idle) begin
      @(negedge clk);
    end
    @(negedge clk);
    current_field = job.f;
    modulus = word_t'(job.f.modulus);
    ninv = job.f.ninv;
    table_entries = 1 << (job.log_order - 1);
    foreach (twiddle_table[i]) begin
      if (i < table_entries) begin
        twiddle_table[i] = job.ones ? job.f.mont_one : to_mont(job.f, pow(job.f, job.u, i));
      end else begin
        twiddle_table[i] = num_t'(random_num() % wide_t'(job.f.modulus));
      end
    end
    perf_total = 0;
    perf_expected_done = 0;
    first_issue = -1;
    last_issue = -1;
    tiles_stored = 0;
    job_running = 1'b1;
    // The multiplier copies the modulus a cycle late
    repeat (2) @(negedge clk);
    foreach (job.tiles[i]) begin
      job.tiles[i].buffer = next_buffer;
      next_buffer = (next_buffer + 1) % NumBuffers;
      load_queue.push_back(job.tiles[i]);
    end
  endtask

  task automatic finish_job(job_c job);
    while (tiles_stored < job.tiles.size()) begin
      @(negedge clk);
    end
    void'(check(
        perf_total == perf_expected_done,
        $sformatf(
            "%0d butterflies counted in the job, %0d expected", perf_total, perf_expected_done)
    ));
    repeat (4) @(negedge clk);
    void'(check(idle, "not idle after the last done"));
    foreach (job.tiles[i]) begin
      void'(check(job.tiles[i].stored, $sformatf("tile %0d not stored", job.tiles[i].id)));
    end
    job_running = 1'b0;
  endtask

  task automatic run_job(job_c job);
    start_job(job);
    finish_job(job);
  endtask

  // Abandons the job while a tile is in the lanes, then checks that the lanes drain, report idle
  // and give no done, and frees the buffers.
  task automatic abandon_job(job_c job);
    int wait_cycles;
    bit withdraw;
    start_job(job);
    while (in_lanes.size() == 0) begin
      @(negedge clk);
    end
    // Up to a little past the end of the first tile's issue, when the next may be in the lanes
    wait_cycles = $urandom_range(1, int'(in_lanes[0].butterflies / Lanes) + LaneLatency);
    repeat (wait_cycles) begin
      @(negedge clk);
    end
    // The sequencer drops a command still offered in the cycle the abandon rises. Half the
    // rounds do so, the others let the offered command be taken first.
    withdraw = chance(50) && cmd_valid && !cmd_taken;
    pipeline_stop = 1'b1;
    if (withdraw) begin
      cmd_valid = 1'b0;
    end else begin
      @(negedge clk);
      while (cmd_valid) begin
        @(negedge clk);
      end
    end
    abandon = 1'b1;
    abandon_cycle = cycle;
    $display("abandon at cycle %0d with %0d tiles in the lanes, %0d commands withdrawn", cycle,
             in_lanes.size(), withdraw);
    num_checks++;
    repeat (2) @(negedge clk);
    while (num_idle_cycles < 2) begin
      @(negedge clk);
      if (cycle - abandon_cycle > longint'(4 * LaneLatency + 40)) begin
        fail("lanes not idle after abandon");
        break;
      end
    end
    repeat ($urandom_range(
        10, 60
    )) begin
      @(negedge clk);
      void'(check(idle, "idle dropped during abandon"));
    end
    while (store_queue.size() != 0 || buf_phase_busy_storing() || loader_busy) begin
      @(negedge clk);
    end
    abandon = 1'b0;
    in_lanes.delete();
    load_queue.delete();
    compute_queue.delete();
    for (int b = 0; b < NumBuffers; b++) begin
      compute_tile[b] = null;
      set_phase(b, BufFree, 0);
    end
    @(negedge clk);
    pipeline_stop = 1'b0;
    job_running   = 1'b0;
  endtask

  function automatic bit buf_phase_busy_storing();
    foreach (buf_phase[b]) begin
      if (buf_phase[b] == BufStore) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // MODEL CHECK AGAINST GALOIS
  function automatic bit same(num_array_t a, num_array_t b);
    if (a.size() != b.size()) begin
      return 1'b0;
    end
    foreach (a[i]) begin
      if (a[i] != b[i]) begin
        return 1'b0;
      end
    end
    return 1'b1;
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
      num_t a;
      num_t b;
      num_t value;
      int   log_n;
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
          void'(check(
              mont_mul(
                  f, to_mont(f, a), to_mont(f, b)
              ) == to_mont(
                  f, mul(f, a, b)
              ),
              "model Montgomery round trip"
          ));
        end
        "dft", "wht": begin
          num_array_t x;
          num_array_t expected;
          num_array_t direct;
          num_array_t fast;
          num_t       w;
          void'($fscanf(fd, "%h", log_n));
          if (keyword == "dft") begin
            void'($fscanf(fd, "%h", w));
          end
          x = new[1 << log_n];
          expected = new[1 << log_n];
          foreach (x[i]) begin
            void'($fscanf(fd, "%h %h", x[i], expected[i]));
          end
          if (keyword == "dft") begin
            direct = dft(f, x, w);
            fast   = ntt(f, x, w, log_n);
            void'(check(
                same(
                    direct, expected
                ) && same(
                    fast, expected
                ),
                $sformatf(
                    "model transform of length %0d mod %h", 1 << log_n, p)
            ));
          end else begin
            void'(check(
                same(
                    hadamard(f, x, log_n), expected
                ),
                $sformatf(
                    "model Hadamard transform mod %h", p)
            ));
          end
        end
        default: $fatal(1, "unknown line %s in the field file", keyword);
      endcase
      count++;
    end
    $fclose(fd);
    if (moduli.size() < 3 || count < 20) begin
      fail($sformatf("field file has %0d moduli and %0d lines", moduli.size(), count));
    end
    self_check_model();
  endtask

  // The fast transform against the definition on every length a direct check can afford
  task automatic self_check_model();
    field_t     f;
    num_array_t x;
    num_t       u;
    f = field_init(moduli[0].modulus, Width);
    for (int log_n = 1; log_n <= 7; log_n++) begin
      u = pow(f, moduli[0].root, longint'(1) << (moduli[0].log_order - log_n));
      x = new[1 << log_n];
      foreach (x[i]) begin
        x[i] = random_below(f.modulus);
      end
      void'(check(
          same(
              dft(f, x, u), ntt(f, x, u, log_n)
          ),
          $sformatf(
              "model transforms differ at length %0d", 1 << log_n)
      ));
      void'(check(
          same(
              ntt(f, array_to_mont(f, x), u, log_n), array_to_mont(f, ntt(f, x, u, log_n))
          ),
          "model transform does not keep the Montgomery domain"
      ));
    end
  endtask

  // SCENARIOS
  function automatic int random_modulus();
    return $urandom_range(0, moduli.size() - 1);
  endfunction

  // Every shape, each as its own job with the table order of a single pass, in both domains
  task automatic scenario_shapes(int first_rows, int last_rows);
    for (int m = first_rows; m <= last_rows; m++) begin
      for (int c = 0; c <= int'(TileLog) - m; c++) begin
        job_c job;
        job = new_job(random_modulus(), m, 1'b0);
        add_tile(job, m, c, 1'b0, 0);
        add_mont_copy(job);
        run_job(job);
      end
    end
    // Full tiles of a later pass, whose table has one more stage
    for (int m = first_rows; m <= last_rows && m <= int'(TileLog) - 2; m++) begin
      job_c job;
      job = new_job(random_modulus(), m + 1, 1'b0);
      add_tile(job, m + 1, TileLog - m - 1, chance(50), 0);
      add_tile(job, m, TileLog - m, chance(50), 0);
      run_job(job);
    end
  endtask

  typedef struct {
    int rows;
    int cols;
    int shift;
  } shape_sample_t;

  task automatic scenario_sample(shape_sample_t samples[$]);
    foreach (samples[i]) begin
      job_c job;
      job = new_job(random_modulus(), samples[i].rows + samples[i].shift, 1'b0);
      add_tile(job, samples[i].rows, samples[i].cols, 1'b0, 0);
      add_mont_copy(job);
      $display("shape m %0d, log_cols %0d, tw_shift %0d", samples[i].rows, samples[i].cols,
               samples[i].shift);
      run_job(job);
    end
  endtask

  // Every modulus, with a full tile and a narrow one in both domains
  task automatic scenario_moduli(int rows);
    foreach (moduli[k]) begin
      job_c job;
      job = new_job(k, rows, 1'b0);
      add_tile(job, rows, TileLog - rows, chance(50), 0);
      add_tile(job, rows, 0, chance(50), 0);
      add_tile(job, rows - 1, TileLog - rows + 1, 1'b1, 0);
      run_job(job);
    end
  endtask

  // Zeros, p - 1, alternating and one-hot data on every modulus
  task automatic scenario_edges();
    foreach (moduli[k]) begin
      job_c job;
      int   m;
      m   = $urandom_range(1, TileLog);
      job = new_job(k, m, 1'b0);
      for (int pattern = 1; pattern <= 4; pattern++) begin
        add_tile(job, m, $urandom_range(0, TileLog - m), chance(50), pattern);
      end
      run_job(job);
    end
  endtask

  // A table of mont_one
  task automatic scenario_ones();
    for (int m = 1; m <= int'(TileLog) && m <= 8; m++) begin
      job_c job;
      job = new_job(random_modulus(), m, 1'b1);
      add_tile(job, m, 0, chance(50), 0);
      add_tile(job, m, $urandom_range(0, TileLog - m), chance(50), 0);
      run_job(job);
    end
  endtask

  // Tiles of every stage count back to back in one job, through the three buffers
  task automatic scenario_stream(int num_jobs, int tiles_per_job);
    for (int j = 0; j < num_jobs; j++) begin
      job_c job;
      int   log_order;
      log_order = (j % 2 == 0) ? TileLog : TileLog - 1;
      job = new_job(random_modulus(), log_order, 1'b0);
      for (int t = 0; t < tiles_per_job; t++) begin
        int m;
        // Mostly the two stage counts of one split, sometimes any
        if (chance(70)) begin
          m = log_order - $urandom_range(0, 1);
        end else begin
          m = $urandom_range(1, log_order);
        end
        add_tile(job, m, chance(70) ? TileLog - m : $urandom_range(0, TileLog - m), chance(20), 0);
      end
      run_job(job);
    end
    // The next tile must have been taken while the one before drained
    void'(check(max_in_lanes >= 2, "never two tiles in the lanes"));
  endtask

  // Last tiles of single passes, whose padding columns hold values of any size
  task automatic scenario_padding();
    for (int m = 1; m < int'(TileLog); m++) begin
      job_c job;
      int   groups;
      groups = 1 << (TileLog - m);
      job = new_job(random_modulus(), m, 1'b0);
      for (int t = 0; t < 3; t++) begin
        int used;
        int log_cols;
        used = $urandom_range(2, groups);
        log_cols = $clog2(used);
        add_tile(job, m, log_cols, chance(50), 0);
        // At least one padding column
        pad_last_tile(job, (used == (1 << log_cols)) ? used - 1 : used);
      end
      run_job(job);
    end
  endtask

  // Tiles too small to cover the lane latency, back to back
  task automatic scenario_small(int tiles_per_job);
    for (int m = 1; m <= 3; m++) begin
      job_c job;
      job = new_job(random_modulus(), m, 1'b0);
      for (int t = 0; t < tiles_per_job; t++) begin
        add_tile(job, m, (t % 4 == 3) ? 1 : 0, chance(30), 0);
      end
      run_job(job);
    end
    begin
      job_c job;
      job = new_job(random_modulus(), 3, 1'b0);
      for (int t = 0; t < 3 * tiles_per_job; t++) begin
        add_tile(job, $urandom_range(1, 3), 0, chance(30), 0);
      end
      run_job(job);
    end
  endtask

  // Abandon in the middle of a tile, then a job on another modulus that must be right
  task automatic scenario_abandon(int rounds);
    for (int r = 0; r < rounds; r++) begin
      job_c job;
      job_c next;
      int   m;
      int   k;
      k   = random_modulus();
      m   = $urandom_range(1, TileLog);
      job = new_job(k, m, 1'b0);
      repeat ($urandom_range(1, 4)) add_tile(job, m, $urandom_range(0, TileLog - m), 1'b0, 0);
      abandon_job(job);
      next = new_job((k + 1) % moduli.size(), TileLog - $urandom_range(0, 1), 1'b0);
      repeat (3) add_tile(next, next.log_order, TileLog - next.log_order, chance(50), 0);
      run_job(next);
    end
  endtask

  // Full tiles alone, which must issue one group of butterflies per cycle without a stall
  task automatic scenario_rate(shape_sample_t samples[$]);
    foreach (samples[i]) begin
      job_c   job;
      longint span;
      longint groups;
      job = new_job(random_modulus(), samples[i].rows + samples[i].shift, 1'b0);
      add_tile(job, samples[i].rows, samples[i].cols, 1'b0, 0);
      run_job(job);
      span   = last_issue - first_issue + 1;
      groups = job.tiles[0].butterflies / Lanes;
      $display("rate: m %0d, log_cols %0d: %0d butterflies issued over %0d cycles, %0d expected",
               samples[i].rows, samples[i].cols, job.tiles[0].butterflies, span, groups);
      if (TileLog >= 12 && samples[i].rows + samples[i].cols == int'(TileLog)) begin
        void'(check(span == groups, "full tile issued with stalls"));
      end
    end
  endtask

  // MAIN
  initial begin
    string         mode;
    int            seed;
    shape_sample_t samples[$];
    cycle = 0;
    last_progress = 0;
    num_checks = 0;
    num_errors = 0;
    job_running = 1'b0;
    pipeline_stop = 1'b0;
    loader_busy = 1'b0;
    next_tile_id = 0;
    next_buffer = 0;
    num_idle_cycles = 0;
    max_in_lanes = 0;
    table_entries = 0;
    abandon_cycle = 0;
    modulus = word_t'(1);
    ninv = '0;
    cmd = '0;
    cmd_valid = 1'b0;
    cmd_taken = 1'b0;
    offered = null;
    abandon = 1'b0;
    ld_wr_buffer = '0;
    ld_wr_en = '0;
    ld_wr_addr = '0;
    ld_wr_data = '0;
    st_rd_buffer = '0;
    st_rd_en = '0;
    st_rd_addr = '0;
    for (int b = 0; b < NumBuffers; b++) begin
      set_phase(b, BufFree, 0);
      compute_tile[b]  = null;
      store_tile_of[b] = null;
    end
    foreach (read_history[i]) begin
      read_history[i] = '0;
    end
    for (int s = 0; s < TileReadLatency; s++) begin
      store_pipe[s][0].valid = 1'b0;
      store_pipe[s][1].valid = 1'b0;
    end
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "shapes";
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 2000000;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    load_gap_pct  = 20;
    store_gap_pct = 20;
    cmd_gap_pct   = 30;
    max_cmd_gap   = 20;
    void'($value$plusargs("load_gap=%d", load_gap_pct));
    void'($value$plusargs("store_gap=%d", store_gap_pct));
    void'($value$plusargs("cmd_gap=%d", cmd_gap_pct));
    $display("tb_ksv_ntt_bfly: TileLog %0d, ElemWidth %0d, NumLanes %0d, mode %s", TileLog, Width,
             Lanes, mode);

    read_fields();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    fork
      loader();
      issuer();
      storer();
    join_none

    case (mode)
      "shapes": scenario_shapes(1, TileLog);
      "shapes_low": scenario_shapes(1, TileLog / 2);
      "shapes_high": scenario_shapes(TileLog / 2 + 1, TileLog);
      "sample": begin
        samples = '{
            '{rows: 12, cols: 0, shift: 0},
            '{rows: 8, cols: 4, shift: 0},
            '{rows: 11, cols: 1, shift: 0},
            '{rows: 1, cols: 11, shift: 0},
            '{rows: 11, cols: 1, shift: 1},
            '{rows: 7, cols: 5, shift: 1},
            '{rows: 3, cols: 0, shift: 0},
            '{rows: 6, cols: 3, shift: 0}
        };
        scenario_sample(samples);
      end
      "moduli": scenario_moduli(TileLog >= 12 ? 5 : TileLog);
      "edges": scenario_edges();
      "ones": scenario_ones();
      "stream": scenario_stream(2, TileLog >= 12 ? 4 : 24);
      "stream_tight": begin
        load_gap_pct  = 0;
        store_gap_pct = 0;
        cmd_gap_pct   = 0;
        scenario_stream(2, TileLog >= 12 ? 4 : 24);
      end
      "small": scenario_small(8);
      "padding": scenario_padding();
      "small_tight": begin
        load_gap_pct  = 0;
        store_gap_pct = 0;
        cmd_gap_pct   = 0;
        scenario_small(8);
      end
      "abandon": scenario_abandon(TileLog >= 12 ? 2 : 8);
      "rate": begin
        samples = '{
            '{rows: 12, cols: 0, shift: 0},
            '{rows: 8, cols: 4, shift: 0},
            '{rows: 11, cols: 1, shift: 1},
            '{rows: 2, cols: 10, shift: 0}
        };
        if (TileLog < 12) begin
          samples = '{
              '{rows: TileLog, cols: 0, shift: 0},
              '{rows: 2, cols: TileLog - 2, shift: 0}
          };
        end
        load_gap_pct  = 0;
        store_gap_pct = 0;
        scenario_rate(samples);
      end
      default: $fatal(1, "unknown mode %s", mode);
    endcase

    repeat (10) @(negedge clk);
    if (!idle) begin
      fail("not idle at the end");
    end
    $display("%0d tiles, %0d checks, %0d errors, %0d cycles", next_tile_id, num_checks, num_errors,
             cycle);
    if (num_errors == 0 && num_checks > 100) begin
      $display("TEST PASSED");
    end else if (num_errors == 0) begin
      $display("TEST FAILED: only %0d checks", num_checks);
    end
    $finish;
  end

endmodule
