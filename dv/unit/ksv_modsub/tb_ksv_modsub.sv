// Unit testbench of ksv_modsub against a wide-integer model.
module tb_ksv_modsub;

`ifdef TB_WIDTH
  localparam int unsigned Width = `TB_WIDTH;
`else
  localparam int unsigned Width = 256;
`endif

  localparam int unsigned ExpectedLatency = 2;
  localparam int unsigned MinBits = (Width >= 256) ? 64 : 16;
  localparam int unsigned MaxBits = Width - 1;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned NumSeedModuli = 11;

  typedef logic [Width-1:0] value_t;
  typedef logic [Width:0] wide_t;
  typedef logic [31:0] id_t;

  typedef struct {
    id_t    id;
    value_t value;
    longint issue_cycle;
  } expect_t;

  // DUT
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  logic   in_valid;
  value_t a;
  value_t b;
  value_t modulus;
  id_t    meta_in;
  logic   out_valid;
  value_t diff;
  id_t    meta_out;

  ksv_modsub #(
    .Width (Width),
    .meta_t(id_t)
  ) dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (in_valid),
    .a_i        (a),
    .b_i        (b),
    .modulus_i  (modulus),
    .meta_i     (meta_in),
    .out_valid_o(out_valid),
    .diff_o     (diff),
    .meta_o     (meta_out)
  );

  // CLOCK AND WATCHDOG
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Drop the reset after time 0, so that every asynchronous reset sees a falling edge before
  // the first clock edge whatever the random initial state.
  initial #1 rst_n = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // MODEL
  function automatic value_t model(value_t x, value_t y, value_t p);
    return value_t'((wide_t'(x) + wide_t'(p) - wide_t'(y)) % wide_t'(p));
  endfunction

  function automatic int unsigned bit_length(value_t value);
    for (int i = Width - 1; i >= 0; i--) begin
      if (value[i]) begin
        return i + 1;
      end
    end
    return 0;
  endfunction

  function automatic value_t random_value();
    value_t value;
    for (int i = 0; i < Width; i += 32) begin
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

  // SCOREBOARD
  expect_t expected    [$];
  id_t     next_id;
  int      num_checked;
  int      num_errors;

  task automatic fail(string what);
    num_errors++;
    $display("TEST FAILED: %s (cycle %0d)", what, cycle);
    $fatal(1, "%s", what);
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (out_valid) begin
        if (expected.size() == 0) begin
          fail($sformatf("unexpected output id %0d", meta_out));
        end else begin
          expect_t head;
          head = expected.pop_front();
          if (meta_out !== head.id) begin
            fail($sformatf("id %0d out, %0d expected", meta_out, head.id));
          end
          if (diff !== head.value) begin
            fail($sformatf("id %0d: diff %h, model %h", head.id, diff, head.value));
          end
          if (cycle - head.issue_cycle != longint'(ExpectedLatency)) begin
            fail($sformatf("id %0d: latency %0d", head.id, cycle - head.issue_cycle));
          end
          num_checked++;
        end
      end else if (expected.size() != 0
                   && cycle - expected[0].issue_cycle > longint'(ExpectedLatency)) begin
        fail($sformatf("id %0d never came out", expected[0].id));
      end
    end
  end

  // DRIVER
  task automatic idle();
    @(negedge clk);
    in_valid = 1'b0;
    a        = random_value();
    b        = random_value();
    meta_in  = $urandom();
  endtask

  task automatic drain();
    while (expected.size() != 0) begin
      idle();
    end
    idle();
  endtask

  task automatic set_modulus(value_t p);
    drain();
    modulus = p;
    idle();
  endtask

  task automatic issue(value_t x, value_t y, int unsigned gap);
    expect_t entry;
    repeat (gap) begin
      idle();
    end
    @(negedge clk);
    in_valid          = 1'b1;
    a                 = x;
    b                 = y;
    meta_in           = next_id;
    entry.id          = next_id;
    entry.value       = model(x, y, modulus);
    entry.issue_cycle = cycle;
    expected.push_back(entry);
    next_id++;
  endtask

  function automatic int unsigned random_gap(bit irregular);
    if (!irregular) begin
      return 0;
    end
    return ($urandom_range(0, 3) == 0) ? $urandom_range(1, 5) : 0;
  endfunction

  // STIMULUS
  value_t seed_moduli[NumSeedModuli];

  function automatic void fill_seed_moduli();
    value_t one;
    one = value_t'(1);
    seed_moduli[0]  = value_t'(256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001);
    seed_moduli[1] = value_t'(64'hffff_ffff_ffff_ffc5);
    seed_moduli[2] = value_t'(64'h8000_0000_0000_0001);
    seed_moduli[3] = (one << 255) - value_t'(19);
    seed_moduli[4] = (one << 254) + one;
    seed_moduli[5] = (one << 255) - one;
    seed_moduli[6] = value_t'(16'hfff1);
    seed_moduli[7] = value_t'(16'h8001);
    seed_moduli[8] = (one << 61) - one;
    seed_moduli[9] = (one << MaxBits) - one;
    seed_moduli[10] = (one << (MaxBits - 1)) + one;
  endfunction

  function automatic bit modulus_fits(value_t p);
    int unsigned n;
    n = bit_length(p);
    return n >= MinBits && n <= MaxBits && p[0];
  endfunction

  task automatic directed_modulus(value_t p, bit irregular);
    value_t operands[7];
    set_modulus(p);
    operands[0] = '0;
    operands[1] = value_t'(1);
    operands[2] = p - value_t'(1);
    operands[3] = p - value_t'(2);
    operands[4] = p >> 1;
    operands[5] = (p >> 1) + value_t'(1);
    operands[6] = random_below(p);
    foreach (operands[i]) begin
      foreach (operands[j]) begin
        issue(operands[i], operands[j], random_gap(irregular));
      end
    end
    drain();
  endtask

  task automatic random_modulus_run(value_t p, int unsigned count, bit irregular);
    set_modulus(p);
    for (int i = 0; i < count; i++) begin
      value_t x;
      value_t y;
      x = random_below(p);
      // Differences of exactly zero and just below or above it
      case ($urandom_range(
        0, 3
      ))
        0: y = x;
        1: y = x + value_t'(1);
        2: y = (x == '0) ? '0 : x - value_t'(1);
        default: y = random_below(p);
      endcase
      if (y >= p) begin
        y = '0;
      end
      issue(x, y, random_gap(irregular));
    end
    drain();
  endtask

  task automatic test_directed();
    foreach (seed_moduli[k]) begin
      if (modulus_fits(seed_moduli[k])) begin
        directed_modulus(seed_moduli[k], 1'b0);
        directed_modulus(seed_moduli[k], 1'b1);
      end
    end
  endtask

  task automatic test_random();
    foreach (seed_moduli[k]) begin
      if (modulus_fits(seed_moduli[k])) begin
        random_modulus_run(seed_moduli[k], 400, k[0]);
      end
    end
    for (int k = 0; k < 40; k++) begin
      random_modulus_run(random_modulus($urandom_range(MinBits, MaxBits)), 200, k[0]);
    end
  endtask

  // Resets while differences are in flight, then checks that none of them comes out.
  task automatic test_reset();
    value_t p;
    p = random_modulus(MaxBits);
    for (int round = 0; round < 8; round++) begin
      set_modulus(p);
      for (int i = 0; i < 20; i++) begin
        issue(random_below(p), random_below(p), random_gap(round[0]));
      end
      if (round[1]) begin
        idle();
      end
      @(negedge clk);
      rst_n    = 1'b0;
      in_valid = 1'b1;
      expected.delete();
      repeat ($urandom_range(
        1, 4
      )) begin
        @(negedge clk);
      end
      rst_n    = 1'b1;
      in_valid = 1'b0;
      repeat (4 * ExpectedLatency) begin
        idle();
      end
      random_modulus_run(p, 60, round[0]);
    end
  endtask

  task automatic test_galois();
    string  path;
    int     fd;
    int     count;
    value_t p;
    value_t x;
    value_t y;
    value_t reference;
    if (!$value$plusargs("test_dir=%s", path)) begin
      fail("no +test_dir");
    end
    fd = $fopen({path, "/modsub_vectors.txt"}, "r");
    if (fd == 0) begin
      fail("cannot open the galois vectors");
    end
    count = 0;
    while ($fscanf(
      fd, "%h %h %h %h", p, x, y, reference
    ) == 4) begin
      if (p != modulus) begin
        set_modulus(p);
      end
      if (model(x, y, p) !== reference) begin
        fail($sformatf("model and galois differ for %h - %h mod %h", x, y, p));
      end
      issue(x, y, 0);
      count++;
    end
    $fclose(fd);
    drain();
    if (count < 50) begin
      fail($sformatf("only %0d galois vectors", count));
    end
    $display("%0d galois vectors", count);
  endtask

  initial begin
    string name;
    cycle       = 0;
    next_id     = '0;
    num_checked = 0;
    num_errors  = 0;
    in_valid    = 1'b0;
    a           = '0;
    b           = '0;
    meta_in     = '0;
    modulus     = value_t'(1);
    fill_seed_moduli();
    if (!$value$plusargs("mode=%s", name)) begin
      name = "directed";
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (name)
      "directed": test_directed();
      "random":   test_random();
      "reset":    test_reset();
      "galois":   test_galois();
      default:    fail({"unknown mode ", name});
    endcase

    drain();
    repeat (4 * ExpectedLatency) idle();
    if (num_checked < 100) begin
      fail($sformatf("only %0d results checked", num_checked));
    end
    $display("%0d results checked at Width %0d", num_checked, Width);
    if (num_errors == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
