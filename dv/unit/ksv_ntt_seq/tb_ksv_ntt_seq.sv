// Unit testbench of ksv_ntt_seq with behavioural stand-ins of the other NTT units.
module tb_ksv_ntt_seq;
  import ksv_ntt_pkg::*;

  function automatic ksv_ntt_cfg_t tb_cfg();
    ksv_ntt_cfg_t cfg;
`ifdef TB_SHIPPED
    cfg = KsvNttCfg;
`else
    cfg = KsvNttTestCfg;
`endif
`ifdef TB_ONE_LANE
    cfg.NumLanes = 1;
`endif
    return cfg;
  endfunction

  localparam ksv_ntt_cfg_t Cfg = tb_cfg();
  localparam int TileLog = int'(Cfg.TileLog);
  localparam int MaxLog = int'(Cfg.MaxLog);
  localparam longint WatchdogCycles = 4000000;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  ksv_ntt_job_t                         job;
  logic                                 job_valid;
  logic                                 job_ready;
  logic                                 abort;
  ksv_ntt_record_t                      record;
  logic                                 record_valid;
  logic                                 busy;
  ksv_ntt_job_t                         job_out;
  ksv_ntt_plan_t                        plan;
  logic                                 job_start;
  buf_phase_e          [NumBuffers-1:0] buf_phase;
  shape_t              [NumBuffers-1:0] buf_log_cols;
  ksv_ntt_xfer_cmd_t                    ld_cmd;
  logic                                 ld_cmd_valid;
  logic                                 ld_cmd_ready;
  logic                                 ld_done;
  buf_idx_t                             ld_done_buffer;
  ksv_ntt_event_t                       ld_event;
  logic                                 ld_idle;
  ksv_ntt_bfly_cmd_t                    bf_cmd;
  logic                                 bf_cmd_valid;
  logic                                 bf_cmd_ready;
  logic                                 bf_done;
  buf_idx_t                             bf_done_buffer;
  logic                                 bf_idle;
  ksv_ntt_xfer_cmd_t                    st_cmd;
  logic                                 st_cmd_valid;
  logic                                 st_cmd_ready;
  logic                                 st_read_done;
  buf_idx_t                             st_read_done_buffer;
  logic                                 st_aw_done;
  logic                                 st_acked;
  ksv_ntt_event_t                       st_event;
  logic                                 st_idle;
  ksv_ntt_factor_cmd_t                  tw_ld_cmd;
  logic                                 tw_ld_cmd_valid;
  logic                                 tw_ld_cmd_ready;
  ksv_ntt_factor_cmd_t                  tw_st_cmd;
  logic                                 tw_st_cmd_valid;
  logic                                 tw_st_cmd_ready;
  logic                                 tw_table_ready;
  logic                                 tw_idle;
  logic                                 sc_idle;
  logic                                 abandon;
  logic                                 tile_wait;

  ksv_ntt_seq #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .job_i                (job),
      .job_valid_i          (job_valid),
      .job_ready_o          (job_ready),
      .abort_i              (abort),
      .record_o             (record),
      .record_valid_o       (record_valid),
      .busy_o               (busy),
      .job_o                (job_out),
      .plan_o               (plan),
      .job_start_o          (job_start),
      .buf_phase_o          (buf_phase),
      .buf_log_cols_o       (buf_log_cols),
      .ld_cmd_o             (ld_cmd),
      .ld_cmd_valid_o       (ld_cmd_valid),
      .ld_cmd_ready_i       (ld_cmd_ready),
      .ld_done_i            (ld_done),
      .ld_done_buffer_i     (ld_done_buffer),
      .ld_event_i           (ld_event),
      .ld_idle_i            (ld_idle),
      .bf_cmd_o             (bf_cmd),
      .bf_cmd_valid_o       (bf_cmd_valid),
      .bf_cmd_ready_i       (bf_cmd_ready),
      .bf_done_i            (bf_done),
      .bf_done_buffer_i     (bf_done_buffer),
      .bf_idle_i            (bf_idle),
      .st_cmd_o             (st_cmd),
      .st_cmd_valid_o       (st_cmd_valid),
      .st_cmd_ready_i       (st_cmd_ready),
      .st_read_done_i       (st_read_done),
      .st_read_done_buffer_i(st_read_done_buffer),
      .st_aw_done_i         (st_aw_done),
      .st_acked_i           (st_acked),
      .st_event_i           (st_event),
      .st_idle_i            (st_idle),
      .tw_ld_cmd_o          (tw_ld_cmd),
      .tw_ld_cmd_valid_o    (tw_ld_cmd_valid),
      .tw_ld_cmd_ready_i    (tw_ld_cmd_ready),
      .tw_st_cmd_o          (tw_st_cmd),
      .tw_st_cmd_valid_o    (tw_st_cmd_valid),
      .tw_st_cmd_ready_i    (tw_st_cmd_ready),
      .tw_table_ready_i     (tw_table_ready),
      .tw_idle_i            (tw_idle),
      .sc_idle_i            (sc_idle),
      .abandon_o            (abandon),
      .perf_tile_wait_o     (tile_wait)
  );

  // CHECKING
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint      cyc = 0;

  function automatic void expect_true(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) begin
        $display("ERROR @%0d: %s", cyc, what);
      end
    end
  endfunction

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  // PASS SPLIT OF THE SPECIFICATION
  // The split tables of the interface specification, typed in
  typedef int split_t[$];

  function automatic split_t spec_split(int k);
    split_t m;
    if (k <= TileLog) begin
      m.push_back(k);
      return m;
    end
    if (TileLog == 6) begin
      case (k)
        7: m = '{4, 3};
        8: m = '{4, 4};
        9: m = '{5, 4};
        10: m = '{5, 5};
        11: m = '{4, 4, 3};
        12: m = '{4, 4, 4};
        13: m = '{5, 4, 4};
        14: m = '{5, 5, 4};
        15: m = '{5, 5, 5};
        16: m = '{4, 4, 4, 4};
        default: $fatal(1, "no split for k = %0d", k);
      endcase
    end else begin
      case (k)
        13: m = '{7, 6};
        14: m = '{7, 7};
        15: m = '{8, 7};
        16: m = '{8, 8};
        17: m = '{9, 8};
        18: m = '{9, 9};
        19: m = '{10, 9};
        20: m = '{10, 10};
        21: m = '{11, 10};
        22: m = '{11, 11};
        23: m = '{8, 8, 7};
        24: m = '{8, 8, 8};
        25: m = '{9, 8, 8};
        26: m = '{9, 9, 8};
        27: m = '{9, 9, 9};
        28: m = '{10, 9, 9};
        29: m = '{10, 10, 9};
        30: m = '{10, 10, 10};
        31: m = '{11, 10, 10};
        32: m = '{11, 11, 10};
        default: $fatal(1, "no split for k = %0d", k);
      endcase
    end
    return m;
  endfunction

  // EXPECTED TILES
  typedef struct {
    ksv_ntt_xfer_cmd_t   ld;
    ksv_ntt_xfer_cmd_t   st;
    ksv_ntt_bfly_cmd_t   bf;
    bit                  ld_fac_on;
    ksv_ntt_factor_cmd_t ld_fac;
    bit                  st_fac_on;
    ksv_ntt_factor_cmd_t st_fac;
    int                  pass;
    int                  vector;
    int                  need_acks;  // acks that must precede the load, -1 for none
  } tile_t;

  tile_t exp_tiles[$];
  int    exp_ld_fac[$];  // tile of each load-side factor command
  int    exp_st_fac[$];

  function automatic void region_addr(addr_t base, longint vector, addr_t stride, longint offset,
                                      output addr_t addr, output logic carry);
    logic [127:0] sum;
    sum   = 128'(base) + 128'(vector) * 128'(stride) + 128'(offset) * 128'(ElemBytes);
    addr  = sum[63:0];
    carry = (sum[127:64] != '0);
  endfunction

  function automatic ksv_ntt_xfer_cmd_t xfer(
      int index, int pass, int vector, bit per_vector, addr_t addr, logic carry, addr_t stride,
      longint segs, int seg_log, bit column, int rows, int cols, bit factor, bit last);
    ksv_ntt_xfer_cmd_t c;
    c               = '0;
    c.buffer        = buf_idx_t'(index % NumBuffers);
    c.pass          = pass_t'(pass);
    c.vector        = vector_t'(vector);
    c.per_vector    = per_vector;
    c.seg_addr      = addr;
    c.addr_carry    = carry;
    c.seg_stride    = stride;
    c.num_segs      = count_t'(segs);
    c.seg_log       = shape_t'(seg_log);
    c.column_layout = column;
    c.log_rows      = shape_t'(rows);
    c.log_cols      = shape_t'(cols);
    c.factor        = factor;
    c.last_tile     = last;
    return c;
  endfunction

  function automatic ksv_ntt_factor_cmd_t factor_cmd(factor_kind_e kind, int pass, longint rows,
                                                     int col_log, bit restart);
    ksv_ntt_factor_cmd_t f;
    f          = '0;
    f.kind     = kind;
    f.pass     = pass_t'(pass);
    f.num_rows = count_t'(rows);
    f.col_log  = shape_t'(col_log);
    f.restart  = restart;
    return f;
  endfunction

  // Builds every tile of a job from the tables of the specification
  function automatic void build_tiles(ksv_ntt_desc_t d);
    int     k;
    int     vectors;
    int     passes;
    split_t m;
    longint r       [5];
    longint n;
    longint tiles;
    int     index;
    int     last_of [int];
    tile_t  tile;
    addr_t  addr;
    logic   carry;
    exp_tiles.delete();
    exp_ld_fac.delete();
    exp_st_fac.delete();
    k         = int'(d.log_n);
    vectors   = int'(d.num_vectors);
    m         = spec_split(k);
    passes    = m.size();
    n         = longint'(1) << k;
    r[passes] = 1;
    for (int p = passes - 1; p >= 0; p--) begin
      r[p] = r[p+1] << m[p];
    end
    index = 0;

    if (passes == 1) begin
      // Single pass: tile t holds vectors t * 2^(T - k) and on
      longint group_max = longint'(1) << (TileLog - k);
      for (longint v0 = 0; v0 < vectors; v0 += group_max) begin
        longint group = (vectors - v0 < group_max) ? vectors - v0 : group_max;
        int     cols = $clog2(group);
        bit     last = (v0 + group_max >= vectors);
        tile = blank_tile();
        tile.pass = 0;
        tile.vector = int'(v0);
        tile.need_acks = -1;
        region_addr(d.src_base, v0, d.stride, 0, addr, carry);
        tile.ld = xfer(
            index,
            0,
            int'(v0),
            1'b1,
            addr,
            carry,
            d.stride,
            group,
            k,
            1'b1,
            k,
            cols,
            d.prescale_en,
            last
        );
        region_addr(d.dst_base, v0, d.stride, 0, addr, carry);
        tile.st = xfer(
            index,
            0,
            int'(v0),
            1'b1,
            addr,
            carry,
            d.stride,
            group,
            k,
            1'b1,
            k,
            cols,
            d.postscale_en,
            last
        );
        tile.bf.buffer = buf_idx_t'(index % NumBuffers);
        tile.bf.log_rows = shape_t'(k);
        tile.bf.log_cols = shape_t'(cols);
        tile.bf.tw_shift = '0;
        tile.ld_fac_on = d.prescale_en;
        tile.ld_fac = factor_cmd(FactorPre, 0, group, k, 1'b1);
        tile.st_fac_on = d.postscale_en;
        tile.st_fac = factor_cmd(FactorPost, 0, group, k, 1'b1);
        exp_tiles.push_back(tile);
        index++;
      end
    end else begin
      tiles = n >> TileLog;
      for (int p = 0; p < passes; p++) begin
        int cols = TileLog - m[p];
        longint b_cols = longint'(1) << cols;
        bit last_pass = (p == passes - 1);
        for (int v = 0; v < vectors; v++) begin
          for (longint t = 0; t < tiles; t++) begin
            bit last = last_pass && (v == vectors - 1) && (t == tiles - 1);
            tile = blank_tile();
            tile.pass = p;
            tile.vector = v;
            tile.need_acks = (p > 0 && t == 0) ? last_of[(p-1)*65536+v] + 1 : -1;
            tile.bf.buffer = buf_idx_t'(index % NumBuffers);
            tile.bf.log_rows = shape_t'(m[p]);
            tile.bf.log_cols = shape_t'(cols);
            tile.bf.tw_shift = shape_t'(m[0] - m[p]);
            if (!last_pass) begin
              // Column pass
              longint c_blocks = r[p+1] / b_cols;
              longint s = t / c_blocks;
              longint b = t % c_blocks;
              longint offset = s * r[p] + b * b_cols;
              region_addr(p == 0 ? d.src_base : d.scratch_base, v, d.stride, offset, addr, carry);
              tile.ld = xfer(
                  index,
                  p,
                  v,
                  1'b0,
                  addr,
                  carry,
                  addr_t'(r[p+1] * ElemBytes),
                  longint'(1) << m[p],
                  cols,
                  1'b0,
                  m[p],
                  cols,
                  (p == 0) && d.prescale_en,
                  last
              );
              region_addr(d.scratch_base, v, d.stride, offset, addr, carry);
              tile.st = xfer(
                  index,
                  p,
                  v,
                  1'b0,
                  addr,
                  carry,
                  addr_t'(r[p+1] * ElemBytes),
                  longint'(1) << m[p],
                  cols,
                  1'b0,
                  m[p],
                  cols,
                  1'b1,
                  last
              );
              tile.ld_fac_on = (p == 0) && d.prescale_en;
              tile.ld_fac = factor_cmd(FactorPre, p, longint'(1) << m[p], cols, t == 0);
              tile.st_fac_on = 1'b1;
              tile.st_fac = factor_cmd(FactorInter, p, longint'(1) << m[p], cols, b == 0);
            end else begin
              // Last pass: t = q + (N_0 / B) * (k_1 + N_1 * k_2 + ...)
              longint q_count = (longint'(1) << m[0]) / b_cols;
              longint q = t % q_count;
              longint rest = t / q_count;
              longint offset = r[1] * q * b_cols;
              for (int j = 1; j <= passes - 2; j++) begin
                longint digit = rest % (longint'(1) << m[j]);
                rest = rest / (longint'(1) << m[j]);
                offset += r[j+1] * digit;
              end
              region_addr(d.scratch_base, v, d.stride, offset, addr, carry);
              tile.ld = xfer(
                  index,
                  p,
                  v,
                  1'b0,
                  addr,
                  carry,
                  addr_t'(r[1] * ElemBytes),
                  b_cols,
                  m[p],
                  1'b1,
                  m[p],
                  cols,
                  1'b0,
                  last
              );
              region_addr(d.dst_base, v, d.stride, b_cols * t, addr, carry);
              tile.st = xfer(
                  index,
                  p,
                  v,
                  1'b0,
                  addr,
                  carry,
                  addr_t'((n >> m[p]) * ElemBytes),
                  longint'(1) << m[p],
                  cols,
                  1'b0,
                  m[p],
                  cols,
                  d.postscale_en,
                  last
              );
              tile.ld_fac_on = 1'b0;
              tile.st_fac_on = d.postscale_en;
              tile.st_fac = factor_cmd(FactorPost, p, longint'(1) << m[p], cols, t == 0);
            end
            exp_tiles.push_back(tile);
            last_of[p*65536+v] = index;
            index++;
          end
        end
      end
    end
    for (int i = 0; i < exp_tiles.size(); i++) begin
      if (exp_tiles[i].ld_fac_on) exp_ld_fac.push_back(i);
      if (exp_tiles[i].st_fac_on) exp_st_fac.push_back(i);
    end
  endfunction

  // JOBS AND EVENTS
  typedef enum int {
    EvRead,
    EvWrite,
    EvAbort
  } ev_kind_e;

  // An event, at a cycle counted from the job's handshake or from the last tile's st_aw_done
  // or st_acked pulse
  typedef struct {
    ev_kind_e    kind;
    longint      at;            // event cycle, cycles after the job's handshake
    bit          at_last_aw;    // at is relative to the last tile's st_aw_done pulse
    bit          at_last_ack;   // at is relative to the last tile's st_acked pulse
    bit          rel_stored;    // pass and vector from the first tile not stored
    int          vector_delta;
    int          pass;
    int          vector;
    ntt_status_e code;
    logic [1:0]  resp;
  } ev_t;

  // want_status, when set, is the outcome that the case was written for
  typedef struct {
    ksv_ntt_desc_t desc;
    ev_t           events[$];
    bit            check_status;
    ntt_status_e   want_status;
  } job_entry_t;

  job_entry_t      pending                                                      [         $];

  // Delay ranges of the stand-ins
  int unsigned     ready_pct = 70;
  int unsigned     work_min = 2;
  int unsigned     work_max = 12;
  int unsigned     table_max = 40;
  int unsigned     ack_extra = 0;  // added to every write response
  int unsigned     in_flight = NumBuffers;  // commands a stand-in holds at most
  bit              verbose = 1'b0;

  // CYCLE MODEL STATE
  bit              active;
  job_entry_t      cur;
  bit              cur_bad;
  longint          start_cycle;
  longint          record_cycle;
  bit              start_seen;
  longint          start_pulse_cycle;
  int              n_tiles;
  // Commands taken and outputs given, per stand-in
  int              ld_idx;
  int              bf_idx;
  int              st_idx;
  int              twl_idx;
  int              tws_idx;
  int              ld_done_n;
  int              bf_done_n;
  int              rd_done_n;
  int              aw_n;
  int              ack_n;
  longint          aw_cycle                                                     [         $];
  longint          last_ack_cycle;
  bit              ev_taken;
  longint          ev_arrival;
  ksv_ntt_record_t ev_record;
  longint          last_aw_time;
  longint          last_ack_time;
  bit              prev_ld_pend;
  bit              prev_bf_pend;
  bit              prev_st_pend;
  buf_phase_e      model_phase                                                  [NumBuffers];
  int              model_tile                                                   [NumBuffers];
  bit              idle_last;  // every stand-in idle one cycle ago
  bit              idle_before;  // and two cycles ago
  bit              abandon_seen;
  longint          drain_at;
  longint          table_at;
  int              records;
  int              carries;  // commands seen with addr_carry
  int              jobs_done;
  int              lanes_busy;
  // Events of the job not yet driven
  ev_t             sched_ev                                                     [         $];

  typedef struct {
    int     tile;
    longint t;
  } work_t;

  work_t ld_q[$];
  work_t bf_q[$];
  work_t rd_q[$];
  work_t aw_q[$];
  work_t ack_q[$];
  int    tw_open;
  longint sc_busy_until;

  function automatic longint later(longint earliest, work_t q[$]);
    longint t = earliest;
    if (q.size() > 0 && q[$].t >= t) t = q[$].t + 1;
    return t;
  endfunction

  function automatic longint work_time();
    return cyc + longint'($urandom_range(work_max, work_min));
  endfunction

  function automatic bit all_idle_now();
    return ld_idle && bf_idle && st_idle && tw_idle && sc_idle;
  endfunction

  function automatic string fmt_xfer(ksv_ntt_xfer_cmd_t c);
    return $sformatf(
        "buf %0d pass %0d vec %0d pv %0d addr %h carry %0d stride %h segs %0d seglog %0d col %0d rows %0d cols %0d fac %0d last %0d",
        c.buffer,
        c.pass,
        c.vector,
        c.per_vector,
        c.seg_addr,
        c.addr_carry,
        c.seg_stride,
        c.num_segs,
        c.seg_log,
        c.column_layout,
        c.log_rows,
        c.log_cols,
        c.factor,
        c.last_tile
    );
  endfunction

  function automatic string fmt_fac(ksv_ntt_factor_cmd_t f);
    return $sformatf(
        "kind %0d pass %0d rows %0d col_log %0d restart %0d",
        f.kind,
        f.pass,
        f.num_rows,
        f.col_log,
        f.restart
    );
  endfunction

  function automatic void reset_model();
    active = 1'b0;
    ld_q.delete();
    bf_q.delete();
    rd_q.delete();
    aw_q.delete();
    ack_q.delete();
    aw_cycle.delete();
    sched_ev.delete();
    tw_open = 0;
    lanes_busy = 0;
    abandon_seen = 1'b0;
    ev_taken = 1'b0;
    prev_ld_pend = 1'b0;
    prev_bf_pend = 1'b0;
    prev_st_pend = 1'b0;
    for (int b = 0; b < NumBuffers; b++) begin
      model_phase[b] = BufFree;
      model_tile[b]  = -1;
    end
  endfunction

  function automatic bit bad_descriptor(ksv_ntt_desc_t d);
    return (d.log_n == 0) || (int'(d.log_n) > MaxLog) || (d.num_vectors == 0)
        || (d.src_base[5:0] != 0) || (d.dst_base[5:0] != 0) || (d.scratch_base[5:0] != 0)
        || (d.stride[5:0] != 0) || (int'(d.context_idx) >= int'(Cfg.NumContexts));
  endfunction

  // Handshake of a job, cycle c
  function automatic void activate(longint c);
    cur = pending.pop_front();
    job_serial++;
    cur_bad = bad_descriptor(cur.desc);
    start_cycle = c;
    start_seen = 1'b0;
    active = 1'b1;
    ld_idx = 0;
    bf_idx = 0;
    st_idx = 0;
    twl_idx = 0;
    tws_idx = 0;
    ld_done_n = 0;
    bf_done_n = 0;
    rd_done_n = 0;
    aw_n = 0;
    ack_n = 0;
    aw_cycle.delete();
    last_ack_cycle = -1;
    ev_taken = 1'b0;
    abandon_seen = 1'b0;
    last_aw_time = -1;
    last_ack_time = -1;
    table_at = -1;
    tw_open = 0;
    lanes_busy = 0;
    sc_busy_until = 0;
    if (!cur_bad) begin
      build_tiles(cur.desc);
    end else begin
      exp_tiles.delete();
      exp_ld_fac.delete();
      exp_st_fac.delete();
    end
    n_tiles  = exp_tiles.size();
    sched_ev = cur.events;
  endfunction

  // Tiles with st_aw_done pulses in cycles up to c
  function automatic int stored_by(longint c);
    int count = 0;
    foreach (aw_cycle[i]) if (aw_cycle[i] <= c) count++;
    return count;
  endfunction

  // Events that arrive at the sequencer in cycle c, ranked, the first taken
  ev_t arriving[$];

  function automatic void rank_events(longint c);
    bit              have;
    ksv_ntt_record_t best;
    longint          best_key;
    if (ev_taken || !active) return;
    have = 1'b0;
    best_key = 0;
    best = '0;
    foreach (arriving[i]) begin
      ev_t             e = arriving[i];
      ksv_ntt_record_t cand;
      longint          key;
      cand = '0;
      cand.job_id = cur.desc.job_id;
      if (e.kind == EvAbort) begin
        int stored = stored_by(c - 1);
        if (stored >= n_tiles) continue;
        cand.status = NttStatusAborted;
        cand.pass   = pass_t'(exp_tiles[stored].pass);
        cand.vector = vector_t'(exp_tiles[stored].vector);
      end else begin
        cand.status = e.code;
        cand.resp   = e.resp;
        cand.pass   = pass_t'(e.pass);
        cand.vector = vector_t'(e.vector);
      end
      key = (longint'(cand.pass) << 20) | (longint'(cand.vector) << 2) | longint'(e.kind);
      if (!have || key < best_key) begin
        have = 1'b1;
        best_key = key;
        best = cand;
      end
    end
    if (have) begin
      ev_taken   = 1'b1;
      // The job is live three cycles after its handshake, so an earlier abort waits for it
      ev_arrival = (c < start_cycle + 3) ? start_cycle + 3 : c;
      ev_record  = best;
    end
  endfunction

  // STAND-INS AND MONITORS
  // An abort counts only for the job that it was raised in
  bit abort_prev;
  int abort_serial;
  int job_serial = 0;

  function automatic ev_t blank_ev(ev_kind_e kind);
    ev_t e;
    e.kind         = kind;
    e.at           = 0;
    e.at_last_aw   = 1'b0;
    e.at_last_ack  = 1'b0;
    e.rel_stored   = 1'b0;
    e.vector_delta = 0;
    e.pass         = 0;
    e.vector       = 0;
    e.code         = NttStatusOk;
    e.resp         = 2'b00;
    return e;
  endfunction

  function automatic tile_t blank_tile();
    tile_t t;
    t.ld        = '0;
    t.st        = '0;
    t.bf        = '0;
    t.ld_fac_on = 1'b0;
    t.ld_fac    = '0;
    t.st_fac_on = 1'b0;
    t.st_fac    = '0;
    t.pass      = 0;
    t.vector    = 0;
    t.need_acks = -1;
    return t;
  endfunction

  always @(posedge clk) begin
    longint c;
    bit ld_new, bf_new, st_new;
    int     b;
    int     lanes_before;
    split_t m;
    c = cyc;
    cyc <= cyc + 1;
    if (!rst_n) begin
      ld_cmd_ready <= 1'b0;
      bf_cmd_ready <= 1'b0;
      st_cmd_ready <= 1'b0;
      tw_ld_cmd_ready <= 1'b0;
      tw_st_cmd_ready <= 1'b0;
      ld_done <= 1'b0;
      bf_done <= 1'b0;
      st_read_done <= 1'b0;
      st_aw_done <= 1'b0;
      st_acked <= 1'b0;
      ld_event <= '0;
      st_event <= '0;
      abort <= 1'b0;
      ld_idle <= 1'b1;
      bf_idle <= 1'b1;
      st_idle <= 1'b1;
      tw_idle <= 1'b1;
      sc_idle <= 1'b1;
      tw_table_ready <= 1'b0;
      job_valid <= 1'b0;
      job <= '0;
    end else begin
      lanes_before = lanes_busy;

      // Job handshake
      expect_true(!(job_ready && record_valid), "job_ready_o in the record cycle");
      expect_true(!(job_ready && busy), "job_ready_o while busy");
      if (job_valid && job_ready) begin
        expect_true(!active, "job taken while one runs");
        expect_true(c > record_cycle, "job taken in its predecessor's record cycle");
        activate(c);
      end else if (active && c > start_cycle) begin
        expect_true(busy, "busy_o low during a job");
      end else if (!active) begin
        expect_true(!busy, "busy_o high without a job");
      end

      // Job start and job registers
      if (job_start) begin
        expect_true(active && !cur_bad && !start_seen, "unexpected job_start_o");
        expect_true(c <= start_cycle + 3, "job_start_o late");
        expect_true(job_out.desc == cur.desc, "job_o differs from the descriptor");
        expect_true(
            plan.log_n == cur.desc.log_n && plan.num_vectors == cur.desc.num_vectors
                    && plan.prescale_en == cur.desc.prescale_en
                    && plan.postscale_en == cur.desc.postscale_en,
            "plan_o fields");
        begin
          m = spec_split(int'(cur.desc.log_n));
          expect_true(int'(plan.split.num_passes) == m.size(), "plan_o pass count");
          foreach (m[p]) expect_true(int'(plan.split.pass_log[p]) == m[p], "plan_o pass split");
        end
        start_seen = 1'b1;
        start_pulse_cycle = c;
        table_at = c + longint'($urandom_range(table_max, 1));
      end
      if (active && start_seen && c > start_pulse_cycle) begin
        expect_true(job_out.desc == cur.desc && plan.log_n == cur.desc.log_n,
                    "job registers changed during the job");
      end

      // New commands in this cycle (first cycle of valid)
      ld_new = ld_cmd_valid && !prev_ld_pend;
      bf_new = bf_cmd_valid && !prev_bf_pend;
      st_new = st_cmd_valid && !prev_st_pend;
      prev_ld_pend = ld_cmd_valid && !ld_cmd_ready;
      prev_bf_pend = bf_cmd_valid && !bf_cmd_ready;
      prev_st_pend = st_cmd_valid && !st_cmd_ready;

      if (ev_taken && c > ev_arrival) begin
        expect_true(
            !ld_cmd_valid && !bf_cmd_valid && !st_cmd_valid && !tw_ld_cmd_valid && !tw_st_cmd_valid,
            "command after the first event");
      end
      if (!active) begin
        expect_true(
            !ld_cmd_valid && !bf_cmd_valid && !st_cmd_valid && !tw_ld_cmd_valid && !tw_st_cmd_valid,
            "command without a job");
      end
      if (active && cur_bad) begin
        expect_true(
            !ld_cmd_valid && !bf_cmd_valid && !st_cmd_valid && !tw_ld_cmd_valid
                    && !tw_st_cmd_valid && !job_start,
            "activity for a bad descriptor");
      end

      // Buffer phases
      if (ld_new && active && ld_idx < n_tiles) begin
        b = ld_idx % NumBuffers;
        expect_true(model_phase[b] == BufFree, "load raised for a buffer not free");
        model_phase[b] = BufLoad;
        model_tile[b]  = ld_idx;
        if (exp_tiles[ld_idx].need_acks >= 0) begin
          expect_true(ack_n >= exp_tiles[ld_idx].need_acks, $sformatf(
                      "barrier: tile %0d loaded after %0d of %0d acks",
                      ld_idx,
                      ack_n,
                      exp_tiles[ld_idx].need_acks
                      ));
        end
      end
      if (bf_new && active) begin
        b = bf_idx % NumBuffers;
        expect_true(model_phase[b] == BufCompute && model_tile[b] == bf_idx,
                    "compute raised for a buffer not loaded");
        expect_true(tw_table_ready, "compute raised before the twiddle table");
      end
      if (st_new && active) begin
        b = st_idx % NumBuffers;
        expect_true(model_phase[b] == BufStore && model_tile[b] == st_idx,
                    "store raised for a buffer not computed");
      end
      if (record_valid) begin
        for (int i = 0; i < NumBuffers; i++) model_phase[i] = BufFree;
      end
      for (int i = 0; i < NumBuffers; i++) begin
        expect_true(buf_phase[i] == model_phase[i], $sformatf(
                    "buffer %0d phase %0d, expected %0d", i, buf_phase[i], model_phase[i]));
        if (model_phase[i] != BufFree && model_tile[i] >= 0 && model_tile[i] < n_tiles) begin
          expect_true(buf_log_cols[i] == exp_tiles[model_tile[i]].ld.log_cols, $sformatf(
                      "buffer %0d log_cols", i));
        end
      end

      // Command handshakes
      if (ld_cmd_valid && ld_cmd_ready) begin
        expect_true(active && ld_idx < n_tiles, "load command past the last tile");
        if (active && ld_idx < n_tiles) begin
          expect_true(ld_cmd == exp_tiles[ld_idx].ld, $sformatf(
                      "load cmd of tile %0d\n   got %s\n  want %s",
                      ld_idx,
                      fmt_xfer(
                          ld_cmd
                      ),
                      fmt_xfer(
                          exp_tiles[ld_idx].ld
                      )
                      ));
          ld_q.push_back('{ld_idx, later(work_time(), ld_q)});
          if (ld_cmd.addr_carry) carries++;
          ld_idx++;
        end
      end
      if (tw_ld_cmd_valid && tw_ld_cmd_ready) begin
        expect_true(active && twl_idx < exp_ld_fac.size(), "load factor command not expected");
        if (active && twl_idx < exp_ld_fac.size()) begin
          expect_true(tw_ld_cmd == exp_tiles[exp_ld_fac[twl_idx]].ld_fac, $sformatf(
                      "load factor of tile %0d\n   got %s\n  want %s",
                      exp_ld_fac[twl_idx],
                      fmt_fac(
                          tw_ld_cmd
                      ),
                      fmt_fac(
                          exp_tiles[exp_ld_fac[twl_idx]].ld_fac
                      )
                      ));
          expect_true(
              exp_ld_fac[twl_idx] < ld_idx || (ld_cmd_valid && exp_ld_fac[twl_idx] == ld_idx),
              "load factor ahead of its load");
          twl_idx++;
          tw_open++;
        end
      end
      if (bf_cmd_valid && bf_cmd_ready) begin
        expect_true(active && bf_idx < n_tiles, "compute command past the last tile");
        if (active && bf_idx < n_tiles) begin
          expect_true(bf_cmd == exp_tiles[bf_idx].bf, $sformatf(
                      "compute cmd of tile %0d: got rows %0d cols %0d shift %0d buf %0d",
                      bf_idx,
                      bf_cmd.log_rows,
                      bf_cmd.log_cols,
                      bf_cmd.tw_shift,
                      bf_cmd.buffer
                      ));
          bf_q.push_back('{bf_idx, later(work_time(), bf_q)});
          bf_idx++;
          lanes_busy++;
        end
      end
      if (st_cmd_valid && st_cmd_ready) begin
        expect_true(active && st_idx < n_tiles, "store command past the last tile");
        if (active && st_idx < n_tiles) begin
          longint rd_t;
          longint aw_t;
          longint ack_t;
          expect_true(st_cmd == exp_tiles[st_idx].st, $sformatf(
                      "store cmd of tile %0d\n   got %s\n  want %s",
                      st_idx,
                      fmt_xfer(
                          st_cmd
                      ),
                      fmt_xfer(
                          exp_tiles[st_idx].st
                      )
                      ));
          if (st_cmd.addr_carry) carries++;
          rd_t  = later(work_time(), rd_q);
          aw_t  = later(rd_t + 1 + longint'($urandom_range(work_max, 0)), aw_q);
          ack_t = later(aw_t + longint'($urandom_range(work_max * 2, 1) + ack_extra), ack_q);
          rd_q.push_back('{st_idx, rd_t});
          aw_q.push_back('{st_idx, aw_t});
          ack_q.push_back('{st_idx, ack_t});
          if (st_idx == n_tiles - 1) begin
            last_aw_time  = aw_t;
            last_ack_time = ack_t;
          end
          st_idx++;
        end
      end
      if (tw_st_cmd_valid && tw_st_cmd_ready) begin
        expect_true(active && tws_idx < exp_st_fac.size(), "store factor command not expected");
        if (active && tws_idx < exp_st_fac.size()) begin
          expect_true(tw_st_cmd == exp_tiles[exp_st_fac[tws_idx]].st_fac, $sformatf(
                      "store factor of tile %0d\n   got %s\n  want %s",
                      exp_st_fac[tws_idx],
                      fmt_fac(
                          tw_st_cmd
                      ),
                      fmt_fac(
                          exp_tiles[exp_st_fac[tws_idx]].st_fac
                      )
                      ));
          expect_true(
              exp_st_fac[tws_idx] < st_idx || (st_cmd_valid && exp_st_fac[tws_idx] == st_idx),
              "store factor ahead of its store");
          tws_idx++;
          tw_open++;
        end
      end

      // Dones driven in this cycle take effect in the next
      if (ld_done) begin
        model_phase[ld_done_buffer] = BufCompute;
        ld_done_n++;
      end
      if (bf_done) begin
        model_phase[bf_done_buffer] = BufStore;
        bf_done_n++;
        lanes_busy--;
      end
      if (st_read_done) begin
        model_phase[st_read_done_buffer] = BufFree;
        rd_done_n++;
      end
      if (st_aw_done) begin
        aw_cycle.push_back(c);
        aw_n++;
      end
      if (st_acked) begin
        ack_n++;
        last_ack_cycle = c;
      end

      // Events arriving in this cycle: unit events driven now, the abort driven one cycle ago
      arriving.delete();
      if (ld_event.valid) begin
        ev_t e = blank_ev(EvRead);
        e.pass   = int'(ld_event.pass);
        e.vector = int'(ld_event.vector);
        e.code   = ld_event.code;
        e.resp   = ld_event.resp;
        arriving.push_back(e);
      end
      if (st_event.valid) begin
        ev_t e = blank_ev(EvWrite);
        e.pass   = int'(st_event.pass);
        e.vector = int'(st_event.vector);
        e.code   = st_event.code;
        e.resp   = st_event.resp;
        arriving.push_back(e);
      end
      if (abort_prev && abort_serial == job_serial) begin
        arriving.push_back(blank_ev(EvAbort));
      end
      abort_prev = abort;
      if (!record_valid) rank_events(c);

      // Abandon and tile wait
      if (active && ev_taken && c > ev_arrival) begin
        expect_true(abandon, "abandon_o low after the first event");
      end else begin
        expect_true(!abandon, "abandon_o without an event");
      end
      if (active && !abandon && c > start_cycle) begin
        expect_true(tile_wait == (lanes_before == 0), $sformatf(
                    "perf_tile_wait_o %0d with %0d tiles in the lanes", tile_wait, lanes_before));
      end else if (!active) begin
        expect_true(!tile_wait, "perf_tile_wait_o without a job");
      end

      // Record
      if (record_valid) begin
        ksv_ntt_record_t want;
        expect_true(active, "record without a job");
        want = '0;
        want.job_id = cur.desc.job_id;
        if (cur_bad) begin
          want.status = NttStatusBadDescriptor;
          expect_true(c <= start_cycle + 4, "bad descriptor record late");
        end else if (ev_taken) begin
          want = ev_record;
          expect_true(c >= ev_arrival + 3, "record too soon after the event");
        end else begin
          expect_true(
              ld_idx == n_tiles && bf_idx == n_tiles && st_idx == n_tiles && ld_done_n == n_tiles
              && bf_done_n == n_tiles && rd_done_n == n_tiles && aw_n == n_tiles
              && ack_n == n_tiles,
              $sformatf(
              "record before the end: ld %0d bf %0d st %0d ack %0d of %0d",
              ld_idx,
              bf_idx,
              st_idx,
              ack_n,
              n_tiles
              ));
          expect_true(twl_idx == exp_ld_fac.size() && tws_idx == exp_st_fac.size(),
                      "factor commands missing at the record");
          expect_true(c >= last_ack_cycle + 3, "record too soon after the last ack");
        end
        expect_true(idle_last && idle_before, "record without two idle cycles");
        if (cur.check_status) begin
          expect_true(record.status == cur.want_status, $sformatf(
                      "case outcome %0d, written for %0d", record.status, cur.want_status));
        end
        expect_true(record == want, $sformatf(
                    "record: status %0d resp %0d pass %0d vector %0d id %h, want %0d %0d %0d %0d %h",
                    record.status,
                    record.resp,
                    record.pass,
                    record.vector,
                    record.job_id,
                    want.status,
                    want.resp,
                    want.pass,
                    want.vector,
                    want.job_id
                    ));
        if (verbose) begin
          $display(
              "@%0d record of job %h: status %0d pass %0d vector %0d after %0d cycles, %0d tiles",
              c, record.job_id, record.status, record.pass, record.vector, c - start_cycle,
              n_tiles);
        end
        active = 1'b0;
        record_cycle = c;
        records++;
        sched_ev.delete();
        ld_q.delete();
        bf_q.delete();
        rd_q.delete();
        aw_q.delete();
        ack_q.delete();
        tw_open = 0;
        lanes_busy = 0;
      end

      // Abandon reaction of the stand-ins
      if (abandon && !abandon_seen) begin
        abandon_seen = 1'b1;
        drain_at = c + longint'($urandom_range(10, 0));
      end

      idle_before = idle_last;
      idle_last   = all_idle_now();
      drive_next(c);
    end
  end

  // Inputs for cycle c + 1
  task automatic drive_next(longint c);
    longint n = c + 1;
    bit     dropping;

    dropping = abandon_seen && (n >= drain_at);
    if (dropping) begin
      ld_q.delete();
      bf_q.delete();
      rd_q.delete();
      // Tiles whose last AW has gone still get their ack
      while (aw_q.size() > 0) begin
        void'(ack_q.pop_back());
        void'(aw_q.pop_back());
      end
      tw_open = 0;
      lanes_busy = 0;
    end

    ld_done <= 1'b0;
    bf_done <= 1'b0;
    st_read_done <= 1'b0;
    st_aw_done <= 1'b0;
    st_acked <= 1'b0;
    if (!abandon_seen) begin
      if (ld_q.size() > 0 && ld_q[0].t <= n) begin
        int tile = ld_q[0].tile;
        bit fac_ok = !exp_tiles[tile].ld_fac_on || (twl_idx > 0 && exp_ld_fac[twl_idx-1] >= tile);
        if (fac_ok) begin
          void'(ld_q.pop_front());
          ld_done <= 1'b1;
          ld_done_buffer <= buf_idx_t'(tile % NumBuffers);
          if (exp_tiles[tile].ld_fac_on) tw_open--;
          if (exp_tiles[tile].ld_fac_on) sc_busy_until = n + 3;
        end
      end
      if (bf_q.size() > 0 && bf_q[0].t <= n) begin
        int tile = bf_q[0].tile;
        void'(bf_q.pop_front());
        bf_done <= 1'b1;
        bf_done_buffer <= buf_idx_t'(tile % NumBuffers);
      end
      if (rd_q.size() > 0 && rd_q[0].t <= n) begin
        int tile = rd_q[0].tile;
        bit fac_ok = !exp_tiles[tile].st_fac_on || (tws_idx > 0 && exp_st_fac[tws_idx-1] >= tile);
        if (fac_ok) begin
          void'(rd_q.pop_front());
          st_read_done <= 1'b1;
          st_read_done_buffer <= buf_idx_t'(tile % NumBuffers);
          if (exp_tiles[tile].st_fac_on) tw_open--;
          if (exp_tiles[tile].st_fac_on) sc_busy_until = n + 3;
        end
      end
      // The last AW of a tile follows its last read
      if (aw_q.size() > 0 && aw_q[0].t <= n && (rd_q.size() == 0 || rd_q[0].tile > aw_q[0].tile))
          begin
        void'(aw_q.pop_front());
        st_aw_done <= 1'b1;
      end
    end
    if (ack_q.size() > 0 && ack_q[0].t <= n && (aw_q.size() == 0 || aw_q[0].tile > ack_q[0].tile))
        begin
      void'(ack_q.pop_front());
      st_acked <= 1'b1;
    end

    // Readiness: a unit takes further commands while earlier tiles are in flight, up to every
    // buffer
    ld_cmd_ready <= ($urandom_range(99, 0) < ready_pct) && ld_q.size() < in_flight;
    bf_cmd_ready <= ($urandom_range(99, 0) < ready_pct) && bf_q.size() < in_flight;
    st_cmd_ready <= ($urandom_range(99, 0) < ready_pct) && rd_q.size() < in_flight;
    tw_ld_cmd_ready <= ($urandom_range(99, 0) < ready_pct);
    tw_st_cmd_ready <= ($urandom_range(99, 0) < ready_pct);

    // Twiddle table from a random delay after the start, until the next start
    if (job_start) tw_table_ready <= 1'b0;
    else if (active && table_at >= 0 && n >= table_at) tw_table_ready <= 1'b1;

    ld_idle <= (ld_q.size() == 0);
    bf_idle <= (bf_q.size() == 0);
    st_idle <= (rd_q.size() == 0) && (aw_q.size() == 0) && (ack_q.size() == 0);
    tw_idle <= (tw_open == 0) && !(active && start_seen && !abandon_seen && table_at > n)
        && !(job_start && !cur_bad);
    sc_idle <= (n >= sc_busy_until) || dropping;

    // Events of the job
    ld_event <= '0;
    st_event <= '0;
    abort <= 1'b0;
    if (active && !record_valid) begin
      for (int i = sched_ev.size() - 1; i >= 0; i--) begin
        ev_t    e = sched_ev[i];
        longint at;
        if (e.at_last_aw) begin
          if (last_aw_time < 0) continue;
          at = last_aw_time + e.at;
        end else if (e.at_last_ack) begin
          if (last_ack_time < 0) continue;
          at = last_ack_time + e.at;
        end else begin
          at = start_cycle + e.at;
        end
        if (e.kind == EvAbort && at == n) begin
          abort <= 1'b1;
          abort_serial = job_serial;
          if (verbose) $display("@%0d abort of job %h", n, cur.desc.job_id);
          sched_ev.delete(i);
        end else if (e.kind != EvAbort && at + 1 == n) begin
          ksv_ntt_event_t ev;
          ev = '0;
          ev.valid = 1'b1;
          ev.code = e.code;
          ev.resp = e.resp;
          ev.pass = pass_t'(e.pass);
          ev.vector = vector_t'(e.vector);
          if (e.rel_stored) begin
            int stored = stored_by(c);
            if (stored >= n_tiles) stored = n_tiles - 1;
            ev.pass   = pass_t'(exp_tiles[stored].pass);
            ev.vector = vector_t'(exp_tiles[stored].vector + e.vector_delta);
          end
          if (e.kind == EvRead) ld_event <= ev;
          else st_event <= ev;
          sched_ev.delete(i);
        end
      end
    end

    // Jobs
    job_valid <= (pending.size() > 0);
    if (pending.size() > 0) begin
      job.desc <= pending[0].desc;
      job.ctx  <= '0;
    end
  endtask

  // STIMULUS
  function automatic ksv_ntt_desc_t make_desc(int k, int vectors, bit pre, bit post);
    ksv_ntt_desc_t d;
    d              = '0;
    d.log_n        = log_t'(k);
    d.num_vectors  = vector_t'(vectors);
    d.src_base     = {$urandom(), $urandom()} & 64'h0000_0fff_ffff_ffc0;
    d.dst_base     = {$urandom(), $urandom()} & 64'h0000_0fff_ffff_ffc0;
    d.scratch_base = {$urandom(), $urandom()} & 64'h0000_0fff_ffff_ffc0;
    d.stride       = (addr_t'(ElemBytes) << k) + (addr_t'($urandom_range(7, 0)) << 6);
    d.context_idx  = 2'($urandom_range(3, 0));
    d.prescale_en  = pre;
    d.postscale_en = post;
    d.job_id       = job_id_t'($urandom());
    d.root         = elem_t'($urandom());
    return d;
  endfunction

  task automatic push_job(ksv_ntt_desc_t d, ev_t events[$] = {}, bit check = 1'b0,
                          ntt_status_e want = NttStatusOk);
    job_entry_t e;
    e.desc = d;
    e.events = events;
    e.check_status = check;
    e.want_status = want;
    pending.push_back(e);
    jobs_done++;
  endtask

  task automatic wait_all();
    while (records < jobs_done) @(posedge clk);
    repeat (5) @(posedge clk);
  endtask

  function automatic ev_t ev_at(ev_kind_e kind, longint at, int pass, int vector);
    ev_t e;
    e = blank_ev(kind);
    e.at = at;
    e.pass = pass;
    e.vector = vector;
    e.code = (kind == EvRead) ? NttStatusReadError : (kind == EvWrite) ? NttStatusWriteError
        : NttStatusAborted;
    e.resp = (kind == EvAbort) ?
        2'b00 : (($urandom_range(1, 0) != 0) ? AxiRespSlverr : AxiRespDecerr);
    return e;
  endfunction

  function automatic int tiles_of(int k, int vectors);
    split_t m = spec_split(k);
    if (m.size() == 1) return (vectors + (1 << (TileLog - k)) - 1) >> (TileLog - k);
    return m.size() * vectors * (1 << (k - TileLog));
  endfunction

  // Every k with several batch sizes, both scale enables random
  task automatic case_sweep(int k_lo, int k_hi, int max_tiles, bit all_flags = 1'b1);
    for (int k = k_lo; k <= k_hi; k++) begin
      int sizes[$];
      if (k <= TileLog) begin
        int g = 1 << (TileLog - k);
        sizes = '{1, 2, 3, g, g + 1, 3 * g - 1};
        if (k <= 3) sizes.push_back(65535);
      end else begin
        sizes = '{1, 2, 3};
      end
      // One vector with every pair of scale enables, larger batches with random ones
      foreach (sizes[i]) begin
        int v = sizes[i];
        if (v > 65535 || tiles_of(k, v) > max_tiles) continue;
        if (v == 1 && all_flags) begin
          for (int flags = 0; flags < 4; flags++) begin
            push_job(make_desc(k, v, flags[0], flags[1]));
          end
        end else begin
          push_job(make_desc(k, v, $urandom_range(1, 0) != 0, $urandom_range(1, 0) != 0));
        end
      end
      wait_all();
    end
  endtask

  // Vector bases that carry past 2^64 in mid-job
  task automatic case_carry();
    int ks[$] = '{1, 3, TileLog, TileLog + 1, TileLog + 3, 2 * TileLog - 1};
    carries = 0;
    foreach (ks[i]) begin
      int            k = ks[i];
      int            v = (k <= TileLog) ? 3 * (1 << (TileLog - k)) : 3;
      ksv_ntt_desc_t d = make_desc(k, v, 1'b1, 1'b1);
      if (k > MaxLog || tiles_of(k, v) > 4000) continue;
      d.stride = addr_t'(ElemBytes) << k;
      d.src_base = 64'hffff_ffff_ffff_ffc0 - (d.stride * 2) + 64'h40;
      d.dst_base = 64'hffff_ffff_ffff_ffc0 - d.stride;
      // Half a region past 2^64 - 64, so vector 2 carries in mid-region
      d.scratch_base = 64'hffff_ffff_ffff_ffc0 - (d.stride * 3)
          + ((k > 1) ? (addr_t'(ElemBytes) << (k - 1)) : addr_t'(64));
      push_job(d);
      wait_all();
      // A stride past 2^63 carries on every vector
      d = make_desc(k, v, 1'b0, 1'b1);
      d.stride = 64'h8000_0000_0000_0040;
      push_job(d);
      wait_all();
    end
    expect_true(carries > 20, $sformatf("only %0d commands carried past 2^64", carries));
  endtask

  task automatic case_bad();
    ksv_ntt_desc_t d;
    for (int i = 0; i < 9; i++) begin
      d = make_desc(3, 2, 1'b1, 1'b0);
      case (i)
        0: d.log_n = '0;
        1: d.log_n = log_t'(MaxLog + 1);
        2: d.num_vectors = '0;
        3: d.src_base[3] = 1'b1;
        4: d.dst_base[5] = 1'b1;
        5: d.scratch_base[0] = 1'b1;
        6: d.stride[4] = 1'b1;
        7: d.log_n = '1;
        default: d.context_idx = '1;
      endcase
      if (i == 8 && int'(Cfg.NumContexts) > 3) begin
        // Every context index is legal at four contexts, so this job must run
        d.log_n = 2;
      end
      push_job(d);
      // A good job right behind each bad one
      push_job(make_desc(2, 5, 1'b0, 1'b0));
      wait_all();
    end
  endtask

  // Events at random cycles of random jobs
  task automatic case_events(int jobs);
    for (int j = 0; j < jobs; j++) begin
      int k = (j % 3 == 0) ? $urandom_range(TileLog, 1) : $urandom_range(TileLog + 3, TileLog + 1);
      int v = $urandom_range(5, 1);
      split_t m;
      int span;
      ev_t evs[$];
      if (k > MaxLog) k = MaxLog;
      m = spec_split(k);
      span = tiles_of(k, v) * 8 + 20;
      for (int i = $urandom_range(3, 1); i > 0; i--) begin
        ev_kind_e kind = ev_kind_e'($urandom_range(2, 0));
        // Unit events need a command, so they come after the job's first cycles
        longint   at = $urandom_range(span, (kind == EvAbort) ? 1 : 6);
        ev_t      e = ev_at(kind, at, $urandom_range(m.size() - 1, 0), $urandom_range(v - 1, 0));
        if (kind == EvRead && $urandom_range(3, 0) == 0) e.code = NttStatusAddressRange;
        if (kind == EvRead && e.code == NttStatusAddressRange) e.resp = 2'b00;
        evs.push_back(e);
        // Sometimes a second event in the same cycle
        if ($urandom_range(2, 0) == 0) begin
          ev_kind_e other = ev_kind_e'($urandom_range(2, 0));
          if (other != kind && (at >= 6 || other == EvAbort)) begin
            evs.push_back(ev_at(other, at, $urandom_range(m.size() - 1, 0), $urandom_range(v - 1, 0)
                          ));
          end
        end
      end
      push_job(make_desc(k, v, $urandom_range(1, 0) != 0, $urandom_range(1, 0) != 0), evs);
      wait_all();
    end
  endtask

  // Same-cycle ranking
  task automatic case_rank();
    int k = TileLog + 1;
    ev_t evs[$];
    ev_t e;
    ntt_status_e winner[9] = '{
        NttStatusReadError,
        NttStatusWriteError,
        NttStatusReadError,
        NttStatusReadError,
        NttStatusWriteError,
        NttStatusAborted,
        NttStatusWriteError,
        NttStatusAborted,
        NttStatusAborted
    };
    for (int i = 0; i < 9; i++) begin
      longint at = 30 + 7 * i;
      evs.delete();
      case (i)
        0: begin
          // Read and write at one (pass, vector): the read
          evs.push_back(ev_at(EvRead, at, 0, 2));
          evs.push_back(ev_at(EvWrite, at, 0, 2));
        end
        1: begin
          // The write at a lower vector wins
          evs.push_back(ev_at(EvRead, at, 0, 3));
          evs.push_back(ev_at(EvWrite, at, 0, 1));
        end
        2: begin
          // The read at a lower pass wins over a lower vector
          evs.push_back(ev_at(EvRead, at, 0, 3));
          evs.push_back(ev_at(EvWrite, at, 1, 0));
        end
        3: begin
          // Abort at the first tile not stored, errors at the same place: the read
          e = ev_at(EvRead, at, 0, 0);
          e.rel_stored = 1'b1;
          evs.push_back(e);
          e = ev_at(EvWrite, at, 0, 0);
          e.rel_stored = 1'b1;
          evs.push_back(e);
          evs.push_back(ev_at(EvAbort, at, 0, 0));
        end
        4: begin
          // Write error and abort at one place: the write
          e = ev_at(EvWrite, at, 0, 0);
          e.rel_stored = 1'b1;
          evs.push_back(e);
          evs.push_back(ev_at(EvAbort, at, 0, 0));
        end
        5: begin
          // An error past the abort's vector: the abort
          e = ev_at(EvRead, at, 0, 0);
          e.rel_stored = 1'b1;
          e.vector_delta = 1;
          evs.push_back(e);
          evs.push_back(ev_at(EvAbort, at, 0, 0));
        end
        6: begin
          // A later event is not recorded
          evs.push_back(ev_at(EvWrite, at, 1, 3));
          evs.push_back(ev_at(EvRead, at + 1, 0, 0));
          evs.push_back(ev_at(EvAbort, at + 2, 0, 0));
        end
        7: begin
          // Abort in the job's first cycles
          evs.push_back(ev_at(EvAbort, 1, 0, 0));
        end
        default: begin
          evs.push_back(ev_at(EvAbort, 2, 0, 0));
          evs.push_back(ev_at(EvRead, 80, 0, 0));
        end
      endcase
      push_job(make_desc(k, 4, 1'b1, 1'b1), evs, 1'b1, winner[i]);
      wait_all();
    end
  endtask

  // Abort in each cycle around the last tile's st_aw_done
  task automatic case_abort_last();
    int ks[$] = '{2, TileLog, TileLog + 1, 2 * TileLog - 1};
    work_min = 6;
    foreach (ks[i]) begin
      for (int d = -4; d <= 3; d++) begin
        ev_t e = ev_at(EvAbort, d, 0, 0);
        e.at_last_aw = 1'b1;
        push_job(make_desc(ks[i], 2, 1'b0, 1'b1), '{e}, 1'b1,
                 (d < 0) ? NttStatusAborted : NttStatusOk);
        wait_all();
      end
    end
  endtask

  // Abort from the last ack to past the record, with the next job queued behind. The abort
  // follows the last AW, so neither job may end other than OK.
  task automatic case_abort_end();
    int  ks  [$] = '{2, TileLog + 1};
    ev_t none[$];
    foreach (ks[i]) begin
      for (int d = 0; d <= 5; d++) begin
        ev_t e = ev_at(EvAbort, d, 0, 0);
        e.at_last_ack = 1'b1;
        push_job(make_desc(ks[i], 2, 1'b1, 1'b1), '{e}, 1'b1, NttStatusOk);
        push_job(make_desc(ks[i], 3, 1'b0, 1'b0), none, 1'b1, NttStatusOk);
        wait_all();
      end
    end
  endtask

  // Abort while the first load of pass 1 waits for the acks of pass 0
  task automatic case_barrier_abort();
    ack_extra = 300;
    for (int at = 40; at <= 300; at += 20) begin
      push_job(make_desc(TileLog + 1, 1, 1'b0, 1'b0), '{ev_at(EvAbort, at, 0, 0)}, 1'b1,
               NttStatusAborted);
      wait_all();
    end
    ack_extra = 0;
  endtask

  // Reset in mid-job, then a clean job
  task automatic case_reset();
    for (int i = 0; i < 4; i++) begin
      push_job(make_desc(TileLog + 1 + i, 3, 1'b1, 1'b1));
      repeat ($urandom_range(400, 20)) @(posedge clk);
      rst_n <= 1'b0;
      pending.delete();
      @(posedge clk);
      reset_model();
      jobs_done = records;
      repeat (3) @(posedge clk);
      expect_true(
          job_ready && !busy && !record_valid && !abandon && !job_start
                  && !ld_cmd_valid && !bf_cmd_valid && !st_cmd_valid && !tw_ld_cmd_valid
                  && !tw_st_cmd_valid && (buf_phase == '0),
          "outputs in reset");
      rst_n <= 1'b1;
      @(posedge clk);
      push_job(make_desc(TileLog - 1, 5, 1'b1, 1'b0));
      push_job(make_desc(TileLog + 2, 2, 1'b0, 1'b1));
      wait_all();
    end
  endtask

  // Large transforms at the shipped size: the first tiles, then an abort
  task automatic case_large();
    ev_t e;
    for (int k = 2 * TileLog + 4; k <= MaxLog; k += 4) begin
      e = ev_at(EvAbort, 30000, 0, 0);
      push_job(make_desc(k, 3, 1'b1, 1'b1), '{e});
      wait_all();
    end
  endtask

  initial begin
    string name;
    reset_model();
    record_cycle = -1;
    records = 0;
    jobs_done = 0;
    if (!$value$plusargs("case=%s", name)) name = "sweep";
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("work_max=%d", work_max));
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("in_flight=%d", in_flight));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    case (name)
      "sweep": case_sweep(1, MaxLog, 5000);
      "sweep_slow": begin
        work_max  = 60;
        ready_pct = 30;
        case_sweep(1, MaxLog, 200);
      end
      "ship": begin
        int ks[$] = '{1, 2, 7, 11, 12, 13, 16, 17, 21, 22, 23, 24};
        foreach (ks[i]) case_sweep(ks[i], ks[i], 13000);
      end
      // Three passes with an uneven split, one vector each
      "ship_deep": case_sweep(25, 26, 50000, 1'b0);
      "large": case_large();
      "carry": case_carry();
      "bad": case_bad();
      "events": case_events(150);
      "rank": case_rank();
      "abort_last": case_abort_last();
      "reset": case_reset();
      "barrier_abort": case_barrier_abort();
      "abort_end": case_abort_end();
      default: $fatal(1, "unknown case %s", name);
    endcase
    wait_all();
    $display("%0d jobs, %0d checks, %0d errors", records, checks, errors);
    if (errors == 0 && records > 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
