package ksv_tb_pkg;
  import ksv_pkg::*;

  typedef logic [511:0] line_t;
  typedef logic [511:0] wide_t;

  // ERROR COUNTING
  int unsigned     errors;
  int unsigned     error_limit = 20;
  longint unsigned cycle;
  longint unsigned last_activity;

  function automatic void tb_error(string msg);
    errors++;
    $display("ERROR %0t (cycle %0d): %s", $time, cycle, msg);
    if (errors >= error_limit) begin
      $display("TEST FAILED (%0d errors, stopping)", errors);
      $finish;
    end
  endfunction

  // A broken bus rule tends to repeat on every transfer, so each kind counts as one error
  // and is printed a few times, and the test runs on to show what else differs.
  int unsigned rule_hits[string];

  function automatic void tb_rule_error(string kind, string msg);
    if (!rule_hits.exists(kind)) begin
      rule_hits[kind] = 0;
      tb_error(msg);
    end else if (rule_hits[kind] < 3) begin
      $display("ERROR %0t (cycle %0d): %s", $time, cycle, msg);
    end
    rule_hits[kind]++;
  endfunction

  function automatic void activity();
    last_activity = cycle;
  endfunction

  // KNOBS
  int knobs[string];

  function automatic int knob(string name, int fallback);
    if (knobs.exists(name)) return knobs[name];
    return fallback;
  endfunction

  // Memory and sink settings, copied from the knobs so the models read them cheaply
  int unsigned lat_min[2];
  int unsigned lat_max[2];
  bit          reorder;
  bit          interleave;
  int unsigned arready_pct;
  int unsigned sink_pct;
  bit          sink_hold[3];
  int unsigned err_beat0;       // nth structure beat on port 0 gets err_beat_resp0, 0 for none
  logic [1:0]  err_beat_resp0;
  bit          witness_cache;   // build has the witness cache

  function automatic void apply_knobs();
    lat_min[0]     = knob("lat_min0", 50);
    lat_max[0]     = knob("lat_max0", 300);
    lat_min[1]     = knob("lat_min1", 50);
    lat_max[1]     = knob("lat_max1", 300);
    reorder        = knob("reorder", 1) != 0;
    interleave     = knob("interleave", 1) != 0;
    arready_pct    = knob("arready_pct", 100);
    sink_pct       = knob("sink_pct", 100);
    err_beat0      = knob("err_beat0", 0);
    err_beat_resp0 = 2'(knob("err_beat_resp0", 2));
    for (int s = 0; s < 3; s++) sink_hold[s] = 1'b0;
  endfunction

  // MEMORY IMAGE
  line_t      mem_data[longint unsigned];
  logic [1:0] mem_halves[longint unsigned];  // 32-byte halves written by the builder
  logic [1:0] err_port0[longint unsigned];   // line address to RRESP
  logic [1:0] err_port1[longint unsigned];

  function automatic logic [1:0] err_at(int port, longint unsigned addr);
    longint unsigned line = addr & ~64'd63;
    if (port == 0) return err_port0.exists(line) ? err_port0[line] : AxiRespOkay;
    return err_port1.exists(line) ? err_port1[line] : AxiRespOkay;
  endfunction

  // EXOKAY is a success like OKAY
  function automatic bit resp_failed(logic [1:0] resp);
    return resp[1];
  endfunction

  function automatic line_t read_line(longint unsigned addr);
    longint unsigned line = addr & ~64'd63;
    if (mem_data.exists(line)) return mem_data[line];
    return '0;
  endfunction

  function automatic logic [63:0] read64(longint unsigned addr);
    line_t data = read_line(addr);
    return 64'(data >> (8 * (addr & 63)));
  endfunction

  function automatic elem_t read_elem(longint unsigned addr);
    line_t data = read_line(addr);
    return addr[5] ? data[511:256] : data[255:0];
  endfunction

  // STREAM CAPTURE
  typedef struct packed {
    logic [AxisDataBits-1:0] data;
    logic [AxisUserBits-1:0] user;
    logic                    last;
  } beat_t;

  beat_t           stream_q[3][$];
  longint unsigned stream_count[3];
  int unsigned     outstanding[2];
  int unsigned     fill_holds;  // failed table reads that port 0 holds back for port 1

  // FIELD ARITHMETIC
  function automatic elem_t mul_mod(elem_t a, elem_t b, elem_t p);
    wide_t x = wide_t'(a) * wide_t'(b);
    return elem_t'(x % wide_t'(p));
  endfunction

  function automatic elem_t add_mod(elem_t a, elem_t b, elem_t p);
    logic [ElemBits:0] s = {1'b0, a} + {1'b0, b};
    if (s >= {1'b0, p}) s = s - {1'b0, p};
    return s[ElemBits-1:0];
  endfunction

  // 2^-256 mod p by halving 1 modulo p, 256 times
  function automatic elem_t r_inverse(elem_t p);
    logic [ElemBits:0] x = 1;
    for (int i = 0; i < ElemBits; i++) begin
      if (x[0]) x = x + {1'b0, p};
      x = x >> 1;
    end
    return x[ElemBits-1:0];
  endfunction

  function automatic elem_t small_product(logic [30:0] s, elem_t w, elem_t p);
    logic [31:0] magnitude = s[30] ? 32'h8000_0000 - {1'b0, s} : {1'b0, s};
    elem_t       r = mul_mod(elem_t'(magnitude), w, p);
    if (s[30] && r != 0) r = p - r;
    return r;
  endfunction

  // REFERENCE MODEL
  class ksv_tb_result;
    int unsigned     status_mask;   // bit per allowed status code
    longint unsigned row;           // lowest reported row, N when none
    longint unsigned emit;          // rows emitted
    longint unsigned num_rows;
    longint unsigned nonzeros;      // entries of rows 0 to N - 1
    longint unsigned table_entries; // entries with a table coefficient
    longint unsigned table_indices; // distinct table indices among them
    longint unsigned witness_lines; // distinct 64-byte witness lines of in-range columns
    longint unsigned witness_elems; // distinct in-range columns
    bit              check_fail;
    longint unsigned check_row;
    elem_t           sums[3][$];
    bit              row_fails[$];

    function void truncate(longint unsigned rows);
      emit = rows;
      check_fail = 1'b0;
      check_row = 0;
      for (longint unsigned r = 0; r < rows; r++) begin
        if (row_fails[r]) begin
          check_fail = 1'b1;
          check_row = r;
          break;
        end
      end
    endfunction
  endclass

  class ksv_tb_model;
    // Rows at and above limit are not computed. A result whose row is N then only says that no
    // row below the limit holds an error, and its sums cover the rows below the limit.
    static function ksv_tb_result run(ksv_desc_t desc, ksv_context_t ctx,
                                      longint unsigned limit = 64'hFFFF_FFFF_FFFF_FFFF);
      ksv_tb_result    res = new();
      elem_t           p = ctx.modulus;
      elem_t           r_inv = r_inverse(ctx.modulus);
      longint unsigned kill = desc.num_rows;
      longint unsigned stop = desc.num_rows < limit ? desc.num_rows : limit;
      longint unsigned computed;
      int unsigned     causes[longint unsigned];
      bit              indices_seen[longint unsigned];
      bit              lines_seen[longint unsigned];
      bit              elems_seen[longint unsigned];

      // the engine ignores the address bits below each base's alignment
      longint unsigned witness_base = desc.witness_base & ~64'd63;
      longint unsigned table_base = desc.table_base & ~64'd31;

      res.num_rows = desc.num_rows;
      res.nonzeros = 0;
      res.table_entries = 0;
      for (longint unsigned r = 0; r < stop && r < kill; r++) begin
        for (int m = 0; m < NumMatrices; m++) begin
          longint unsigned ptr_base = desc.matrix[m].ptr_base & ~64'd7;
          longint unsigned entry_base = desc.matrix[m].entry_base & ~64'd7;
          longint unsigned lo;
          longint unsigned hi;
          elem_t           acc = '0;
          logic [1:0]      resp;

          // row pointers
          for (longint unsigned k = r; k <= r + 1; k++) begin
            resp = err_at(0, ptr_base + 8 * k);
            if (resp_failed(resp)) note(causes, kill, r, resp == AxiRespSlverr ? StatusStructSlverr : StatusStructDecerr);
          end
          lo = read64(ptr_base + 8 * r);
          hi = read64(ptr_base + 8 * (r + 1));
          if (hi < lo) begin
            note(causes, kill, r, StatusPointerOrder);
            hi = lo;
          end
          res.nonzeros += hi - lo;

          // entries
          for (longint unsigned i = lo; i < hi; i++) begin
            logic [63:0] word64 = read64(entry_base + 8 * i);
            logic [31:0] column = word64[31:0];
            logic [31:0] coef = word64[63:32];
            elem_t       product;
            elem_t       w;
            bit          failed = 1'b0;

            // An entry can hold several errors, and each is a cause of its row
            resp = err_at(0, entry_base + 8 * i);
            if (resp_failed(resp)) note(causes, kill, r, resp == AxiRespSlverr ? StatusStructSlverr : StatusStructDecerr);
            if (coef[31]) begin
              longint unsigned index = coef[30:0];
              res.table_entries++;
              indices_seen[index] = 1'b1;
              if (index >= desc.table_len) begin
                note(causes, kill, r, StatusTableRange);
                failed = 1'b1;
              end else begin
                resp = err_at(0, table_base + 32 * index);
                if (resp_failed(resp)) begin
                  note(causes, kill, r, resp == AxiRespSlverr ? StatusTableSlverr : StatusTableDecerr);
                  failed = 1'b1;
                end
              end
            end
            if (longint'(column) >= longint'(desc.witness_len)) begin
              note(causes, kill, r, StatusColumnRange);
              continue;
            end
            elems_seen[column] = 1'b1;
            lines_seen[column >> 1] = 1'b1;
            resp = err_at(1, witness_base + 32 * column);
            if (resp_failed(resp)) begin
              note(causes, kill, r, resp == AxiRespSlverr ? StatusWitnessSlverr : StatusWitnessDecerr);
              continue;
            end
            if (failed) continue;
            w = read_elem(witness_base + 32 * column);
            if (coef[31]) begin
              elem_t stored = read_elem(table_base + 32 * longint'(coef[30:0]));
              product = mul_mod(mul_mod(stored, w, p), r_inv, p);
            end else begin
              product = small_product(coef[30:0], w, p);
            end
            acc = add_mod(acc, product, p);
          end
          res.sums[m].push_back(acc);
        end
      end

      res.row = kill;
      res.status_mask = causes.exists(kill) ? causes[kill] : (1 << StatusOk);
      res.table_indices = indices_seen.size();
      res.witness_lines = lines_seen.size();
      res.witness_elems = elems_seen.size();
      computed = kill < stop ? kill : stop;
      for (longint unsigned r = 0; r < computed; r++) begin
        elem_t lhs = mul_mod(res.sums[0][r], res.sums[1][r], p);
        if (desc.mont_domain) lhs = mul_mod(lhs, r_inv, p);
        res.row_fails.push_back(lhs != res.sums[2][r]);
      end
      while (res.sums[0].size() > computed) begin
        for (int m = 0; m < NumMatrices; m++) void'(res.sums[m].pop_back());
      end
      res.truncate(computed);
      return res;
    endfunction

    static function void note(ref int unsigned causes[longint unsigned], ref longint unsigned kill,
                              input longint unsigned row, input status_e code);
      if (!causes.exists(row)) causes[row] = 0;
      causes[row] |= 1 << code;
      if (row < kill) kill = row;
    endfunction
  endclass

  // CASE FILES
  string        test_dir;
  string        flow = "jobs";
  ksv_context_t contexts[4];
  bit           context_used[4];
  ksv_desc_t    jobs[$];
  int unsigned  case_seed;       // the case builder's data seed
  int unsigned  sim_seed;        // +verilator+seed, which seeds $urandom
  string        perf_name;
  int unsigned  perf_target_milli;
  int unsigned  perf_hit_pct;

  // Arrays each job may read, from the builder, which places the arrays of different jobs apart
  typedef struct {
    int              job;
    longint unsigned first;
    longint unsigned last;
  } span_t;

  span_t read_spans[$];

  // Job whose arrays a read touches, -1 for none and -2 for more than one
  function automatic int read_owner(longint unsigned first, longint unsigned last);
    int owner = -1;
    foreach (read_spans[i]) begin
      if (first <= read_spans[i].last && read_spans[i].first <= last) begin
        if (owner >= 0 && owner != read_spans[i].job) return -2;
        owner = read_spans[i].job;
      end
    end
    return owner;
  endfunction

  // builder results for the galois cross-check
  ksv_tb_result expected[$];

  function automatic void load_case();
    int          fd;
    string       word;
    int          code;
    int          idx;
    int          value;
    logic [63:0] addr;
    logic [1:0]  halves;
    line_t       data;
    elem_t       big;
    logic [63:0] ninv;
    logic [63:0] mu;
    logic [63:0] nbits;
    logic [63:0] f[15];

    if (!$value$plusargs("test_dir=%s", test_dir)) test_dir = ".";
    if (!$value$plusargs("verilator+seed+%d", sim_seed)) sim_seed = 0;

    fd = $fopen({test_dir, "/case.txt"}, "r");
    if (fd == 0) begin
      tb_error({"cannot open ", test_dir, "/case.txt"});
      return;
    end
    forever begin
      code = $fscanf(fd, "%s", word);
      if (code != 1 || word == "end") break;
      case (word)
        "flow": code = $fscanf(fd, "%s", flow);
        "seed": code = $fscanf(fd, "%d", case_seed);
        "knob": begin
          code = $fscanf(fd, "%s %d", word, value);
          knobs[word] = value;
        end
        "perf": code = $fscanf(fd, "%s %d %d", perf_name, perf_target_milli, perf_hit_pct);
        "ctx": begin
          code = $fscanf(fd, "%d %h %h %h %h", idx, big, ninv, mu, nbits);
          contexts[idx].modulus = big;
          contexts[idx].mont_ninv = ninv;
          contexts[idx].barrett_mu = MuBits'(mu);
          contexts[idx].nbits = NBitsBits'(nbits);
          context_used[idx] = 1'b1;
        end
        "errline": begin
          code = $fscanf(fd, "%d %h %d", idx, addr, value);
          if (idx == 0) err_port0[addr] = 2'(value);
          else err_port1[addr] = 2'(value);
        end
        "job": begin
          ksv_desc_t desc;
          for (int i = 0; i < 15; i++) code = $fscanf(fd, "%h", f[i]);
          desc = '0;
          desc.job_id = JobIdBits'(f[0]);
          for (int m = 0; m < NumMatrices; m++) begin
            desc.matrix[m].ptr_base = f[1+2*m];
            desc.matrix[m].entry_base = f[2+2*m];
          end
          desc.witness_base = f[7];
          desc.witness_len = WitLenBits'(f[8]);
          desc.num_rows = RowBits'(f[9]);
          desc.table_base = f[10];
          desc.table_len = TableLenBits'(f[11]);
          desc.context_idx = CtxIdxBits'(f[12]);
          desc.mont_domain = f[13][0];
          desc.check_en = f[14][0];
          jobs.push_back(desc);
        end
        "span": begin
          span_t span;
          code = $fscanf(fd, "%d %h %h", span.job, span.first, span.last);
          read_spans.push_back(span);
        end
        default: begin
          tb_error({"case.txt: unknown keyword ", word});
          break;
        end
      endcase
    end
    $fclose(fd);

    fd = $fopen({test_dir, "/image.hex"}, "r");
    if (fd == 0) begin
      tb_error({"cannot open ", test_dir, "/image.hex"});
      return;
    end
    while ($fscanf(fd, "%h %h %h", addr, halves, data) == 3) begin
      mem_data[addr] = data;
      mem_halves[addr] = halves;
    end
    $fclose(fd);

    fd = $fopen({test_dir, "/expect.txt"}, "r");
    if (fd != 0) begin
      ksv_tb_result res;
      forever begin
        code = $fscanf(fd, "%s", word);
        if (code != 1 || word == "end") break;
        if (word == "job") begin
          logic [63:0] g[6];
          for (int i = 0; i < 6; i++) code = $fscanf(fd, "%h", g[i]);
          res = new();
          res.status_mask = 32'(g[1]);
          res.row = g[2];
          res.emit = g[3];
          res.check_fail = g[4][0];
          res.check_row = g[5];
          expected.push_back(res);
        end else if (word == "row") begin
          elem_t az;
          elem_t bz;
          elem_t cz;
          code = $fscanf(fd, "%h %h %h %h", addr, az, bz, cz);
          res.sums[0].push_back(az);
          res.sums[1].push_back(bz);
          res.sums[2].push_back(cz);
        end
      end
      $fclose(fd);
    end
    apply_knobs();

    // reads can be told apart by job only while no two jobs share memory
    foreach (read_spans[i]) begin
      if (read_spans[i].job < 0 || read_spans[i].job >= jobs.size() || read_spans[i].last < read_spans[i].first) begin
        tb_error($sformatf("case.txt: span %0d of job %0d is not a job's array", i, read_spans[i].job));
      end
      for (int j = 0; j < i; j++) begin
        if (read_spans[j].job != read_spans[i].job && read_spans[i].first <= read_spans[j].last &&
            read_spans[j].first <= read_spans[i].last) begin
          tb_error($sformatf("case.txt: jobs %0d and %0d share memory at %0h", read_spans[j].job, read_spans[i].job,
                             read_spans[i].first));
        end
      end
    end
    $display("case %s: flow %s, %0d jobs, %0d image lines, %0d galois results", test_dir, flow,
             jobs.size(), mem_data.size(), expected.size());
    $display("seeds: case builder --seed %0d, simulator +verilator+seed+%0d%s", case_seed, sim_seed,
             sim_seed == 0 ? " (none given, so the run cannot be repeated)" : "");
  endfunction

  // Model against the builder's galois results, before the design is involved
  function automatic void cross_check_model();
    int unsigned errors_at_start = errors;
    if (expected.size() == 0) return;
    if (expected.size() != jobs.size()) begin
      tb_error($sformatf("expect.txt has %0d jobs, case.txt %0d", expected.size(), jobs.size()));
      return;
    end
    for (int k = 0; k < jobs.size(); k++) begin
      ksv_tb_result m = ksv_tb_model::run(jobs[k], contexts[jobs[k].context_idx]);
      ksv_tb_result g = expected[k];
      if (m.status_mask != g.status_mask || m.row != g.row || m.emit != g.emit ||
          m.check_fail != g.check_fail || (g.check_fail && m.check_row != g.check_row)) begin
        tb_error($sformatf("model/galois job %0d: status %0h/%0h row %0d/%0d emit %0d/%0d check %0d:%0d/%0d:%0d",
                           k, m.status_mask, g.status_mask, m.row, g.row, m.emit, g.emit,
                           m.check_fail, m.check_row, g.check_fail, g.check_row));
        continue;
      end
      for (longint unsigned r = 0; r < g.emit; r++) begin
        for (int s = 0; s < NumMatrices; s++) begin
          if (m.sums[s][r] != g.sums[s][r]) begin
            tb_error($sformatf("model/galois job %0d row %0d matrix %0d: %0h, galois %0h", k, r, s,
                               m.sums[s][r], g.sums[s][r]));
          end
        end
      end
    end
    if (errors == errors_at_start) $display("model matches galois on %0d jobs", jobs.size());
  endfunction

endpackage
