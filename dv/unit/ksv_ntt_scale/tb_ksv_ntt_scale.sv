// Unit testbench of the scale unit against a model of its contract.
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
  localparam int Load = 0;
  localparam int Store = 1;

  typedef logic [W-1:0] elem_w_t;
  typedef logic [2*W+8:0] wide_t;
  typedef logic [$bits(ksv_ntt_ld_meta_t)-1:0] meta_bits_t;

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
  elem_w_t                 elem            [2];
  meta_bits_t              meta            [2];
  logic                    elem_valid      [2];
  elem_w_t                 factor          [2];
  logic                    factor_valid    [2];
  logic                    result_ready    [2];
  logic                    ld_elem_ready;
  logic                    ld_factor_ready;
  elem_w_t                 ld_result;
  ksv_ntt_ld_meta_t        ld_result_meta;
  logic                    ld_result_valid;
  logic                    st_elem_ready;
  logic                    st_factor_ready;
  elem_w_t                 st_result;
  ksv_ntt_st_meta_t        st_result_meta;
  logic                    st_result_valid;
  logic                    abandon = 1'b0;
  logic                    idle;

  initial begin
    for (int s = 0; s < 2; s++) begin
      elem[s]         = '0;
      meta[s]         = '0;
      elem_valid[s]   = 1'b0;
      factor[s]       = '0;
      factor_valid[s] = 1'b0;
      result_ready[s] = 1'b0;
    end
  end

  ksv_ntt_scale #(
      .Cfg      (Cfg),
      .ld_meta_t(ksv_ntt_ld_meta_t),
      .st_meta_t(ksv_ntt_st_meta_t)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .modulus_i        (modulus),
      .ninv_i           (ninv),
      .ld_elem_i        (elem[Load]),
      .ld_meta_i        (ksv_ntt_ld_meta_t'(meta[Load])),
      .ld_elem_valid_i  (elem_valid[Load]),
      .ld_elem_ready_o  (ld_elem_ready),
      .ld_factor_i      (factor[Load]),
      .ld_factor_valid_i(factor_valid[Load]),
      .ld_factor_ready_o(ld_factor_ready),
      .ld_result_o      (ld_result),
      .ld_result_meta_o (ld_result_meta),
      .ld_result_valid_o(ld_result_valid),
      .ld_result_ready_i(result_ready[Load]),
      .st_elem_i        (elem[Store]),
      .st_meta_i        (ksv_ntt_st_meta_t'(meta[Store][$bits(ksv_ntt_st_meta_t)-1:0])),
      .st_elem_valid_i  (elem_valid[Store]),
      .st_elem_ready_o  (st_elem_ready),
      .st_factor_i      (factor[Store]),
      .st_factor_valid_i(factor_valid[Store]),
      .st_factor_ready_o(st_factor_ready),
      .st_result_o      (st_result),
      .st_result_meta_o (st_result_meta),
      .st_result_valid_o(st_result_valid),
      .st_result_ready_i(result_ready[Store]),
      .abandon_i        (abandon),
      .idle_o           (idle)
  );

  // Both sides as arrays, so one model serves them
  logic       elem_ready  [2];
  logic       factor_ready[2];
  logic       result_valid[2];
  elem_w_t    result      [2];
  meta_bits_t result_meta [2];

  always_comb begin
    elem_ready[Load]    = ld_elem_ready;
    elem_ready[Store]   = st_elem_ready;
    factor_ready[Load]  = ld_factor_ready;
    factor_ready[Store] = st_factor_ready;
    result_valid[Load]  = ld_result_valid;
    result_valid[Store] = st_result_valid;
    result[Load]        = ld_result;
    result[Store]       = st_result;
    result_meta[Load]   = meta_bits_t'(ld_result_meta);
    result_meta[Store]  = meta_bits_t'(st_result_meta);
  end

  // ERRORS
  int unsigned error_count = 0;
  int unsigned check_count = 0;

  function automatic void fail(string what);
    error_count++;
    $display("ERROR at cycle %0d: %s", cycle, what);
    if (error_count >= MaxErrors) begin
      $display("TEST FAILED: %0d errors", error_count);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void expect_true(bit ok, string what);
    check_count++;
    if (!ok) fail(what);
  endfunction

  function automatic string side_name(int side);
    return (side == Load) ? "load" : "store";
  endfunction

  // MONTGOMERY REFERENCE
  // The product of a and b is a * b * R^-1 mod p, with R = 2^W. R^-1 is (1 + p * p') / R, where
  // p' = -p^-1 mod R, because p * p' = -1 mod R.
  elem_w_t mont_r_inverse;

  function automatic elem_w_t mont_product(elem_w_t a, elem_w_t b);
    wide_t p;
    p = wide_t'(modulus);
    return elem_w_t'((((wide_t'(a) * wide_t'(b)) % p) * wide_t'(mont_r_inverse)) % p);
  endfunction

  function automatic elem_w_t inverse_of_r(elem_w_t p);
    elem_w_t x;
    elem_w_t p_dash;
    wide_t   sum;
    x = p;
    for (int k = 0; k < 9; k++) begin
      x = x * (elem_w_t'(2) - p * x);
    end
    p_dash = -x;
    sum    = wide_t'(1) + wide_t'(p) * wide_t'(p_dash);
    return elem_w_t'((sum >> W) % wide_t'(p));
  endfunction

  function automatic logic [63:0] neg_inverse_64(elem_w_t p);
    logic [63:0] x;
    x = 64'(p);
    for (int k = 0; k < 6; k++) begin
      x = x * (64'd2 - 64'(p) * x);
    end
    return -x;
  endfunction

  // STIMULUS VALUES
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

  function automatic meta_bits_t meta_mask(int side);
    return (side == Load) ? '1 : meta_bits_t'({$bits(ksv_ntt_st_meta_t) {1'b1}});
  endfunction

  function automatic logic chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // CONTRACT MODEL
  // Each side is a queue of the pairs it has taken. A pair is an element and the head factor of
  // its side, taken in one cycle. Results leave per side in pair order, with the element's meta.
  typedef struct {
    elem_w_t    product;
    meta_bits_t meta;
    longint     taken;
  } pair_t;

  pair_t outstanding[2][$];
  int unsigned target[2];
  int unsigned elems_made[2];
  int unsigned factors_made[2];
  int unsigned taken_count[2];
  int unsigned checked[2];
  int unsigned valid_pct = 50;
  int unsigned ready_pct[2];
  longint first_take[2];
  longint last_take[2];
  longint first_result[2];
  longint last_result[2];

  // Arbitration and stall bookkeeping
  bit check_turns = 1'b0;  // both outputs always ready, so both sides can always take
  bit check_flow[2];  // side must take a pair in every cycle it offers one
  int last_grant = -1;
  int unsigned turn_checks = 0;
  int unsigned flow_checks = 0;
  longint last_busy = -1;  // last cycle with a pair outstanding

  // Output backpressure. The pairs a side holds (taken, result not yet left) have reserved
  // their output space, so the most a side holds is its output FIFO depth.
  bit          hold_prev   [2];  // result valid and not taken in the last cycle
  elem_w_t     result_prev [2];
  meta_bits_t  meta_prev   [2];
  int          full_side = -1;  // side whose output is full and held back
  int unsigned capacity    [2];  // pairs held when the side stopped taking, 0 before
  int unsigned max_held    [2];
  int unsigned full_checks = 0;
  int unsigned hold_checks = 0;

  initial begin
    for (int s = 0; s < 2; s++) begin
      ready_pct[s]  = 50;
      check_flow[s] = 1'b0;
      hold_prev[s]  = 1'b0;
      capacity[s]   = 0;
      max_held[s]   = 0;
    end
  end

  function automatic void clear_counts();
    for (int s = 0; s < 2; s++) begin
      target[s]       = 0;
      elems_made[s]   = 0;
      factors_made[s] = 0;
      taken_count[s]  = 0;
      checked[s]      = 0;
      first_take[s]   = -1;
      last_take[s]    = -1;
      first_result[s] = -1;
      last_result[s]  = -1;
    end
    last_grant = -1;
  endfunction

  // MONITOR
  always @(posedge clk) begin
    bit offered[2];
    bit took   [2];
    bit busy;
    if (rst_n) begin
      busy = (outstanding[Load].size() + outstanding[Store].size()) > 0;

      // Idle is low from the cycle after a pair is taken until its result has left
      if (busy) begin
        expect_true(!idle, "idle while a pair is outstanding");
        last_busy = longint'(cycle);
      end else if (!abandon && last_busy >= 0 && longint'(cycle) > last_busy + 2) begin
        expect_true(idle, "not idle two cycles after the last result");
      end

      for (int s = 0; s < 2; s++) begin
        offered[s] = elem_valid[s] && factor_valid[s];
        took[s]    = elem_valid[s] && elem_ready[s];
        if (!abandon) begin
          // An element is taken only with its factor
          expect_true((elem_valid[s] && elem_ready[s]) == (factor_valid[s] && factor_ready[s]),
                      $sformatf("%s element and factor taken apart", side_name(s)));
        end
      end

      if (!abandon) begin
        expect_true(!(took[Load] && took[Store]), "both sides took a pair in one cycle");

        // In turn when both sides have a pair
        if (check_turns && offered[Load] && offered[Store]) begin
          turn_checks++;
          expect_true(took[Load] || took[Store], "neither side taken with a pair on each");
          if (last_grant >= 0) begin
            expect_true(
                !took[last_grant], $sformatf(
                "%s side taken twice in a row while the other had a pair", side_name(last_grant)));
          end
        end
        for (int s = 0; s < 2; s++) begin
          if (check_flow[s] && offered[s]) begin
            flow_checks++;
            expect_true(took[s] || took[1-s], $sformatf(
                        "%s pair waited with the multiplier free", side_name(s)));
          end
        end

        // Pairs entering
        for (int s = 0; s < 2; s++) begin
          if (took[s] && factor_valid[s]) begin
            pair_t pair;
            pair.product = mont_product(elem[s], factor[s]);
            pair.meta    = meta[s];
            pair.taken   = longint'(cycle);
            outstanding[s].push_back(pair);
            taken_count[s]++;
            if (first_take[s] < 0) first_take[s] = longint'(cycle);
            last_take[s] = longint'(cycle);
            last_grant   = s;
          end
        end

        // A result not taken stays valid and unchanged
        for (int s = 0; s < 2; s++) begin
          if (hold_prev[s]) begin
            hold_checks++;
            expect_true(result_valid[s] && result[s] == result_prev[s]
                        && result_meta[s] == meta_prev[s], $sformatf(
                        "%s result dropped or changed before it was taken", side_name(s)));
          end
          hold_prev[s]   = result_valid[s] && !result_ready[s];
          result_prev[s] = result[s];
          meta_prev[s]   = result_meta[s];
        end

        // A full side offers its results and takes no pair until one leaves
        if (full_side >= 0) begin
          full_checks++;
          expect_true(offered[full_side] && !took[full_side], $sformatf(
                      "%s side took a pair with its output full", side_name(full_side)));
          expect_true(result_valid[full_side], $sformatf(
                      "%s side offers no result with %0d pairs held", side_name(full_side),
                      outstanding[full_side].size()));
        end

        // Results leaving
        for (int s = 0; s < 2; s++) begin
          if (result_valid[s] && result_ready[s]) begin
            if (outstanding[s].size() == 0) begin
              fail($sformatf("%s result with no pair outstanding", side_name(s)));
            end else begin
              pair_t pair;
              pair = outstanding[s].pop_front();
              expect_true(result[s] == pair.product, $sformatf(
                          "%s result %0d is %h, expected %h (p=%h)",
                          side_name(
                              s
                          ),
                          checked[s],
                          result[s],
                          pair.product,
                          modulus
                          ));
              expect_true(result[s] < modulus, $sformatf(
                          "%s result %0d not below p", side_name(s), checked[s]));
              expect_true(result_meta[s] == pair.meta, $sformatf(
                          "%s result %0d meta %h, expected %h",
                          side_name(
                              s
                          ),
                          checked[s],
                          result_meta[s],
                          pair.meta
                          ));
              checked[s]++;
              if (first_result[s] < 0) first_result[s] = longint'(cycle);
              last_result[s] = longint'(cycle);
            end
          end
        end
        for (int s = 0; s < 2; s++) begin
          if (outstanding[s].size() > max_held[s]) max_held[s] = outstanding[s].size();
        end
      end else begin
        for (int s = 0; s < 2; s++) hold_prev[s] = 1'b0;
        // Abandoned: results are dropped and nothing is handed out
        expect_true(!result_valid[Load] && !result_valid[Store], "result valid while abandoned");
        for (int s = 0; s < 2; s++) begin
          // An input waiting for its partner is dropped
          if (elem_valid[s] && !factor_valid[s]) begin
            expect_true(elem_ready[s], $sformatf(
                        "lone %s element kept while abandoned", side_name(s)));
          end
          if (factor_valid[s] && !elem_valid[s]) begin
            expect_true(factor_ready[s], $sformatf(
                        "lone %s factor kept while abandoned", side_name(s)));
          end
        end
      end
    end
  end

  // DRIVERS
  // Elements and factors are offered on independent valids and held until taken. Everything is
  // driven on the rising edge after the monitor has sampled it.
  always @(posedge clk) begin
    if (rst_n && !abandon) begin
      for (int s = 0; s < 2; s++) begin
        if (!elem_valid[s] || elem_ready[s]) begin
          if (elems_made[s] < target[s] && chance(valid_pct)) begin
            elem[s]       <= random_below(modulus);
            meta[s]       <= meta_bits_t'({$urandom(), $urandom()}) & meta_mask(s);
            elem_valid[s] <= 1'b1;
            elems_made[s]++;
          end else begin
            elem[s]       <= random_bits(W);
            elem_valid[s] <= 1'b0;
          end
        end
        if (!factor_valid[s] || factor_ready[s]) begin
          if (factors_made[s] < target[s] && chance(valid_pct)) begin
            factor[s]       <= random_below(modulus);
            factor_valid[s] <= 1'b1;
            factors_made[s]++;
          end else begin
            factor[s]       <= random_bits(W);
            factor_valid[s] <= 1'b0;
          end
        end
        result_ready[s] <= chance(ready_pct[s]);
      end
    end
  end

  // Abandoned traffic, random and held until taken, counted when dropped
  int unsigned dropped_inputs = 0;

  always @(posedge clk) begin
    if (rst_n && abandon) begin
      for (int s = 0; s < 2; s++) begin
        if (elem_valid[s] && elem_ready[s]) dropped_inputs++;
        if (factor_valid[s] && factor_ready[s]) dropped_inputs++;
        if (!elem_valid[s] || elem_ready[s]) begin
          elem_valid[s] <= chance(50);
          elem[s]       <= random_bits(W);
        end
        if (!factor_valid[s] || factor_ready[s]) begin
          factor_valid[s] <= chance(50);
          factor[s]       <= random_bits(W);
        end
        result_ready[s] <= chance(50);
      end
    end
  end

  // SEQUENCES
  task automatic set_modulus(elem_w_t p);
    expect_true(idle, "modulus changed while busy");
    modulus        = p;
    ninv           = neg_inverse_64(p);
    mont_r_inverse = inverse_of_r(p);
  endtask

  // One batch, waited on until every result has been checked and the unit is idle
  task automatic run_batch(int unsigned ld_pairs, int unsigned st_pairs);
    clear_counts();
    @(negedge clk);
    target[Load]  = ld_pairs;
    target[Store] = st_pairs;
    wait (checked[Load] == ld_pairs && checked[Store] == st_pairs);
    repeat (3) @(posedge clk);
    expect_true(outstanding[Load].size() == 0 && outstanding[Store].size() == 0,
                "results left over");
    expect_true(idle, "not idle after the last result");
  endtask

  task automatic run_random(int unsigned batches, int unsigned pairs);
    for (int unsigned b = 0; b < batches; b++) begin
      set_modulus(
          (b == 0 && W == 256) ?
                  elem_w_t'(256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001)
                  : random_modulus());
      valid_pct        = $urandom_range(95, 20);
      ready_pct[Load]  = $urandom_range(95, 20);
      ready_pct[Store] = $urandom_range(95, 20);
      run_batch($urandom_range(pairs, pairs / 2), $urandom_range(pairs, pairs / 2));
      $display("batch %0d: %0d load and %0d store products checked", b, checked[Load],
               checked[Store]);
    end
  endtask

  // One side alone, every input valid and every result taken
  task automatic run_rate(int side, int unsigned pairs);
    string name = side_name(side);
    set_modulus(random_modulus());
    valid_pct        = 100;
    ready_pct[Load]  = 100;
    ready_pct[Store] = 100;
    check_flow[side] = 1'b1;
    if (side == Store) run_batch(0, pairs);
    else run_batch(pairs, 0);
    check_flow[side] = 1'b0;
    expect_true(
        last_take[side] - first_take[side] == longint'(pairs - 1), $sformatf(
        "%s side took %0d pairs in %0d cycles", name, pairs, last_take[side] - first_take[side] + 1
        ));
    expect_true(last_result[side] - first_result[side] == longint'(pairs - 1), $sformatf(
                "%s side gave %0d results in %0d cycles",
                name,
                pairs,
                last_result[side] - first_result[side] + 1
                ));
    $display("rate: %0d %s pairs and results in consecutive cycles", pairs, name);
  endtask

  // Both sides always valid, so they alternate at one product per cycle
  task automatic run_both(int unsigned pairs);
    longint first;
    longint last;
    set_modulus(random_modulus());
    valid_pct        = 100;
    ready_pct[Load]  = 100;
    ready_pct[Store] = 100;
    check_turns      = 1'b1;
    run_batch(pairs, pairs);
    check_turns = 1'b0;
    first = (first_take[Load] < first_take[Store]) ? first_take[Load] : first_take[Store];
    last = (last_take[Load] > last_take[Store]) ? last_take[Load] : last_take[Store];
    expect_true(last - first == longint'(2 * pairs - 1), $sformatf(
                "both sides took %0d pairs in %0d cycles", 2 * pairs, last - first + 1));
    expect_true(turn_checks > pairs, $sformatf(
                "only %0d cycles with a pair on each side", turn_checks));
    $display("both: %0d pairs in turn in consecutive cycles", 2 * pairs);
  endtask

  // One side's results held back: that side stops once its output is full, and the other keeps
  // one pair per cycle
  task automatic run_stall(int unsigned pairs);
    for (int stalled = 0; stalled < 2; stalled++) begin
      int          flowing = 1 - stalled;
      int unsigned stalled_taken;
      int unsigned flow_before;
      set_modulus(random_modulus());
      clear_counts();
      valid_pct          = 100;
      ready_pct[stalled] = 0;
      ready_pct[flowing] = 100;
      @(negedge clk);
      target[stalled] = pairs;
      target[flowing] = pairs;
      // Time for the held side to fill its output
      repeat (8 * Latency + 64) @(posedge clk);
      @(negedge clk);
      stalled_taken = taken_count[stalled];
      capacity[stalled] = outstanding[stalled].size();
      flow_before = flow_checks;
      check_flow[flowing] = 1'b1;
      full_side = stalled;
      repeat (200) @(posedge clk);
      @(negedge clk);
      full_side = -1;
      check_flow[flowing] = 1'b0;
      expect_true(capacity[stalled] > 0 && outstanding[stalled].size() == capacity[stalled],
                  $sformatf("%s side held %0d pairs, then %0d", side_name(stalled),
                            capacity[stalled], outstanding[stalled].size()));
      expect_true(flow_checks - flow_before > 100, $sformatf(
                  "%s side offered a pair in only %0d of 200 cycles",
                  side_name(
                      flowing
                  ),
                  flow_checks - flow_before
                  ));
      // The stall must have held back part of the batch, or the case checks nothing
      expect_true(stalled_taken < pairs, $sformatf(
                  "%s side took every pair with its results held back", side_name(stalled)));
      expect_true(checked[stalled] == 0, $sformatf(
                  "%s result taken while not ready", side_name(stalled)));
      $display("stall of the %s side: %0d pairs held, %0d %s pairs flowed", side_name(stalled),
               stalled_taken, taken_count[flowing], side_name(flowing));
      // Release and drain
      ready_pct[stalled] = 70;
      wait (checked[Load] == pairs && checked[Store] == pairs);
      repeat (3) @(posedge clk);
      expect_true(outstanding[Load].size() == 0 && outstanding[Store].size() == 0,
                  "results left over");
      expect_true(idle, "not idle after the last result");
    end
    // No side ever held more pairs than it held when full
    for (int s = 0; s < 2; s++) begin
      expect_true(max_held[s] <= capacity[s], $sformatf(
                  "%s side held %0d pairs, %0d when its output was full", side_name(s),
                  max_held[s], capacity[s]));
    end
    expect_true(full_checks >= 400, $sformatf("only %0d cycles with a full output", full_checks));
    expect_true(hold_checks >= 400, $sformatf("only %0d cycles with a result held", hold_checks));
    $display("output FIFO: load side full at %0d pairs, store side at %0d, mont latency %0d",
             capacity[Load], capacity[Store], Latency);
  endtask

  // Abandon in mid-traffic, a drain to idle, then clean traffic
  task automatic run_abandon(int unsigned rounds);
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned wait_cycles;
      set_modulus(random_modulus());
      clear_counts();
      valid_pct        = $urandom_range(95, 40);
      ready_pct[Load]  = $urandom_range(60, 5);
      ready_pct[Store] = $urandom_range(60, 5);
      @(negedge clk);
      target[Load]  = 1000;
      target[Store] = 1000;
      repeat ($urandom_range(200, 20)) @(posedge clk);
      @(negedge clk);
      abandon = 1'b1;
      outstanding[Load].delete();
      outstanding[Store].delete();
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
      // A pair taken while abandoned would be work and drop idle
      repeat ($urandom_range(
          10, 1
      )) begin
        @(negedge clk);
        expect_true(idle, "idle dropped while abandoned");
      end
      expect_true(dropped_inputs > 0, "no input was dropped while abandoned");
      abandon = 1'b0;
      for (int s = 0; s < 2; s++) begin
        elem_valid[s]   = 1'b0;
        factor_valid[s] = 1'b0;
        ready_pct[s]    = 70;
      end
      valid_pct = 70;
      run_batch(100, 100);
      $display("abandon %0d: idle after %0d cycles, %0d inputs dropped, then %0d + %0d clean", r,
               wait_cycles, dropped_inputs, checked[Load], checked[Store]);
    end
  endtask

  initial begin
    string       mode;
    int unsigned seed;
    int unsigned pairs;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("pairs=%d", pairs)) pairs = 400;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    expect_true(idle, "not idle after reset");

    case (mode)
      "random":  run_random(6, pairs);
      "rate_ld": run_rate(Load, pairs);
      "rate_st": run_rate(Store, pairs);
      "both":    run_both(pairs);
      "stall":   run_stall(pairs);
      "abandon": run_abandon(5);
      default:   fail({"unknown mode ", mode});
    endcase

    $display("%0d checks, %0d errors", check_count, error_count);
    if (error_count == 0 && check_count > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
    end
    $finish;
  end

endmodule
