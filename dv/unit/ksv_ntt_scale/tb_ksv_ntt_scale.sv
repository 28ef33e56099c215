// Unit testbench of the shared factor multiplier against a wide-integer model.
module tb_ksv_ntt_scale;
  import ksv_ntt_pkg::*;

`ifdef TB_WIDTH
  localparam int unsigned W = `TB_WIDTH;
`else
  localparam int unsigned W = 256;
`endif
  localparam ksv_ntt_cfg_t Cfg = (W == 64) ? KsvNttTestCfg : KsvNttCfg;
  localparam int unsigned Latency = mont_latency(W);
  localparam int unsigned MaxErrors = 10;

  typedef logic [W-1:0] elem_w_t;
  typedef logic [2*W+8:0] wide_t;

  typedef struct {
    elem_w_t          a;
    elem_w_t          b;
    ksv_ntt_ld_meta_t meta;
  } ld_item_t;

  typedef struct {
    elem_w_t          a;
    elem_w_t          b;
    ksv_ntt_st_meta_t meta;
  } st_item_t;

  // CLOCK, RESET AND WATCHDOG
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 2_000_000;

  always #5 clk = ~clk;

  initial #1 rst_n = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // DUT
  elem_w_t                 modulus = '0;
  logic             [63:0] ninv = '0;
  elem_w_t                 ld_elem = '0;
  ksv_ntt_ld_meta_t        ld_meta = '0;
  logic                    ld_elem_valid = 1'b0;
  logic                    ld_elem_ready;
  elem_w_t                 ld_factor = '0;
  logic                    ld_factor_valid = 1'b0;
  logic                    ld_factor_ready;
  elem_w_t                 ld_result;
  ksv_ntt_ld_meta_t        ld_result_meta;
  logic                    ld_result_valid;
  logic                    ld_result_ready = 1'b0;
  elem_w_t                 st_elem = '0;
  ksv_ntt_st_meta_t        st_meta = '0;
  logic                    st_elem_valid = 1'b0;
  logic                    st_elem_ready;
  elem_w_t                 st_factor = '0;
  logic                    st_factor_valid = 1'b0;
  logic                    st_factor_ready;
  elem_w_t                 st_result;
  ksv_ntt_st_meta_t        st_result_meta;
  logic                    st_result_valid;
  logic                    st_result_ready = 1'b0;
  logic                    abandon = 1'b0;
  logic                    idle;

  ksv_ntt_scale #(
      .Cfg      (Cfg),
      .ld_meta_t(ksv_ntt_ld_meta_t),
      .st_meta_t(ksv_ntt_st_meta_t)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .modulus_i        (modulus),
      .ninv_i           (ninv),
      .ld_elem_i        (ld_elem),
      .ld_meta_i        (ld_meta),
      .ld_elem_valid_i  (ld_elem_valid),
      .ld_elem_ready_o  (ld_elem_ready),
      .ld_factor_i      (ld_factor),
      .ld_factor_valid_i(ld_factor_valid),
      .ld_factor_ready_o(ld_factor_ready),
      .ld_result_o      (ld_result),
      .ld_result_meta_o (ld_result_meta),
      .ld_result_valid_o(ld_result_valid),
      .ld_result_ready_i(ld_result_ready),
      .st_elem_i        (st_elem),
      .st_meta_i        (st_meta),
      .st_elem_valid_i  (st_elem_valid),
      .st_elem_ready_o  (st_elem_ready),
      .st_factor_i      (st_factor),
      .st_factor_valid_i(st_factor_valid),
      .st_factor_ready_o(st_factor_ready),
      .st_result_o      (st_result),
      .st_result_meta_o (st_result_meta),
      .st_result_valid_o(st_result_valid),
      .st_result_ready_i(st_result_ready),
      .abandon_i        (abandon),
      .idle_o           (idle)
  );

  // REFERENCE MODEL
  // The result r of a * b must satisfy r * R = a * b mod p with r below p, which fixes it.
  int unsigned error_count = 0;

  task automatic fail(string what);
    error_count++;
    $display("ERROR at cycle %0d: %s", cycle, what);
    if (error_count >= MaxErrors) begin
      $display("TEST FAILED: %0d errors", error_count);
      $fatal(1, "too many errors");
    end
  endtask

  function automatic logic product_ok(elem_w_t a, elem_w_t b, elem_w_t r);
    wide_t lhs;
    wide_t rhs;
    lhs = (wide_t'(r) << W) % wide_t'(modulus);
    rhs = (wide_t'(a) * wide_t'(b)) % wide_t'(modulus);
    return (lhs == rhs) && (r < modulus);
  endfunction

  function automatic logic [63:0] neg_inverse_64(elem_w_t p);
    logic [63:0] x;
    x = 64'(p);
    for (int k = 0; k < 6; k++) begin
      x = x * (64'd2 - 64'(p) * x);
    end
    return -x;
  endfunction

  // STIMULUS HELPERS
  function automatic elem_w_t random_bits(int unsigned bits);
    elem_w_t value;
    for (int unsigned k = 0; k < W; k += 16) begin
      value[k+:16] = 16'($urandom());
    end
    if (bits < W) begin
      value &= (elem_w_t'(1) << bits) - 1;
    end
    return value;
  endfunction

  function automatic elem_w_t random_modulus();
    int unsigned bits;
    elem_w_t     value;
    bits          = (W == 256) ? $urandom_range(255, 64) : $urandom_range(63, 2);
    value         = random_bits(bits);
    value[bits-1] = 1'b1;
    value[0]      = 1'b1;
    return value;
  endfunction

  function automatic elem_w_t random_below(elem_w_t p);
    case ($urandom_range(
        9
    ))
      0: return '0;
      1: return elem_w_t'(1);
      2: return p - 1;
      default: return elem_w_t'(wide_t'(random_bits(W)) % wide_t'(p));
    endcase
  endfunction

  // TRAFFIC
  // Each side presents its element and its factor on independent valids, and the DUT takes
  // them together. Inputs hold until taken. Everything is driven with nonblocking
  // assignments on the rising edge, after the handshakes of that edge are sampled.
  int unsigned ld_target = 0;
  int unsigned st_target = 0;
  int unsigned ld_sent = 0;
  int unsigned st_sent = 0;
  int unsigned ld_elems_made = 0;
  int unsigned ld_factors_made = 0;
  int unsigned st_elems_made = 0;
  int unsigned st_factors_made = 0;
  int unsigned ld_checked = 0;
  int unsigned st_checked = 0;
  int unsigned valid_pct = 50;
  int unsigned ready_pct = 50;
  ld_item_t    ld_expected          [$];
  st_item_t    st_expected          [$];

  // Take cycles for the rate checks
  longint      ld_first_take = -1;
  longint      ld_last_take = -1;
  longint      st_first_take = -1;
  longint      st_last_take = -1;
  longint      ld_first_result = -1;
  longint      ld_last_result = -1;
  int unsigned same_side_runs = 0;
  int          last_side = -1;

  function automatic logic chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  always @(posedge clk) begin
    if (rst_n && !abandon) begin
      // Handshakes of this edge
      if (ld_elem_ready !== ld_factor_ready) fail("load element and factor readies differ");
      if (st_elem_ready !== st_factor_ready) fail("store element and factor readies differ");
      if (ld_elem_ready && !(ld_elem_valid && ld_factor_valid)) fail("load taken without a pair");
      if (st_elem_ready && !(st_elem_valid && st_factor_valid)) fail("store taken without a pair");
      if (ld_elem_ready && st_elem_ready) fail("both sides taken in one cycle");

      if (ld_elem_ready && ld_elem_valid && ld_factor_valid) begin
        ld_expected.push_back('{a: ld_elem, b: ld_factor, meta: ld_meta});
        ld_sent++;
        if (ld_first_take < 0) ld_first_take = longint'(cycle);
        ld_last_take = longint'(cycle);
        if (last_side == 0 && st_elem_valid && st_factor_valid) same_side_runs++;
        last_side = 0;
      end
      if (st_elem_ready && st_elem_valid && st_factor_valid) begin
        st_expected.push_back('{a: st_elem, b: st_factor, meta: st_meta});
        st_sent++;
        if (st_first_take < 0) st_first_take = longint'(cycle);
        st_last_take = longint'(cycle);
        if (last_side == 1 && ld_elem_valid && ld_factor_valid) same_side_runs++;
        last_side = 1;
      end

      if (ld_result_valid && ld_result_ready) begin
        if (ld_expected.size() == 0) begin
          fail("load result with no pair outstanding");
        end else begin
          ld_item_t item;
          item = ld_expected.pop_front();
          if (!product_ok(item.a, item.b, ld_result)) begin
            fail($sformatf(
                 "load %0d: %h * %h gave %h (p=%h)", ld_checked, item.a, item.b, ld_result, modulus
                 ));
          end
          if (ld_result_meta != item.meta) begin
            fail($sformatf("load %0d: meta %h, expected %h", ld_checked, ld_result_meta, item.meta
                 ));
          end
          ld_checked++;
          if (ld_first_result < 0) ld_first_result = longint'(cycle);
          ld_last_result = longint'(cycle);
        end
      end
      if (st_result_valid && st_result_ready) begin
        if (st_expected.size() == 0) begin
          fail("store result with no pair outstanding");
        end else begin
          st_item_t item;
          item = st_expected.pop_front();
          if (!product_ok(item.a, item.b, st_result)) begin
            fail($sformatf(
                 "store %0d: %h * %h gave %h (p=%h)", st_checked, item.a, item.b, st_result, modulus
                 ));
          end
          if (st_result_meta != item.meta) begin
            fail($sformatf("store %0d: meta %h, expected %h", st_checked, st_result_meta, item.meta
                 ));
          end
          st_checked++;
        end
      end

      // Next inputs
      if (!ld_elem_valid || ld_elem_ready) begin
        if (ld_elems_made < ld_target && chance(valid_pct)) begin
          ld_elem       <= random_below(modulus);
          ld_meta       <= ksv_ntt_ld_meta_t'($urandom());
          ld_elem_valid <= 1'b1;
          ld_elems_made++;
        end else begin
          ld_elem       <= random_bits(W);
          ld_elem_valid <= 1'b0;
        end
      end
      if (!ld_factor_valid || ld_factor_ready) begin
        if (ld_factors_made < ld_target && chance(valid_pct)) begin
          ld_factor       <= random_below(modulus);
          ld_factor_valid <= 1'b1;
          ld_factors_made++;
        end else begin
          ld_factor       <= random_bits(W);
          ld_factor_valid <= 1'b0;
        end
      end
      if (!st_elem_valid || st_elem_ready) begin
        if (st_elems_made < st_target && chance(valid_pct)) begin
          st_elem       <= random_below(modulus);
          st_meta       <= ksv_ntt_st_meta_t'($urandom());
          st_elem_valid <= 1'b1;
          st_elems_made++;
        end else begin
          st_elem       <= random_bits(W);
          st_elem_valid <= 1'b0;
        end
      end
      if (!st_factor_valid || st_factor_ready) begin
        if (st_factors_made < st_target && chance(valid_pct)) begin
          st_factor       <= random_below(modulus);
          st_factor_valid <= 1'b1;
          st_factors_made++;
        end else begin
          st_factor       <= random_bits(W);
          st_factor_valid <= 1'b0;
        end
      end
      ld_result_ready <= chance(ready_pct);
      st_result_ready <= chance(ready_pct);
    end
  end

  // While abandoned, no result leaves and every offered element and factor is taken and
  // dropped. The inputs are offered at random, each held until taken.
  int unsigned dropped_inputs = 0;

  always @(posedge clk) begin
    if (rst_n && abandon) begin
      if (ld_result_valid || st_result_valid) fail("result valid while abandoned");
      if (ld_elem_valid && !ld_elem_ready) fail("load element not dropped while abandoned");
      if (ld_factor_valid && !ld_factor_ready) fail("load factor not dropped while abandoned");
      if (st_elem_valid && !st_elem_ready) fail("store element not dropped while abandoned");
      if (st_factor_valid && !st_factor_ready) fail("store factor not dropped while abandoned");
      dropped_inputs += int'(ld_elem_valid) + int'(ld_factor_valid) + int'(st_elem_valid)
                      + int'(st_factor_valid);
      ld_elem_valid   <= chance(50);
      ld_elem         <= random_bits(W);
      ld_factor_valid <= chance(50);
      ld_factor       <= random_bits(W);
      st_elem_valid   <= chance(50);
      st_elem         <= random_bits(W);
      st_factor_valid <= chance(50);
      st_factor       <= random_bits(W);
    end
  end

  // SEQUENCES
  task automatic set_modulus(elem_w_t p);
    if (!idle) fail("modulus changed while busy");
    modulus = p;
    ninv    = neg_inverse_64(p);
  endtask

  task automatic clear_counts();
    ld_target       = 0;
    st_target       = 0;
    ld_sent         = 0;
    st_sent         = 0;
    ld_elems_made   = 0;
    ld_factors_made = 0;
    st_elems_made   = 0;
    st_factors_made = 0;
    ld_checked      = 0;
    st_checked      = 0;
    ld_first_take   = -1;
    ld_last_take    = -1;
    st_first_take   = -1;
    st_last_take    = -1;
    ld_first_result = -1;
    ld_last_result  = -1;
    same_side_runs  = 0;
    last_side       = -1;
  endtask

  // Run one batch and wait until every result has been checked and the DUT is idle
  task automatic run_batch(int unsigned ld_pairs, int unsigned st_pairs);
    clear_counts();
    @(negedge clk);
    ld_target = ld_pairs;
    st_target = st_pairs;
    wait (ld_checked == ld_pairs && st_checked == st_pairs);
    repeat (3) @(posedge clk);
    if (ld_expected.size() != 0 || st_expected.size() != 0) fail("results left over");
    if (!idle) fail("not idle after the last result");
  endtask

  task automatic run_random(int unsigned batches, int unsigned pairs);
    for (int unsigned b = 0; b < batches; b++) begin
      set_modulus(
          (b == 0 && W == 256) ?
                  elem_w_t'(256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001)
                  : random_modulus());
      valid_pct = $urandom_range(95, 20);
      ready_pct = $urandom_range(95, 20);
      run_batch($urandom_range(pairs, pairs / 2), $urandom_range(pairs, pairs / 2));
      $display("batch %0d: %0d load and %0d store products checked (valid %0d%%, ready %0d%%)", b,
               ld_checked, st_checked, valid_pct, ready_pct);
    end
  endtask

  // One side alone with every input valid and the results always taken
  task automatic run_rate(logic store, int unsigned pairs);
    set_modulus(random_modulus());
    valid_pct = 100;
    ready_pct = 100;
    if (store) begin
      run_batch(0, pairs);
      if (st_last_take - st_first_take != longint'(pairs - 1)) begin
        fail($sformatf(
             "store side took %0d pairs in %0d cycles", pairs, st_last_take - st_first_take + 1));
      end
    end else begin
      run_batch(pairs, 0);
      if (ld_last_take - ld_first_take != longint'(pairs - 1)) begin
        fail($sformatf(
             "load side took %0d pairs in %0d cycles", pairs, ld_last_take - ld_first_take + 1));
      end
      if (ld_last_result - ld_first_result != longint'(pairs - 1)) begin
        fail($sformatf(
             "load side gave %0d results in %0d cycles", pairs, ld_last_result - ld_first_result + 1
             ));
      end
    end
    $display("rate: %0d pairs of one side in consecutive cycles", pairs);
  endtask

  // Both sides always valid, so they must alternate and keep one product per cycle together
  task automatic run_both(int unsigned pairs);
    longint first;
    longint last;
    set_modulus(random_modulus());
    valid_pct = 100;
    ready_pct = 100;
    run_batch(pairs, pairs);
    first = (ld_first_take < st_first_take) ? ld_first_take : st_first_take;
    last  = (ld_last_take > st_last_take) ? ld_last_take : st_last_take;
    if (last - first != longint'(2 * pairs - 1)) begin
      fail($sformatf("both sides took %0d pairs in %0d cycles", 2 * pairs, last - first + 1));
    end
    if (same_side_runs != 0) begin
      fail($sformatf("%0d takes repeated a side while the other had a pair", same_side_runs));
    end
    $display("both: %0d pairs alternating in consecutive cycles", 2 * pairs);
  endtask

  // Abandon in mid-traffic, check that the unit drains to idle, then run clean traffic
  task automatic run_abandon(int unsigned rounds);
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned wait_cycles;
      set_modulus(random_modulus());
      clear_counts();
      valid_pct = $urandom_range(95, 40);
      ready_pct = $urandom_range(60, 5);
      @(negedge clk);
      ld_target = 1000;
      st_target = 1000;
      repeat ($urandom_range(200, 20)) @(posedge clk);
      @(negedge clk);
      abandon = 1'b1;
      ld_expected.delete();
      st_expected.delete();
      dropped_inputs = 0;
      wait_cycles    = 0;
      while (!idle) begin
        @(negedge clk);
        wait_cycles++;
        if (wait_cycles > Latency + 8) begin
          fail("not idle after the products in flight drained");
          break;
        end
      end
      repeat ($urandom_range(10, 1)) @(negedge clk);
      if (!idle) fail("idle dropped while abandoned");
      if (dropped_inputs == 0) fail("no input was offered while abandoned");
      abandon         = 1'b0;
      ld_elem_valid   = 1'b0;
      ld_factor_valid = 1'b0;
      st_elem_valid   = 1'b0;
      st_factor_valid = 1'b0;
      valid_pct       = 70;
      ready_pct       = 70;
      run_batch(100, 100);
      $display("abandon %0d: idle after %0d cycles, %0d inputs dropped, then %0d + %0d clean", r,
               wait_cycles, dropped_inputs, ld_checked, st_checked);
    end
  endtask

  initial begin
    string mode;
    int unsigned seed;
    int unsigned pairs;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("pairs=%d", pairs)) pairs = 400;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (!idle) fail("not idle after reset");

    case (mode)
      "random":  run_random(6, pairs);
      "rate_ld": run_rate(1'b0, pairs);
      "rate_st": run_rate(1'b1, pairs);
      "both":    run_both(pairs);
      "abandon": run_abandon(5);
      default:   fail({"unknown mode ", mode});
    endcase

    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
    end
    $finish;
  end

endmodule
