package ksv_ntt_tb_pkg;
  import ksv_ntt_pkg::*;
  import ksv_ntt_ref_pkg::*;

  function automatic ksv_ntt_cfg_t with_contexts(ksv_ntt_cfg_t base, int unsigned count);
    ksv_ntt_cfg_t cfg = base;
    cfg.NumContexts = count;
    return cfg;
  endfunction

`ifdef KSV_NTT_SHIP
  localparam ksv_ntt_cfg_t BaseCfg = KsvNttCfg;
  localparam string BuildName = "ship";
`else
  localparam ksv_ntt_cfg_t BaseCfg = KsvNttTestCfg;
  localparam string BuildName = "test";
`endif

  // KSV_NTT_CONTEXTS builds the engine with fewer contexts than the two-bit context field can
  // name, which is the only way to reach a descriptor whose context is out of range
`ifdef KSV_NTT_CONTEXTS
  localparam ksv_ntt_cfg_t Cfg = with_contexts(BaseCfg, `KSV_NTT_CONTEXTS);
`else
  localparam ksv_ntt_cfg_t Cfg = BaseCfg;
`endif
  localparam int unsigned TileLog = Cfg.TileLog;
  localparam int unsigned Width = Cfg.ElemWidth;
  localparam int unsigned LineBytes = 64;

  typedef logic [511:0] line_t;

  // CASE DATA
  typedef struct {
    int unsigned job_id;
    logic [63:0] src;
    logic [63:0] dst;
    logic [63:0] scratch;
    logic [63:0] stride;
    int unsigned log_n;
    int unsigned num_vectors;
    int unsigned context_idx;
    bit          prescale;
    bit          postscale;
    value_t      root;
    value_t      pre_mul;
    value_t      pre_ratio;
    value_t      post_mul;
    value_t      post_ratio;
  } job_t;

  typedef struct {
    value_t      modulus;
    logic [63:0] ninv;
    value_t      one;
  } ctx_t;

  string       test_dir;
  string       flow = "jobs";
  int unsigned case_seed;
  ctx_t        contexts[4];
  bit          context_used[4];
  job_t        jobs[$];
  int          roundtrips[$][2];
  string       perf_name;
  int unsigned perf_target_milli;  // per lane, 0 for a figure without a threshold

  // galois results from the builder, by job and vector
  value_t      galois_out[int][int][$];

  // MEMORY IMAGE
  // 64-byte lines by line number, zero where never written
  line_t       image[longint unsigned];

  function automatic line_t read_line(logic [63:0] addr);
    longint unsigned line = addr >> 6;
    if (image.exists(line)) return image[line];
    return '0;
  endfunction

  function automatic value_t read_elem(logic [63:0] addr);
    line_t data = read_line(addr);
    return addr[5] ? data[511:256] : data[255:0];
  endfunction

  function automatic void write_elem(logic [63:0] addr, value_t value);
    line_t data = read_line(addr);
    if (addr[5]) data[511:256] = value;
    else data[255:0] = value;
    image[addr>>6] = data;
  endfunction

  // The engine uses bits Width - 1:0 of an element
  function automatic value_t elem_value(value_t stored);
    if (Width >= 256) return stored;
    return stored & ((value_t'(1) << Width) - 1);
  endfunction

  // PLAN
  // Every burst of a job in the order of the specification's pass split and memory order
  typedef struct {
    logic [63:0] addr;
    int unsigned beats;
    int unsigned pass;
    int unsigned vector;
    int unsigned tile;
    bit          tile_last;  // last burst of its tile on this side
    logic [1:0]  resp;       // injected response
    int          err_beat;   // read beat that carries it
  } burst_t;

  typedef struct {
    int unsigned pass;
    int unsigned vector;
  } tile_t;

  class job_plan;
    bit              bad_desc;
    int unsigned     passes;
    int unsigned     stages[4];
    burst_t          rd[$];
    burst_t          wr[$];
    tile_t           tiles[$];
    bit              rd_range;  // the read side stops at an address past 2^64
    bit              wr_range;
    burst_t          rd_range_burst;
    burst_t          wr_range_burst;
    longint unsigned butterflies;      // BUTTERFLIES of an OK job
    longint unsigned useful;           // V * (N / 2) * k
    longint unsigned rd_beats;
    longint unsigned wr_beats;
    int unsigned     last_write[longint unsigned];  // (pass, vector) to its last write burst
  endclass

  function automatic longint unsigned pass_vector(int unsigned pass, int unsigned vector);
    return (longint'(pass) << 32) | longint'(vector);
  endfunction

  job_plan plans[$];

  function automatic bit descriptor_bad(job_t d);
    return d.log_n == 0 || d.log_n > Cfg.MaxLog || d.num_vectors == 0 || d.src[5:0] != 0 ||
        d.dst[5:0] != 0 || d.scratch[5:0] != 0 || d.stride[5:0] != 0 ||
        d.context_idx >= Cfg.NumContexts;
  endfunction

  // Cut a segment at every 1 KiB boundary. Address arithmetic is kept at 65 bits and more, so
  // a burst past 2^64 is found instead of wrapping.
  function automatic void add_segment(job_plan plan, bit write, logic [127:0] start,
                                      longint unsigned elems, int unsigned pass,
                                      int unsigned vector, int unsigned tile);
    logic [127:0] addr = start;
    logic [127:0] stop = start + 128'(elems * ElemBytes);
    while (addr < stop) begin
      burst_t       b;
      logic [127:0] room = 128'(BurstBoundary) - (addr % 128'(BurstBoundary));
      logic [127:0] chunk = (stop - addr < room) ? stop - addr : room;
      b.addr = addr[63:0];
      b.beats = int'(chunk / LineBytes);
      b.pass = pass;
      b.vector = vector;
      b.tile = tile;
      b.tile_last = 1'b0;
      b.resp = 2'b00;
      b.err_beat = b.beats - 1;
      if (addr + chunk > (128'(1) << 64)) begin
        if (write && !plan.wr_range) begin
          plan.wr_range = 1'b1;
          plan.wr_range_burst = b;
        end
        if (!write && !plan.rd_range) begin
          plan.rd_range = 1'b1;
          plan.rd_range_burst = b;
        end
      end
      if (write && !plan.wr_range) begin
        plan.wr.push_back(b);
        plan.wr_beats += b.beats;
      end
      if (!write && !plan.rd_range) begin
        plan.rd.push_back(b);
        plan.rd_beats += b.beats;
      end
      addr += chunk;
    end
  endfunction

  function automatic logic [127:0] region(logic [63:0] base, job_t d, int unsigned v,
                                          longint unsigned offset);
    return 128'(base) + 128'(v) * 128'(d.stride) + 128'(offset) * ElemBytes;
  endfunction

  function automatic void close_tile(job_plan plan);
    if (plan.wr.size() != 0 && plan.wr[$].tile == plan.tiles.size() - 1) begin
      plan.wr[$].tile_last = 1'b1;
    end
  endfunction

  function automatic job_plan make_plan(job_t d);
    job_plan         plan = new();
    int unsigned     k = d.log_n;
    longint unsigned n = 64'd1 << k;
    plan.bad_desc = descriptor_bad(d);
    plan.rd_beats = 0;
    plan.wr_beats = 0;
    plan.butterflies = 0;
    if (plan.bad_desc) return plan;
    plan.useful = longint'(d.num_vectors) * (n / 2) * k;

    // pass split
    if (k <= TileLog) plan.passes = 1;
    else plan.passes = (k + TileLog - 2) / (TileLog - 1);
    for (int p = 0; p < 4; p++) begin
      plan.stages[p] = (p < plan.passes) ? k / plan.passes + ((p < k % plan.passes) ? 1 : 0) : 0;
    end

    if (plan.passes == 1) begin
      // single pass, up to 2^(T - k) vectors as the columns of one tile
      int unsigned group = 1 << (TileLog - k);
      for (int unsigned v0 = 0; v0 < d.num_vectors; v0 += group) begin
        int unsigned count = (d.num_vectors - v0 < group) ? d.num_vectors - v0 : group;
        int unsigned tile = plan.tiles.size();
        plan.tiles.push_back('{pass: 0, vector: v0});
        for (int unsigned v = v0; v < v0 + count; v++) begin
          add_segment(plan, 1'b0, region(d.src, d, v, 0), n, 0, v, tile);
        end
        for (int unsigned v = v0; v < v0 + count; v++) begin
          add_segment(plan, 1'b1, region(d.dst, d, v, 0), n, 0, v, tile);
        end
        close_tile(plan);
        plan.butterflies += (longint'(1) << $clog2(count)) * (n / 2) * k;
      end
    end else begin
      longint unsigned size[5];  // R_p
      longint unsigned rows[4];  // N_p
      longint unsigned tiles_per_vector = n >> TileLog;
      int unsigned     last = plan.passes - 1;
      size[plan.passes] = 1;
      for (int p = int'(last); p >= 0; p--) begin
        rows[p] = 64'd1 << plan.stages[p];
        size[p] = size[p+1] * rows[p];
      end
      plan.butterflies = plan.useful;

      for (int unsigned p = 0; p < plan.passes; p++) begin
        longint unsigned cols = 64'd1 << (TileLog - plan.stages[p]);  // B
        for (int unsigned v = 0; v < d.num_vectors; v++) begin
          for (longint unsigned t = 0; t < tiles_per_vector; t++) begin
            int unsigned tile = plan.tiles.size();
            plan.tiles.push_back('{pass: p, vector: v});
            if (p < last) begin
              longint unsigned blocks = size[p+1] / cols;  // C
              longint unsigned sub = t / blocks;
              longint unsigned block = t % blocks;
              logic [63:0]     from = (p == 0) ? d.src : d.scratch;
              for (longint unsigned r = 0; r < rows[p]; r++) begin
                longint unsigned offset = sub * size[p] + block * cols + r * size[p+1];
                add_segment(plan, 1'b0, region(from, d, v, offset), cols, p, v, tile);
              end
              for (longint unsigned r = 0; r < rows[p]; r++) begin
                longint unsigned offset = sub * size[p] + block * cols + r * size[p+1];
                add_segment(plan, 1'b1, region(d.scratch, d, v, offset), cols, p, v, tile);
              end
            end else begin
              longint unsigned groups = rows[0] / cols;  // N_0 / B
              longint unsigned q = t % groups;
              longint unsigned rest = t / groups;
              longint unsigned digit_offset = 0;
              longint unsigned spread = n / rows[last];  // M
              for (int unsigned dgt = 1; dgt + 1 < plan.passes; dgt++) begin
                digit_offset += size[dgt+1] * (rest % rows[dgt]);
                rest = rest / rows[dgt];
              end
              for (longint unsigned i = 0; i < cols; i++) begin
                longint unsigned offset = size[1] * (q * cols + i) + digit_offset;
                add_segment(plan, 1'b0, region(d.scratch, d, v, offset), rows[last], p, v, tile);
              end
              for (longint unsigned j = 0; j < rows[last]; j++) begin
                longint unsigned offset = cols * t + spread * j;
                add_segment(plan, 1'b1, region(d.dst, d, v, offset), cols, p, v, tile);
              end
            end
            close_tile(plan);
          end
        end
      end
    end
    if (plan.passes > 1) foreach (plan.wr[i]) plan.last_write[pass_vector(plan.wr[i].pass, plan.wr[i].vector)] = i;
    return plan;
  endfunction

  // ERROR INJECTION
  // A selector picks a burst of a job's plan: burst N (from the end when negative), permille N
  // of the plan, or lastpass N (the Nth burst of the last pass, from its end when negative).
  function automatic int pick_burst(job_plan plan, bit write, string how, int n);
    int size = write ? plan.wr.size() : plan.rd.size();
    int first = 0;
    int count;
    if (size == 0) return -1;
    if (how == "permille") return (longint'(n) * size / 1000 < size) ? int'(longint'(n) * size / 1000) : size - 1;
    if (how == "lastpass") begin
      for (int i = 0; i < size; i++) begin
        int unsigned p = write ? plan.wr[i].pass : plan.rd[i].pass;
        if (p == plan.passes - 1) begin
          first = i;
          break;
        end
      end
    end
    count = size - first;
    if (n < 0) n = count + n;
    if (n < 0 || n >= count) return -1;
    return first + n;
  endfunction

  // CASE FILE
  typedef struct {
    int    job;
    bit    write;
    string how;
    int    n;
    int    beat;  // read beat, -1 for the last
    int    resp;
  } inject_t;

  inject_t     injects[$];
  string       fills[int];

  typedef struct {
    int unsigned status;
    int unsigned resp;
    int unsigned pass;
    int unsigned vector;
    bit          abort_ignored;
  } expect_t;

  expect_t     aims[int];  // record the builder derived, by job

  function automatic void load_case();
    int    fd;
    int    code;
    string word;
    if (!$value$plusargs("test_dir=%s", test_dir)) test_dir = ".";
    fd = $fopen({test_dir, "/case.txt"}, "r");
    if (fd == 0) begin
      ksv_tb_pkg::tb_error({"cannot open ", test_dir, "/case.txt"});
      return;
    end
    forever begin
      code = $fscanf(fd, "%s", word);
      if (code != 1 || word == "end") break;
      case (word)
        "cfg": begin
          string name;
          code = $fscanf(fd, "%s", name);
          if (name != BuildName) ksv_tb_pkg::tb_error({"case.txt is for the ", name, " build, this is the ", BuildName, " build"});
        end
        "seed": code = $fscanf(fd, "%d", case_seed);
        "contexts": begin
          int count;
          code = $fscanf(fd, "%d", count);
          if (count != Cfg.NumContexts) begin
            ksv_tb_pkg::tb_error($sformatf("case.txt is for a build of %0d contexts, this build has %0d", count,
                                           Cfg.NumContexts));
          end
        end
        "flow": code = $fscanf(fd, "%s", flow);
        "knob": begin
          int value;
          code = $fscanf(fd, "%s %d", word, value);
          ksv_tb_pkg::knobs[word] = value;
        end
        "perf": code = $fscanf(fd, "%s %d", perf_name, perf_target_milli);
        "ctx": begin
          int idx;
          code = $fscanf(fd, "%d", idx);
          code = $fscanf(fd, "%h %h %h", contexts[idx].modulus, contexts[idx].ninv, contexts[idx].one);
          context_used[idx] = 1'b1;
        end
        "job": begin
          job_t        d;
          logic [63:0] f[10];
          for (int i = 0; i < 10; i++) code = $fscanf(fd, "%h", f[i]);
          code = $fscanf(fd, "%h %h %h %h %h", d.root, d.pre_mul, d.pre_ratio, d.post_mul, d.post_ratio);
          d.job_id = int'(f[0]);
          d.src = f[1];
          d.dst = f[2];
          d.scratch = f[3];
          d.stride = f[4];
          d.log_n = int'(f[5]);
          d.num_vectors = int'(f[6]);
          d.context_idx = int'(f[7]);
          d.prescale = f[8][0];
          d.postscale = f[9][0];
          jobs.push_back(d);
        end
        "fill": begin
          int    k;
          string mode;
          code = $fscanf(fd, "%d %s", k, mode);
          fills[k] = mode;
        end
        "vec", "out": begin
          int          k;
          int          v;
          int unsigned n;
          value_t      x;
          code = $fscanf(fd, "%d %d", k, v);
          n = 1 << jobs[k].log_n;
          for (int unsigned i = 0; i < n; i++) begin
            code = $fscanf(fd, "%h", x);
            if (word == "vec") write_elem(64'(region(jobs[k].src, jobs[k], v, i)), x);
            else galois_out[k][v].push_back(x);
          end
        end
        "rerr", "werr", "rerrbeat": begin
          inject_t inj;
          inj.beat = -1;
          if (word == "rerrbeat") code = $fscanf(fd, "%d %s %d %d %d", inj.job, inj.how, inj.n, inj.beat, inj.resp);
          else code = $fscanf(fd, "%d %s %d %d", inj.job, inj.how, inj.n, inj.resp);
          inj.write = word == "werr";
          injects.push_back(inj);
        end
        "aim": begin
          int      k;
          expect_t a = '{default: 0};
          code = $fscanf(fd, "%d %d %d %d %d", k, a.status, a.resp, a.pass, a.vector);
          aims[k] = a;
        end
        "roundtrip": begin
          int a;
          int b;
          code = $fscanf(fd, "%d %d", a, b);
          roundtrips.push_back('{a, b});
        end
        default: begin
          ksv_tb_pkg::tb_error({"case.txt: unknown keyword ", word});
          break;
        end
      endcase
    end
    $fclose(fd);

    foreach (jobs[k]) plans.push_back(make_plan(jobs[k]));
    foreach (injects[i]) begin
      inject_t inj = injects[i];
      int      at = pick_burst(plans[inj.job], inj.write, inj.how, inj.n);
      if (at < 0) begin
        ksv_tb_pkg::tb_error($sformatf("case.txt: %s %0d of job %0d selects no burst", inj.how, inj.n, inj.job));
        continue;
      end
      if (inj.write) begin
        plans[inj.job].wr[at].resp = 2'(inj.resp);
      end else begin
        plans[inj.job].rd[at].resp = 2'(inj.resp);
        if (inj.beat >= 0 && inj.beat < plans[inj.job].rd[at].beats) plans[inj.job].rd[at].err_beat = inj.beat;
        else if (inj.beat >= 0) ksv_tb_pkg::tb_error($sformatf("case.txt: beat %0d of a burst of %0d beats", inj.beat, plans[inj.job].rd[at].beats));
      end
      $display("inject: job %0d %s burst %0d (pass %0d vector %0d tile %0d) answers %0d", inj.job,
               inj.write ? string'("write") : string'("read"), at,
               inj.write ? plans[inj.job].wr[at].pass : plans[inj.job].rd[at].pass,
               inj.write ? plans[inj.job].wr[at].vector : plans[inj.job].rd[at].vector,
               inj.write ? plans[inj.job].wr[at].tile : plans[inj.job].rd[at].tile, inj.resp);
    end
  endfunction

  // INPUT FILL
  // Random values below p in the low Width bits, and noise above them in the test build, which
  // the engine must ignore.
  function automatic value_t random_below(value_t p);
    product_t x = 0;
    for (int w = 0; w < 12; w++) x = (x << 32) | product_t'($urandom());
    return value_t'(x % product_t'(p));
  endfunction

  function automatic value_t noise_above();
    value_t x = 0;
    if (Width >= 256) return '0;
    for (int w = 0; w < 8; w++) x = (x << 32) | value_t'($urandom());
    return x & ~((value_t'(1) << Width) - 1);
  endfunction

  function automatic void fill_inputs();
    foreach (fills[k]) begin
      job_t            d = jobs[k];
      value_t          p = contexts[d.context_idx].modulus;
      longint unsigned n = 64'd1 << d.log_n;
      string           mode = fills[k];
      for (int unsigned v = 0; v < d.num_vectors; v++) begin
        for (longint unsigned i = 0; i < n; i++) begin
          value_t x;
          case (mode)
            "zero": x = 0;
            "pmax": x = p - 1;
            "mixed": begin
              int unsigned pick = $urandom_range(3);
              x = pick == 0 ? 0 : pick == 1 ? p - 1 : random_below(p);
            end
            default: x = random_below(p);
          endcase
          write_elem(64'(region(d.src, d, v, i)), x | noise_above());
        end
      end
    end
    foreach (jobs[k]) begin
      // noise on the elements the builder wrote
      if (!fills.exists(k) && Width < 256) begin
        for (int unsigned v = 0; v < jobs[k].num_vectors && galois_out.exists(k); v++) begin
          for (longint unsigned i = 0; i < (64'd1 << jobs[k].log_n); i++) begin
            logic [63:0] addr = 64'(region(jobs[k].src, jobs[k], v, i));
            write_elem(addr, elem_value(read_elem(addr)) | noise_above());
          end
        end
      end
    end
  endfunction

  // RUNS
  // One run is one push of a job. The memory model follows the plan of the running one.
  typedef struct {
    longint unsigned cycle;
    int unsigned     pass;
    int unsigned     vector;
    int unsigned     kind;  // 0 read error, 1 write error, 2 abort
    logic [1:0]      resp;
  } event_t;

  class run_t;
    int              job;
    job_plan         plan;
    int unsigned     rd_next;
    int unsigned     wr_next;
    bit              started;
    bit              ended;
    longint unsigned push_cycle;
    bit              idle_push;     // pushed to an idle enabled engine with an empty queue
    longint unsigned start_cycle;   // start of an idle push, start_delay cycles after its setup
    longint unsigned first_ar_cycle;
    longint unsigned last_b_cycle;
    bit              irq_seen;
    longint unsigned irq_cycle;
    int unsigned     rd_flight;
    int unsigned     wr_flight;
    longint unsigned r_beats;
    longint unsigned w_beats;
    longint unsigned stalls;
    longint unsigned aw_done[int];  // tile to the cycle of its last AW handshake
    longint unsigned last_aw_cycle;
    bit              all_aw;        // every planned AW has had its handshake
    event_t          events[$];
    bit              abort_set;
    longint unsigned abort_cycle;
    bit              ending;
    longint unsigned end_cycle;     // first port event that ends the run
    value_t          inputs[];      // source at the first read, vector after vector

    function new(int k);
      job = k;
      plan = plans[k];
    endfunction
  endclass

  run_t runs[$];
  int   cur_run;

  function automatic void note_end(run_t r, longint unsigned cycle);
    if (!r.ending || cycle < r.end_cycle) begin
      r.ending = 1'b1;
      r.end_cycle = cycle;
    end
  endfunction

  // Source of every vector when the job starts, which the model transforms later
  function automatic void snapshot(run_t r);
    job_t            d = jobs[r.job];
    longint unsigned n = 64'd1 << d.log_n;
    r.inputs = new[d.num_vectors * n];
    for (int unsigned v = 0; v < d.num_vectors; v++) begin
      for (longint unsigned i = 0; i < n; i++) begin
        r.inputs[v*n+i] = elem_value(read_elem(64'(region(d.src, d, v, i))));
      end
    end
  endfunction

  // EXPECTED RECORD
  // Address events follow the read error, write error and abort kinds of the ports. In one
  // cycle a read ranks before a write before an abort, and on one side a response error ranks
  // before an address error.
  localparam int unsigned KindReadRange = 3;
  localparam int unsigned KindWriteRange = 4;

  function automatic int unsigned event_side(int unsigned kind);
    return kind >= KindReadRange ? kind - KindReadRange : kind;
  endfunction

  function automatic bit event_before(event_t a, event_t b);
    if (a.cycle != b.cycle) return a.cycle < b.cycle;
    if (a.pass != b.pass) return a.pass < b.pass;
    if (a.vector != b.vector) return a.vector < b.vector;
    if (event_side(a.kind) != event_side(b.kind)) return event_side(a.kind) < event_side(b.kind);
    return a.kind < b.kind;
  endfunction

  // ADDRESS EVENTS
  // A burst past 2^64 is never raised, so the cycle of its event is not seen at the ports. It is
  // ranked by what the memory order rules out, by whether the engine raised every burst that
  // must come before it, and by the earliest cycle it can have. When these leave the order open
  // the record cannot be predicted, and the case is reported instead of guessed.

  // The first read of (pass + 1, vector) waits for every response of (pass, vector), and every
  // later read is raised after it
  function automatic bit behind_barrier(int unsigned pass, int unsigned vector, burst_t b);
    return b.pass > pass + 1 || (b.pass == pass + 1 && b.vector >= vector);
  endfunction

  function automatic int unsigned reads_through(job_plan plan, int unsigned tile);
    int unsigned count = 0;
    foreach (plan.rd[i]) if (plan.rd[i].tile <= tile) count++;
    return count;
  endfunction

  function automatic int unsigned last_tile(job_plan plan, int unsigned pass, int unsigned vector);
    int unsigned found = 0;
    foreach (plan.tiles[t]) if (plan.tiles[t].pass == pass && plan.tiles[t].vector <= vector) found = t;
    return found;
  endfunction

  // A read past 2^64 behind the barrier of the write past 2^64 is never raised
  function automatic bit read_range_blocked(job_plan plan);
    return plan.wr_range && behind_barrier(plan.wr_range_burst.pass, plan.wr_range_burst.vector, plan.rd_range_burst);
  endfunction

  // The write past 2^64 needs its tile loaded, which a read past 2^64 in that tile or an earlier
  // one prevents
  function automatic bit write_range_blocked(job_plan plan);
    return plan.rd_range && plan.rd_range_burst.tile <= plan.wr_range_burst.tile;
  endfunction

  function automatic bit range_reached(run_t r, bit write);
    job_plan plan = r.plan;
    if (!write) begin
      burst_t      b = plan.rd_range_burst;
      int unsigned barrier = 0;
      if (!plan.rd_range || read_range_blocked(plan) || r.rd_next != plan.rd.size()) return 1'b0;
      if (b.pass == 0) return 1'b1;
      if (plan.rd.size() != 0 && plan.rd[$].pass == b.pass && plan.rd[$].vector == b.vector) return 1'b1;
      foreach (plan.wr[i]) if (plan.wr[i].pass + 1 == b.pass && plan.wr[i].vector == b.vector) barrier = i + 1;
      return r.wr_next >= barrier;
    end
    if (!plan.wr_range || write_range_blocked(plan)) return 1'b0;
    if (plan.wr.size() != 0 && !r.all_aw) return 1'b0;
    return r.rd_next >= reads_through(plan, plan.wr_range_burst.tile);
  endfunction

  // The event at the earliest cycle it can have. ARs are raised one at a time, and an AW waits
  // for the AW ahead of it.
  function automatic event_t range_event(run_t r, bit write);
    event_t      e;
    burst_t      b = write ? r.plan.wr_range_burst : r.plan.rd_range_burst;
    int unsigned ahead = write ? reads_through(r.plan, b.tile) : r.plan.rd.size();
    e.pass = b.pass;
    e.vector = b.vector;
    e.kind = write ? KindWriteRange : KindReadRange;
    e.resp = 2'b00;
    e.cycle = ahead == 0 ? 0 : r.first_ar_cycle + ahead;
    if (write && r.plan.wr.size() != 0 && r.last_aw_cycle + 1 > e.cycle) e.cycle = r.last_aw_cycle + 1;
    return e;
  endfunction

  // A port event that the address event must follow whatever the timing
  function automatic bit port_event_first(job_plan plan, event_t x, event_t range_ev);
    burst_t b = range_ev.kind == KindWriteRange ? plan.wr_range_burst : plan.rd_range_burst;
    if (x.kind == 1 && behind_barrier(x.pass, x.vector, b)) return 1'b1;
    return x.kind == 0 && range_ev.kind == KindWriteRange && last_tile(plan, x.pass, x.vector) <= b.tile;
  endfunction

  function automatic string status_name(int unsigned code);
    ntt_status_e s = ntt_status_e'(code);
    return s.name();
  endfunction

  function automatic void check_aim(run_t r, expect_t e);
    expect_t a;
    if (!aims.exists(r.job)) return;
    a = aims[r.job];
    if (a.status != e.status || a.resp != e.resp || a.pass != e.pass || a.vector != e.vector) begin
      ksv_tb_pkg::tb_error($sformatf("job %0d: the testbench expects %s resp %0d pass %0d vector %0d, the case was built for %s resp %0d pass %0d vector %0d",
                                     jobs[r.job].job_id, status_name(e.status), e.resp, e.pass, e.vector,
                                     status_name(a.status), a.resp, a.pass, a.vector));
    end
  endfunction

  function automatic expect_t expect_record(run_t r);
    expect_t e = '{default: 0};
    event_t  first;
    event_t  ranges[$];
    bit      have = 1'b0;
    string   what = $sformatf("job %0d", jobs[r.job].job_id);
    if (r.plan.bad_desc) begin
      e.status = NttStatusBadDescriptor;
      check_aim(r, e);
      return e;
    end
    foreach (r.events[i]) begin
      if (!have || event_before(r.events[i], first)) first = r.events[i];
      have = 1'b1;
    end

    // An abort counts when the last AW handshake was not before the abort cycle
    if (r.abort_set) begin
      event_t a;
      bit     stored_all = 1'b1;
      a.cycle = r.abort_cycle;
      a.kind = 2;
      a.resp = 0;
      foreach (r.plan.tiles[t]) begin
        if (!r.aw_done.exists(t) || r.aw_done[t] >= r.abort_cycle) begin
          a.pass = r.plan.tiles[t].pass;
          a.vector = r.plan.tiles[t].vector;
          stored_all = 1'b0;
          break;
        end
      end
      if (stored_all) begin
        e.abort_ignored = 1'b1;
      end else if (!have || event_before(a, first)) begin
        first = a;
        have = 1'b1;
      end
    end

    // An address event that was not reached did not take place
    for (int side = 0; side < 2; side++) begin
      if (range_reached(r, side[0])) ranges.push_back(range_event(r, side[0]));
    end
    if (ranges.size() == 2) begin
      ksv_tb_pkg::tb_error({what, ": the engine reached the read and the write past 2^64, so the order of the two events is not known"});
      if (event_before(ranges[1], ranges[0])) begin
        event_t swap = ranges[0];
        ranges[0] = ranges[1];
        ranges[1] = swap;
      end
    end
    if (ranges.size() != 0) begin
      if (!have) begin
        first = ranges[0];
        have = 1'b1;
      end else if (!event_before(first, ranges[0]) && !port_event_first(r.plan, first, ranges[0])) begin
        ksv_tb_pkg::tb_error($sformatf("%s: a port event in cycle %0d and an address event from cycle %0d on, so their order is not known",
                                       what, first.cycle, ranges[0].cycle));
      end
    end else if (!have && (r.plan.rd_range || r.plan.wr_range)) begin
      ksv_tb_pkg::tb_error({what, ": the record came with no event, and no burst past 2^64 was reached"});
      first = range_event(r, !r.plan.rd_range || read_range_blocked(r.plan));
      have = 1'b1;
    end

    if (have) begin
      case (first.kind)
        0: e.status = NttStatusReadError;
        1: e.status = NttStatusWriteError;
        2: e.status = NttStatusAborted;
        default: e.status = NttStatusAddressRange;
      endcase
      e.resp = first.kind == 0 || first.kind == 1 ? first.resp : 0;
      e.pass = first.pass;
      e.vector = first.vector;
    end
    check_aim(r, e);
    return e;
  endfunction

  // MODEL RESULTS
  function automatic value_array_t model_vector(run_t r, int unsigned v);
    job_t            d = jobs[r.job];
    ksv_ntt_model    m = new(contexts[d.context_idx].modulus, Width);
    longint unsigned n = 64'd1 << d.log_n;
    value_array_t    x = new[n];
    for (longint unsigned i = 0; i < n; i++) x[i] = r.inputs[v*n+i];
    return m.transform(x, d.root, d.prescale, d.pre_mul, d.pre_ratio, d.postscale, d.post_mul,
                       d.post_ratio);
  endfunction

  // Model against the builder's galois results, and the radix-2 path against the formula,
  // before the design is involved
  function automatic void cross_check_model();
    int unsigned errors_at_start = ksv_tb_pkg::errors;
    int unsigned checked = 0;
    foreach (galois_out[k]) begin
      job_t            d = jobs[k];
      ksv_ntt_model    m = new(contexts[d.context_idx].modulus, Width);
      longint unsigned n = 64'd1 << d.log_n;
      foreach (galois_out[k][v]) begin
        value_array_t x = new[n];
        value_array_t direct;
        value_array_t fast;
        for (longint unsigned i = 0; i < n; i++) x[i] = elem_value(read_elem(64'(region(d.src, d, v, i))));
        direct = m.transform(x, d.root, d.prescale, d.pre_mul, d.pre_ratio, d.postscale, d.post_mul,
                             d.post_ratio, 1'b1, 1'b0);
        fast = m.transform(x, d.root, d.prescale, d.pre_mul, d.pre_ratio, d.postscale, d.post_mul,
                           d.post_ratio, 1'b0, 1'b1);
        for (longint unsigned j = 0; j < n; j++) begin
          if (direct[j] != galois_out[k][v][j] || fast[j] != galois_out[k][v][j]) begin
            ksv_tb_pkg::tb_error($sformatf("model/galois job %0d vector %0d X[%0d]: formula %0h, radix-2 %0h, galois %0h",
                                           k, v, j, direct[j], fast[j], galois_out[k][v][j]));
            break;
          end
        end
        checked++;
      end
    end
    if (checked != 0 && ksv_tb_pkg::errors == errors_at_start) begin
      $display("model matches galois on %0d vectors, by the formula and by radix-2", checked);
    end
  endfunction

  // Every planned burst lies below 2^64, inside the region of its vector that its pass may touch
  function automatic void check_plan_regions();
    foreach (plans[k]) begin
      job_t         d = jobs[k];
      logic [127:0] bytes = 128'((64'd1 << d.log_n) * ElemBytes);
      for (int side = 0; side < 2; side++) begin
        int size = side ? plans[k].wr.size() : plans[k].rd.size();
        for (int i = 0; i < size; i++) begin
          burst_t       b = side ? plans[k].wr[i] : plans[k].rd[i];
          logic [63:0]  from;
          logic [127:0] base;
          logic [127:0] stop = 128'(b.addr) + 128'(b.beats * LineBytes);
          if (side == 0) from = (b.pass == 0) ? d.src : d.scratch;
          else from = (b.pass == plans[k].passes - 1) ? d.dst : d.scratch;
          base = region(from, d, b.vector, 0);
          if (128'(b.addr) < base || stop > base + bytes || stop > (128'(1) << 64) || b.beats == 0 ||
              b.beats > BurstMaxBeats) begin
            ksv_tb_pkg::tb_error($sformatf("plan of job %0d: %s burst %0d at %0h of %0d beats outside its region at %0h",
                                           k, side ? string'("write") : string'("read"), i, b.addr, b.beats, base));
            break;
          end
        end
      end
    end
  endfunction

endpackage
