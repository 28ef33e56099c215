// Unit testbench of the tile bank map and of ksv_ntt_tile's ports.
module tb_ksv_ntt_tile;
  import ksv_ntt_pkg::*;

`ifdef TB_FULL
  localparam ksv_ntt_cfg_t BaseCfg = KsvNttCfg;
`else
  localparam ksv_ntt_cfg_t BaseCfg = KsvNttTestCfg;
`endif
`ifdef TB_LANES
  localparam int unsigned Lanes = `TB_LANES;
`else
  localparam int unsigned Lanes = BaseCfg.NumLanes;
`endif

  localparam ksv_ntt_cfg_t Cfg = '{
      NumLanes: Lanes,
      TileLog: BaseCfg.TileLog,
      MaxLog: BaseCfg.MaxLog,
      ElemWidth: BaseCfg.ElemWidth,
      JobDepth: BaseCfg.JobDepth,
      NumContexts: BaseCfg.NumContexts,
      ReadBursts: BaseCfg.ReadBursts,
      WriteBursts: BaseCfg.WriteBursts
  };

  localparam int unsigned T = Cfg.TileLog;
  localparam int unsigned W = Cfg.ElemWidth;
  localparam int unsigned NumPorts = 2 * Lanes;
  localparam int unsigned Size = 2 ** T;
  localparam int unsigned MaxCycles = 2000000;

  typedef logic [W-1:0] value_t;
  typedef logic [T-1:0] addr_t;

  // DUT
  logic                                   clk;
  logic                                   rst_n = 1'b1;
  buf_phase_e [NumBuffers-1:0]            phase;
  shape_t     [NumBuffers-1:0]            log_cols;
  buf_idx_t                               ld_buffer;
  logic       [1:0]                       ld_en;
  logic       [1:0][T-1:0]                ld_addr;
  logic       [1:0][W-1:0]                ld_data;
  buf_idx_t                               st_buffer;
  logic       [1:0]                       st_en;
  logic       [1:0][T-1:0]                st_addr;
  logic       [1:0][W-1:0]                st_data;
  buf_idx_t                               ln_rd_buffer;
  logic       [NumPorts-1:0]              ln_rd_en;
  logic       [NumPorts-1:0][T-1:0]       ln_rd_addr;
  logic       [NumPorts-1:0][W-1:0]       ln_rd_data;
  buf_idx_t                               ln_wr_buffer;
  logic       [NumPorts-1:0]              ln_wr_en;
  logic       [NumPorts-1:0][T-1:0]       ln_wr_addr;
  logic       [NumPorts-1:0][W-1:0]       ln_wr_data;

  ksv_ntt_tile #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .buf_phase_i   (phase),
      .buf_log_cols_i(log_cols),
      .ld_wr_buffer_i(ld_buffer),
      .ld_wr_en_i    (ld_en),
      .ld_wr_addr_i  (ld_addr),
      .ld_wr_data_i  (ld_data),
      .st_rd_buffer_i(st_buffer),
      .st_rd_en_i    (st_en),
      .st_rd_addr_i  (st_addr),
      .st_rd_data_o  (st_data),
      .ln_rd_buffer_i(ln_rd_buffer),
      .ln_rd_en_i    (ln_rd_en),
      .ln_rd_addr_i  (ln_rd_addr),
      .ln_rd_data_o  (ln_rd_data),
      .ln_wr_buffer_i(ln_wr_buffer),
      .ln_wr_en_i    (ln_wr_en),
      .ln_wr_addr_i  (ln_wr_addr),
      .ln_wr_data_i  (ln_wr_data)
  );

  // CLOCK AND WATCHDOG
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial #1 rst_n = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  int num_errors;
  longint num_checked;

  task automatic fail(string what);
    num_errors++;
    $display("TEST FAILED: %s (cycle %0d)", what, cycle);
    $fatal(1, "%s", what);
  endtask

  // INDEPENDENT ADDRESS ARITHMETIC
  function automatic int insert_bit(int value, int position, int bit_value);
    int low;
    low = value & ((1 << position) - 1);
    return ((value >> position) << (position + 1)) | (bit_value << position) | low;
  endfunction

  function automatic int reverse_bits(int value, int width);
    int result;
    result = 0;
    for (int i = 0; i < width; i++) begin
      if ((value >> i) & 1) begin
        result |= 1 << (width - 1 - i);
      end
    end
    return result;
  endfunction

  function automatic int bank_of(int addr, int cols, int tile_log);
    return int'(tile_bank(MaxTileLog'(addr), shape_t'(cols), tile_log));
  endfunction

  function automatic int bank_addr_of(int addr, int cols);
    return int'(tile_bank_addr(MaxTileLog'(addr), shape_t'(cols)));
  endfunction

  // Every address of the list in a different bank
  task automatic check_group(int addrs[$], int cols, int tile_log, string what);
    bit [NumBanks-1:0] used;
    used = '0;
    foreach (addrs[i]) begin
      int bank;
      bank = bank_of(addrs[i], cols, tile_log);
      if (used[bank]) begin
        fail($sformatf("T %0d cols %0d: %s meets on bank %0d at address %0d", tile_log, cols, what,
                       bank, addrs[i]));
      end
      used[bank] = 1'b1;
    end
    num_checked++;
  endtask

  // BANK MAP
  task automatic check_shape(int tile_log, int rows, int cols);
    int bits;
    int depth;
    bit seen[int];
    bits  = rows + cols;
    depth = 2 ** (tile_log - 2);

    // Bijection onto (bank, bank address)
    for (int a = 0; a < 2 ** bits; a++) begin
      int bank;
      int place;
      bank  = bank_of(a, cols, tile_log);
      place = bank_addr_of(a, cols);
      if (place >= depth) begin
        fail($sformatf("T %0d %0dx%0d: address %0d maps past the bank", tile_log, rows, cols, a));
      end
      if (seen.exists(place * NumBanks + bank)) begin
        fail($sformatf("T %0d %0dx%0d: address %0d shares its bank word", tile_log, rows, cols, a));
      end
      seen[place*NumBanks+bank] = 1'b1;
    end
    num_checked++;

    // Butterflies and lane groups of every stage
    for (int s = 0; s < rows; s++) begin
      int pair_bit;
      int per_stage;
      pair_bit  = cols + rows - 1 - s;
      per_stage = 2 ** (bits - 1);
      for (int lanes = 1; lanes <= 2; lanes++) begin
        for (int group = 0; group * lanes < per_stage; group++) begin
          int addrs[$];
          for (int l = 0; l < lanes; l++) begin
            int beta;
            beta = group * lanes + l;
            if (beta < per_stage) begin
              addrs.push_back(insert_bit(beta, pair_bit, 0));
              addrs.push_back(insert_bit(beta, pair_bit, 1));
            end
          end
          if (lanes == 1) begin
            check_group(addrs, cols, tile_log, $sformatf("butterfly of stage %0d", s));
          end else begin
            check_group(addrs, cols, tile_log, $sformatf("lane group of stage %0d", s));
          end
        end
      end
    end

    // Load and store beats in row layout, rows in bit-reversed order on the store
    if (cols >= 1) begin
      for (int r = 0; r < 2 ** rows; r++) begin
        for (int e = 0; e < 2 ** cols; e += 2) begin
          int row;
          row = reverse_bits(r, rows);
          check_group('{r * 2 ** cols + e, r * 2 ** cols + e + 1}, cols, tile_log, "load row beat");
          check_group('{row * 2 ** cols + e, row * 2 ** cols + e + 1}, cols, tile_log,
                      "store row beat");
        end
      end
    end

    // Load and store beats in column layout
    for (int c = 0; c < 2 ** cols; c++) begin
      for (int e = 0; e < 2 ** rows; e += 2) begin
        int upper;
        int lower;
        upper = reverse_bits(e, rows);
        lower = reverse_bits(e + 1, rows);
        check_group('{e * 2 ** cols + c, (e + 1) * 2 ** cols + c}, cols, tile_log,
                    "load column beat");
        check_group('{upper * 2 ** cols + c, lower * 2 ** cols + c}, cols, tile_log,
                    "store column beat");
      end
    end
  endtask

  task automatic test_map();
    int tile_logs[2] = '{6, 12};
    int shapes;
    shapes = 0;
    foreach (tile_logs[i]) begin
      for (int rows = 1; rows <= tile_logs[i]; rows++) begin
        for (int cols = 0; rows + cols <= tile_logs[i]; cols++) begin
          check_shape(tile_logs[i], rows, cols);
          shapes++;
        end
      end
    end
    $display("%0d tile shapes, %0d groups checked", shapes, num_checked);
  endtask

  // PORT TEST
  // Each port group writes or reads a whole tile in its own conflict-free order, with a new
  // value in every cycle, so a read returning one cycle early or late shows as a mismatch.
  value_t model[NumBuffers][Size];

  typedef struct {
    int     port;
    value_t value;
    longint cycle;
  } expect_t;

  expect_t st_expected[$];
  expect_t ln_expected[$];

  function automatic value_t random_value();
    value_t value;
    for (int i = 0; i < W; i += 32) begin
      value[i+:32] = $urandom();
    end
    return value;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      while (st_expected.size() != 0 && st_expected[0].cycle + TileReadLatency == cycle) begin
        expect_t head;
        head = st_expected.pop_front();
        if (st_data[head.port] !== head.value) begin
          fail($sformatf("store port %0d read %h, %h expected", head.port, st_data[head.port],
                         head.value));
        end
        num_checked++;
      end
      while (ln_expected.size() != 0 && ln_expected[0].cycle + TileReadLatency == cycle) begin
        expect_t head;
        head = ln_expected.pop_front();
        if (ln_rd_data[head.port] !== head.value) begin
          fail($sformatf("lane port %0d read %h, %h expected", head.port, ln_rd_data[head.port],
                         head.value));
        end
        num_checked++;
      end
      if (st_expected.size() != 0 && st_expected[0].cycle + TileReadLatency < cycle) begin
        fail("store read lost");
      end
      if (ln_expected.size() != 0 && ln_expected[0].cycle + TileReadLatency < cycle) begin
        fail("lane read lost");
      end
    end
  end

  task automatic quiet_load();
    ld_en   = '0;
    ld_addr = '0;
  endtask

  task automatic quiet_store();
    st_en   = '0;
    st_addr = '0;
  endtask

  task automatic quiet_lanes();
    ln_rd_en = '0;
    ln_wr_en = '0;
  endtask

  task automatic settle();
    repeat (TileReadLatency + 2) @(negedge clk);
  endtask

  // Load side, two elements of a row or of a column per cycle
  task automatic load_tile(int buffer, int rows, int cols, bit column_layout);
    int width;
    width = 2 ** cols;
    phase[buffer] = BufLoad;
    for (int a = 0; a < 2 ** (rows + cols); a += 2) begin
      @(negedge clk);
      ld_buffer = buf_idx_t'(buffer);
      ld_en     = 2'b11;
      for (int i = 0; i < 2; i++) begin
        int element;
        if (column_layout) begin
          // Column a / 2^rows, rows e and e + 1
          element = ((a % 2 ** rows) + i) * width + a / 2 ** rows;
        end else begin
          element = a + i;
        end
        ld_addr[i] = addr_t'(element);
        ld_data[i] = random_value();
        model[buffer][element] = ld_data[i];
      end
    end
    @(negedge clk);
    quiet_load();
  endtask

  // Store side, rows in bit-reversed order, two elements of a row or of a column per cycle
  task automatic store_tile(int buffer, int rows, int cols, bit column_layout);
    int width;
    width = 2 ** cols;
    phase[buffer] = BufStore;
    for (int a = 0; a < 2 ** (rows + cols); a += 2) begin
      @(negedge clk);
      st_buffer = buf_idx_t'(buffer);
      st_en     = 2'b11;
      for (int i = 0; i < 2; i++) begin
        int element;
        expect_t entry;
        if (column_layout || cols == 0) begin
          element = reverse_bits((a % 2 ** rows) + i, rows) * width + a / 2 ** rows;
        end else begin
          element = reverse_bits(a / width, rows) * width + (a % width) + i;
        end
        st_addr[i]  = addr_t'(element);
        entry.port  = i;
        entry.value = model[buffer][element];
        entry.cycle = cycle;
        st_expected.push_back(entry);
      end
    end
    @(negedge clk);
    quiet_store();
    settle();
  endtask

  // Lanes, one butterfly group per cycle of every stage, reading and then writing back
  task automatic compute_tile(int buffer, int rows, int cols, bit write_back);
    int bits;
    bits = rows + cols;
    phase[buffer] = BufCompute;
    for (int s = 0; s < rows; s++) begin
      int pair_bit;
      pair_bit = bits - 1 - s;
      for (int group = 0; group * Lanes < 2 ** (bits - 1); group++) begin
        @(negedge clk);
        ln_rd_buffer = buf_idx_t'(buffer);
        ln_wr_buffer = buf_idx_t'(buffer);
        ln_rd_en     = '0;
        ln_wr_en     = '0;
        for (int l = 0; l < Lanes; l++) begin
          int beta;
          beta = group * Lanes + l;
          if (beta < 2 ** (bits - 1)) begin
            for (int i = 0; i < 2; i++) begin
              int element;
              expect_t entry;
              element                = insert_bit(beta, pair_bit, i);
              ln_rd_en[2*l+i]        = 1'b1;
              ln_rd_addr[2*l+i]      = addr_t'(element);
              entry.port             = 2 * l + i;
              entry.value            = model[buffer][element];
              entry.cycle            = cycle;
              ln_expected.push_back(entry);
              if (write_back) begin
                ln_wr_en[2*l+i]        = 1'b1;
                ln_wr_addr[2*l+i]      = addr_t'(element);
                ln_wr_data[2*l+i]      = random_value();
                model[buffer][element] = ln_wr_data[2*l+i];
              end
            end
          end
        end
      end
      // A write is seen by reads from the next cycle on
      @(negedge clk);
      quiet_lanes();
    end
    settle();
  endtask

  task automatic random_shape(output int rows, output int cols);
    rows = $urandom_range(1, T);
    cols = $urandom_range(0, T - rows);
  endtask

  task automatic test_ports();
    int rows[NumBuffers];
    int cols[NumBuffers];
    for (int round = 0; round < 8; round++) begin
      // Whole tiles in every buffer, one phase after another
      for (int b = 0; b < NumBuffers; b++) begin
        if (round == 0) begin
          rows[b] = T - b;
          cols[b] = b;
        end else begin
          random_shape(rows[b], cols[b]);
        end
        log_cols[b] = shape_t'(cols[b]);
        load_tile(b, rows[b], cols[b], round[0]);
      end
      for (int b = 0; b < NumBuffers; b++) begin
        compute_tile(b, rows[b], cols[b], 1'b1);
        compute_tile(b, rows[b], cols[b], 1'b0);
      end
      for (int b = 0; b < NumBuffers; b++) begin
        store_tile(b, rows[b], cols[b], round[1]);
        phase[b] = BufFree;
      end
    end

    // Three phases at once, one per buffer, every port group in each cycle
    for (int b = 0; b < NumBuffers; b++) begin
      rows[b]     = T - 1;
      cols[b]     = 1;
      log_cols[b] = shape_t'(cols[b]);
      load_tile(b, rows[b], cols[b], 1'b0);
    end
    fork
      load_tile(0, rows[0], cols[0], 1'b1);
      compute_tile(1, rows[1], cols[1], 1'b1);
      store_tile(2, rows[2], cols[2], 1'b0);
    join
    compute_tile(0, rows[0], cols[0], 1'b0);
    store_tile(1, rows[1], cols[1], 1'b1);
  endtask

  initial begin
    string name;
    cycle        = 0;
    num_errors   = 0;
    num_checked  = 0;
    phase        = '{default: BufFree};
    log_cols     = '0;
    ld_buffer    = '0;
    st_buffer    = '0;
    ln_rd_buffer = '0;
    ln_wr_buffer = '0;
    ld_en        = '0;
    st_en        = '0;
    ln_rd_en     = '0;
    ln_wr_en     = '0;
    ld_addr      = '0;
    st_addr      = '0;
    ln_rd_addr   = '0;
    ln_wr_addr   = '0;
    ld_data      = '0;
    ln_wr_data   = '0;
    if (!$value$plusargs("mode=%s", name)) begin
      name = "map";
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (name)
      "map":   test_map();
      "ports": test_ports();
      default: fail({"unknown mode ", name});
    endcase

    settle();
    if (st_expected.size() != 0 || ln_expected.size() != 0) begin
      fail("reads left unchecked");
    end
    if (num_checked < 1000) begin
      fail($sformatf("only %0d checks", num_checked));
    end
    $display("%0d checks at TileLog %0d, ElemWidth %0d, %0d lanes", num_checked, T, W, Lanes);
    if (num_errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
