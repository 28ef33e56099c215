// Unit testbench of the sequencer against a model of its contract, with stand-in units.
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
  localparam longint StallCycles = 10000;
  localparam int NumUnits = 5;
  localparam int UnitLoad = 0;
  localparam int UnitLanes = 1;
  localparam int UnitStore = 2;
  localparam int UnitTwiddle = 3;
  localparam int UnitScale = 4;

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
      .scale_idle_i         (sc_idle),
      .abandon_o            (abandon),
      .perf_tile_wait_o     (tile_wait)
  );

  // CHECKING
  int unsigned checks = 0;
  longint      cyc = 0;

  // Stop at the first failed check, because the jobs behind a failure may never be recorded and
  // the test would otherwise run to the watchdog
  function automatic void expect_true(bit ok, string what);
    checks++;
    if (!ok) begin
      $display("ERROR @%0d: %s", cyc, what);
      $display("%0d checks before the first error", checks);
      $display("TEST FAILED");
      $fatal(1, "check failed");
    end
  endfunction

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  // PASS SPLIT
  typedef int int_list_t[$];

  // P = 1 up to T, else ceil(k / (T - 1)), m_p = floor(k / P) + (1 if p < k mod P)
  function automatic int_list_t model_split(int k);
    int_list_t m;
    int        passes;
    passes = (k <= TileLog) ? 1 : (k + TileLog - 2) / (TileLog - 1);
    for (int p = 0; p < passes; p++) m.push_back(k / passes + ((p < k % passes) ? 1 : 0));
    return m;
  endfunction

  // Split tables of the specification: m_p, then per column pass (count, elements, stride),
  // then the last pass load and store
  function automatic int_list_t spec_table(int k);
    if (TileLog == 6) begin
      case (k)
        7: return '{4, 3, 16, 4, 8, 8, 8, 8, 8, 8, 16};
        8: return '{4, 4, 16, 4, 16, 4, 16, 16, 16, 4, 16};
        9: return '{5, 4, 32, 2, 16, 4, 16, 16, 16, 4, 32};
        10: return '{5, 5, 32, 2, 32, 2, 32, 32, 32, 2, 32};
        11: return '{4, 4, 3, 16, 4, 128, 16, 4, 8, 8, 8, 128, 8, 8, 256};
        12: return '{4, 4, 4, 16, 4, 256, 16, 4, 16, 4, 16, 256, 16, 4, 256};
        13: return '{5, 4, 4, 32, 2, 256, 16, 4, 16, 4, 16, 256, 16, 4, 512};
        14: return '{5, 5, 4, 32, 2, 512, 32, 2, 16, 4, 16, 512, 16, 4, 1024};
        15: return '{5, 5, 5, 32, 2, 1024, 32, 2, 32, 2, 32, 1024, 32, 2, 1024};
        16: return '{4, 4, 4, 4, 16, 4, 4096, 16, 4, 256, 16, 4, 16, 4, 16, 4096, 16, 4, 4096};
        default: return '{};
      endcase
    end
    if (TileLog == 12) begin
      case (k)
        13: return '{7, 6, 128, 32, 64, 64, 64, 64, 64, 64, 128};
        14: return '{7, 7, 128, 32, 128, 32, 128, 128, 128, 32, 128};
        15: return '{8, 7, 256, 16, 128, 32, 128, 128, 128, 32, 256};
        16: return '{8, 8, 256, 16, 256, 16, 256, 256, 256, 16, 256};
        17: return '{9, 8, 512, 8, 256, 16, 256, 256, 256, 16, 512};
        18: return '{9, 9, 512, 8, 512, 8, 512, 512, 512, 8, 512};
        19: return '{10, 9, 1024, 4, 512, 8, 512, 512, 512, 8, 1024};
        20: return '{10, 10, 1024, 4, 1024, 4, 1024, 1024, 1024, 4, 1024};
        21: return '{11, 10, 2048, 2, 1024, 4, 1024, 1024, 1024, 4, 2048};
        22: return '{11, 11, 2048, 2, 2048, 2, 2048, 2048, 2048, 2, 2048};
        23: return '{8, 8, 7, 256, 16, 32768, 256, 16, 128, 32, 128, 32768, 128, 32, 65536};
        24: return '{8, 8, 8, 256, 16, 65536, 256, 16, 256, 16, 256, 65536, 256, 16, 65536};
        25: return '{9, 8, 8, 512, 8, 65536, 256, 16, 256, 16, 256, 65536, 256, 16, 131072};
        26: return '{9, 9, 8, 512, 8, 131072, 512, 8, 256, 16, 256, 131072, 256, 16, 262144};
        27: return '{9, 9, 9, 512, 8, 262144, 512, 8, 512, 8, 512, 262144, 512, 8, 262144};
        28: return '{10, 9, 9, 1024, 4, 262144, 512, 8, 512, 8, 512, 262144, 512, 8, 524288};
        29: return '{10, 10, 9, 1024, 4, 524288, 1024, 4, 512, 8, 512, 524288, 512, 8, 1048576};
        30:
        return '{10, 10, 10, 1024, 4, 1048576, 1024, 4, 1024, 4, 1024, 1048576, 1024, 4, 1048576};
        31:
        return '{11, 10, 10, 2048, 2, 1048576, 1024, 4, 1024, 4, 1024, 1048576, 1024, 4, 2097152};
        32:
        return '{11, 11, 10, 2048, 2, 2097152, 2048, 2, 1024, 4, 1024, 2097152, 1024, 4, 4194304};
        default: return '{};
      endcase
    end
    return '{};
  endfunction

  // JOB MODEL
  // Tiles are made on demand from the job constants. The buffer of a command is the sequencer's
  // choice, so it is left out of the expected command and tracked apart.
  typedef struct {
    ksv_ntt_xfer_cmd_t   ld;
    ksv_ntt_xfer_cmd_t   st;
    ksv_ntt_bfly_cmd_t   bf;
    bit                  ld_factor;
    ksv_ntt_factor_cmd_t ld_fac;
    bit                  st_factor;
    ksv_ntt_factor_cmd_t st_fac;
    int                  pass;
    int                  vector;
    int                  barrier;    // stored tiles whose acks the load waits for, -1 for none
  } tile_t;

  // Job constants of the model, set at the hand-off
  ksv_ntt_desc_t model_desc;
  int_list_t     model_m;
  int            model_passes;
  longint        model_r                                                               [6];
  longint        model_per_vector;  // tiles of one vector in one pass, multi-pass only
  int            n_tiles;
  int            n_ld_factors;  // the k-th factor command of a side is that of tile k
  int            n_st_factors;

  function automatic void region_addr(addr_t base, longint vector, addr_t stride, longint offset,
                                      output addr_t addr, output logic carry);
    logic [127:0] sum;
    sum   = 128'(base) + 128'(vector) * 128'(stride) + 128'(offset) * 128'(ElemBytes);
    addr  = sum[63:0];
    carry = (sum[127:64] != '0);
  endfunction

  function automatic ksv_ntt_xfer_cmd_t make_xfer(
      int pass, int vector, bit per_vector, addr_t base, longint offset, addr_t seg_stride,
      longint segs, int seg_log, bit column, int rows, int cols, bit factor, bit last);
    ksv_ntt_xfer_cmd_t c;
    addr_t             addr;
    logic              carry;
    region_addr(base, vector, model_desc.stride, offset, addr, carry);
    c               = '0;
    c.pass          = pass_t'(pass);
    c.vector        = vector_t'(vector);
    c.per_vector    = per_vector;
    c.seg_addr      = addr;
    c.addr_carry    = carry;
    c.seg_stride    = seg_stride;
    c.num_segs      = count_t'(segs);
    c.seg_log       = shape_t'(seg_log);
    c.column_layout = column;
    c.log_rows      = shape_t'(rows);
    c.log_cols      = shape_t'(cols);
    c.factor        = factor;
    c.last_tile     = last;
    return c;
  endfunction

  function automatic ksv_ntt_factor_cmd_t make_factor(factor_kind_e kind, int pass, longint rows,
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

  function automatic tile_t blank_tile();
    tile_t t;
    t.ld        = '0;
    t.st        = '0;
    t.bf        = '0;
    t.ld_factor = 1'b0;
    t.ld_fac    = '0;
    t.st_factor = 1'b0;
    t.st_fac    = '0;
    t.pass      = 0;
    t.vector    = 0;
    t.barrier   = -1;
    return t;
  endfunction

  function automatic void plan_model(ksv_ntt_desc_t d);
    int k = int'(d.log_n);
    int vectors = int'(d.num_vectors);
    model_desc            = d;
    model_m               = model_split(k);
    model_passes          = model_m.size();
    model_r[model_passes] = 1;
    for (int p = model_passes - 1; p >= 0; p--) model_r[p] = model_r[p+1] << model_m[p];
    if (model_passes == 1) begin
      model_per_vector = 0;
      n_tiles          = (vectors + (1 << (TileLog - k)) - 1) >> (TileLog - k);
      n_ld_factors     = d.prescale_en ? n_tiles : 0;
      n_st_factors     = d.postscale_en ? n_tiles : 0;
    end else begin
      model_per_vector = longint'(1) << (k - TileLog);
      n_tiles = model_passes * vectors * int'(model_per_vector);
      // Pre-scale in pass 0, inter-pass factors on every column pass store, post-scale last
      n_ld_factors = d.prescale_en ? vectors * int'(model_per_vector) : 0;
      n_st_factors     = (model_passes - 1 + (d.postscale_en ? 1 : 0)) * vectors
          * int'(model_per_vector);
    end
  endfunction

  // Tile i of the job, in the order pass, vector, tile
  function automatic tile_t tile_at(int i);
    ksv_ntt_desc_t d = model_desc;
    int            k = int'(d.log_n);
    longint        n = longint'(1) << k;
    tile_t         tile;
    tile = blank_tile();
    if (model_passes == 1) begin
      // Single pass, G = 2^(T - k) vectors per tile, the rest in the last
      longint group_max = longint'(1) << (TileLog - k);
      longint v0 = longint'(i) * group_max;
      longint group = (d.num_vectors - v0 < group_max) ? d.num_vectors - v0 : group_max;
      int     cols = $clog2(group);
      bit     last = (i == n_tiles - 1);
      tile.vector = int'(v0);
      tile.ld = make_xfer(0, int'(v0), 1'b1, d.src_base, 0, d.stride, group, k, 1'b1, k, cols,
                          d.prescale_en, last);
      tile.st = make_xfer(0, int'(v0), 1'b1, d.dst_base, 0, d.stride, group, k, 1'b1, k, cols,
                          d.postscale_en, last);
      tile.bf.log_rows = shape_t'(k);
      tile.bf.log_cols = shape_t'(cols);
      tile.bf.tw_shift = '0;
      tile.ld_factor = d.prescale_en;
      tile.ld_fac = make_factor(FactorPre, 0, group, k, 1'b1);
      tile.st_factor = d.postscale_en;
      tile.st_fac = make_factor(FactorPost, 0, group, k, 1'b1);
    end else begin
      longint per_pass = longint'(d.num_vectors) * model_per_vector;
      int     p = int'(longint'(i) / per_pass);
      int     v = int'((longint'(i) % per_pass) / model_per_vector);
      longint t = longint'(i) % model_per_vector;
      int     m_p = model_m[p];
      int     cols = TileLog - m_p;
      longint b_cols = longint'(1) << cols;
      longint n_p = longint'(1) << m_p;
      bit     last = (i == n_tiles - 1);
      tile.pass = p;
      tile.vector = v;
      // The first load of a vector in pass p waits for the acks of its tiles in pass p - 1
      tile.barrier = (p > 0 && t == 0) ? int'((p - 1) * per_pass + (v + 1) * model_per_vector) : -1;
      tile.bf.log_rows = shape_t'(m_p);
      tile.bf.log_cols = shape_t'(cols);
      tile.bf.tw_shift = shape_t'(model_m[0] - m_p);
      if (p < model_passes - 1) begin
        // Column pass, sub-problem s and column block b
        longint blocks = model_r[p+1] / b_cols;
        longint s = t / blocks;
        longint b = t % blocks;
        longint offset = s * model_r[p] + b * b_cols;
        addr_t  stride = addr_t'(model_r[p+1] * ElemBytes);
        tile.ld = make_xfer(
            p,
            v,
            1'b0,
            (p == 0) ? d.src_base : d.scratch_base,
            offset,
            stride,
            n_p,
            cols,
            1'b0,
            m_p,
            cols,
            (p == 0) && d.prescale_en,
            last
        );
        tile.st = make_xfer(p, v, 1'b0, d.scratch_base, offset, stride, n_p, cols, 1'b0, m_p, cols,
                            1'b1, last);
        tile.ld_factor = (p == 0) && d.prescale_en;
        tile.ld_fac = make_factor(FactorPre, p, n_p, cols, t == 0);
        tile.st_factor = 1'b1;
        tile.st_fac = make_factor(FactorInter, p, n_p, cols, b == 0);
      end else begin
        // Last pass, t = q + (N_0 / B) * (k_1 + N_1 * k_2 + ...)
        longint q_count = (longint'(1) << model_m[0]) / b_cols;
        longint q = t % q_count;
        longint rest = t / q_count;
        longint offset = model_r[1] * q * b_cols;
        for (int j = 1; j <= model_passes - 2; j++) begin
          offset += model_r[j+1] * (rest % (longint'(1) << model_m[j]));
          rest = rest / (longint'(1) << model_m[j]);
        end
        tile.ld = make_xfer(
            p,
            v,
            1'b0,
            d.scratch_base,
            offset,
            addr_t'(model_r[1] * ElemBytes),
            b_cols,
            m_p,
            1'b1,
            m_p,
            cols,
            1'b0,
            last
        );
        tile.st = make_xfer(
            p,
            v,
            1'b0,
            d.dst_base,
            b_cols * t,
            addr_t'((n >> m_p) * ElemBytes),
            n_p,
            cols,
            1'b0,
            m_p,
            cols,
            d.postscale_en,
            last
        );
        tile.st_factor = d.postscale_en;
        tile.st_fac = make_factor(FactorPost, p, n_p, cols, t == 0);
      end
    end
    return tile;
  endfunction

  function automatic int tiles_of(int k, int vectors);
    int_list_t m = model_split(k);
    if (m.size() == 1) return (vectors + (1 << (TileLog - k)) - 1) >> (TileLog - k);
    return m.size() * vectors * (1 << (k - TileLog));
  endfunction

  // The model's segment shapes against the split tables, for every k of the configuration
  task automatic check_model_tables();
    ksv_ntt_desc_t d;
    for (int k = 1; k <= MaxLog; k++) begin
      int_list_t m = model_split(k);
      int_list_t want = spec_table(k);
      int_list_t got;
      int        passes = m.size();
      if (passes == 1) begin
        expect_true(want.size() == 0, $sformatf("k = %0d is one pass in the table", k));
        continue;
      end
      d             = '0;
      d.log_n       = log_t'(k);
      d.num_vectors = 1;
      d.stride      = addr_t'(ElemBytes) << k;
      plan_model(d);
      foreach (m[p]) got.push_back(m[p]);
      for (int p = 0; p < passes - 1; p++) begin
        // The first tile of each column pass, whose load and store must agree
        tile_t t = tile_at(p * (1 << (k - TileLog)));
        got.push_back(int'(t.ld.num_segs));
        got.push_back(1 << int'(t.ld.seg_log));
        got.push_back(int'(t.ld.seg_stride / ElemBytes));
        expect_true(
            t.st.num_segs == t.ld.num_segs && t.st.seg_log == t.ld.seg_log
                    && t.st.seg_stride == t.ld.seg_stride,
            $sformatf("k = %0d pass %0d load and store shapes differ", k, p));
      end
      begin
        tile_t t = tile_at((passes - 1) * (1 << (k - TileLog)));
        got.push_back(int'(t.ld.num_segs));
        got.push_back(1 << int'(t.ld.seg_log));
        got.push_back(int'(t.ld.seg_stride / ElemBytes));
        got.push_back(int'(t.st.num_segs));
        got.push_back(1 << int'(t.st.seg_log));
        got.push_back(int'(t.st.seg_stride / ElemBytes));
      end
      expect_true(got == want, $sformatf("k = %0d: model shapes %p, table %p", k, got, want));
    end
  endtask

  // EVENTS AND JOB ENTRIES
  typedef enum int {
    EvRead,
    EvWrite,
    EvAbort
  } ev_kind_e;

  typedef enum int {
    AtStart,   // cycles after the job's hand-off
    AtLastAw,  // cycles after the last tile's aw_done pulse
    AtLastAck  // cycles after the last tile's acked pulse
  } anchor_e;

  // An event cycle, for an abort the cycle of abort_i. rel_stored takes pass and vector from the
  // first tile not stored when the event is driven.
  typedef struct {
    ev_kind_e    kind;
    longint      at;
    anchor_e     anchor;
    bit          rel_stored;
    int          vector_delta;
    int          pass;
    int          vector;
    ntt_status_e code;
    logic [1:0]  resp;
  } ev_t;

  typedef struct {
    ksv_ntt_desc_t desc;
    ksv_ntt_ctx_t  ctx;
    ev_t           events[$];
    bit            check_status;
    ntt_status_e   want_status;   // outcome the case was written for
  } job_entry_t;

  job_entry_t pending[$];

  function automatic ev_t blank_ev(ev_kind_e kind);
    ev_t e;
    e.kind         = kind;
    e.at           = 0;
    e.anchor       = AtStart;
    e.rel_stored   = 1'b0;
    e.vector_delta = 0;
    e.pass         = 0;
    e.vector       = 0;
    e.code         = NttStatusOk;
    e.resp         = 2'b00;
    return e;
  endfunction

  function automatic bit bad_descriptor(ksv_ntt_desc_t d);
    return (d.log_n == 0) || (int'(d.log_n) > MaxLog) || (d.num_vectors == 0)
        || (d.src_base[5:0] != 0) || (d.dst_base[5:0] != 0) || (d.scratch_base[5:0] != 0)
        || (d.stride[5:0] != 0) || (int'(d.context_idx) >= int'(Cfg.NumContexts));
  endfunction

  // STAND-IN SETTINGS
  int unsigned ready_pct = 70;
  int unsigned work_min = 2;
  int unsigned work_max = 12;
  int unsigned factor_work_min = 0;  // extra delay of a load tile with a factor
  int unsigned factor_work_max = 0;
  int unsigned table_max = 40;
  int unsigned ack_extra = 0;
  int unsigned in_flight = NumBuffers;
  int unsigned job_gap_max = 3;
  bit verbose = 1'b0;
  bit trace = 1'b0;

  // MODEL STATE OF THE RUNNING JOB
  bit active;
  job_entry_t cur;
  bit cur_bad;
  int job_serial = 0;
  longint hand_off;  // S
  longint record_cycle = -1;
  int ld_taken;  // commands handshaked
  int bf_taken;
  int st_taken;
  int twl_taken;
  int tws_taken;
  int ld_raised;  // commands whose valid has been seen
  int bf_raised;
  int st_raised;
  int twl_raised;
  int tws_raised;
  int ld_done_n;
  int bf_done_n;
  int rd_done_n;
  int aw_n;
  int ack_n;
  longint aw_cycle[$];  // cycle of every st_aw_done pulse of the job
  longint last_ack_cycle;
  bit ev_taken;
  longint ev_arrival;  // cycle in which the first event is taken
  ksv_ntt_record_t ev_record;
  bit abort_held;  // abort cycle before the job runs
  longint abort_cycle_prev;  // abort_i seen one cycle ago, its cycle
  bit abort_prev;
  int abort_prev_serial;
  int records;
  int jobs_pushed;
  int carries;
  int load_overtakes;
  longint first_eligible;
  bit late_reported;

  ksv_ntt_job_t start_job;  // job registers as of job_start
  ksv_ntt_plan_t start_plan;
  bit hold_on = 1'b0;
  longint held_abort_cycle;

  // Buffers: model phase, tile and shape
  buf_phase_e model_phase[NumBuffers];
  int model_tile[NumBuffers];
  shape_t model_cols[NumBuffers];
  int tile_buffer[$];  // buffer of every tile whose load has been raised
  int next_load_tile;  // next tile that a buffer is set to BufLoad for

  // Pending and previous command state
  bit ld_pend;
  bit bf_pend;
  bit st_pend;
  bit twl_pend;
  bit tws_pend;
  ksv_ntt_xfer_cmd_t ld_prev;
  ksv_ntt_bfly_cmd_t bf_prev;
  ksv_ntt_xfer_cmd_t st_prev;
  ksv_ntt_factor_cmd_t twl_prev;
  ksv_ntt_factor_cmd_t tws_prev;
  bit abandon_prev;

  // Tiles in the lanes: handshakes before this cycle less dones up to it
  int lane_tiles;
  bit lanes_drained;  // bf_idle seen high since abandon rose
  longint wait_high_cycles = 0;
  longint wait_low_cycles = 0;
  longint wait_open_cycles = 0;  // abandoned tiles in the lanes, bf_idle not yet seen high
  longint wait_handoffs = 0;
  longint wait_records = 0;
  longint wait_last_dones = 0;
  longint wait_done_takes = 0;  // last done cycles with the next tile's handshake
  longint wait_first_takes = 0;
  longint wait_drained = 0;

  // Idle and lanes history, index 0 the current cycle
  bit idle_hist[3];
  int lanes_hist[3];
  bit wait_hist[3];
  bit wait_checkable[3];

  // STAND-IN STATE
  typedef struct {
    int     tile;
    longint ready_at;
    bit     factor;
  } ld_work_t;

  typedef struct {
    int     tile;
    longint ready_at;
  } bf_work_t;

  typedef struct {
    int     tile;
    bit     factor;
    longint rd_at;
    longint aw_at;
    longint ack_at;
    bit     rd_given;
    bit     aw_given;
  } st_work_t;

  ld_work_t ld_work                                                                     [       $];
  bf_work_t bf_work                                                                     [       $];
  st_work_t st_work                                                                     [       $];
  int       lanes_busy;
  int       scale_busy;
  int       ld_fac_done;  // factor tiles whose elements have passed the scale unit
  int       st_fac_done;
  longint   scale_tail;
  bit       halted                                                                      [NumUnits];
  longint   drain_at                                                                    [NumUnits];
  bit       reported                                                                    [NumUnits];
  longint   table_at;
  bit       table_building;
  bit       idle_late;  // idle rises one cycle after the last pulse rather than with it
  bit       ld_busy_prev;
  bit       bf_busy_prev;
  bit       st_busy_prev;
  longint   last_aw_pin;  // committed cycle of the last tile's aw_done, -1 before
  longint   last_ack_seen;  // cycle of the last tile's acked, -1 before
  longint   job_valid_from;
  longint   last_progress = 0;
  ev_t      sched                                                                       [       $];

  function automatic void clear_job_state();
    ld_taken = 0;
    bf_taken = 0;
    st_taken = 0;
    twl_taken = 0;
    tws_taken = 0;
    ld_raised = 0;
    bf_raised = 0;
    st_raised = 0;
    twl_raised = 0;
    tws_raised = 0;
    ld_done_n = 0;
    bf_done_n = 0;
    rd_done_n = 0;
    aw_n = 0;
    ack_n = 0;
    aw_cycle.delete();
    last_ack_cycle = -1;
    ev_taken = 1'b0;
    abort_held = 1'b0;
    tile_buffer.delete();
    next_load_tile = 0;
    ld_work.delete();
    bf_work.delete();
    st_work.delete();
    lanes_busy  = 0;
    scale_busy  = 0;
    scale_tail  = 0;
    ld_fac_done = 0;
    st_fac_done = 0;
    for (int u = 0; u < NumUnits; u++) begin
      halted[u]   = 1'b0;
      drain_at[u] = 0;
      reported[u] = 1'b0;
    end
    table_at = -1;
    table_building = 1'b0;
    last_aw_pin = -1;
    last_ack_seen = -1;
    first_eligible = -1;
    lane_tiles = 0;
    lanes_drained = 1'b0;
    late_reported = 1'b0;
    sched.delete();
  endfunction

  function automatic void reset_model();
    active = 1'b0;
    clear_job_state();
    for (int b = 0; b < NumBuffers; b++) begin
      model_phase[b] = BufFree;
      model_tile[b]  = -1;
    end
    ld_pend = 1'b0;
    bf_pend = 1'b0;
    st_pend = 1'b0;
    twl_pend = 1'b0;
    tws_pend = 1'b0;
    abandon_prev = 1'b0;
    abort_prev = 1'b0;
    hold_on = 1'b0;
    for (int i = 0; i < 3; i++) begin
      idle_hist[i] = 1'b1;
      lanes_hist[i] = 0;
      wait_hist[i] = 1'b0;
      wait_checkable[i] = 1'b0;
    end
  endfunction

  function automatic void hand_off_job(longint c);
    cur = pending.pop_front();
    job_serial++;
    cur_bad  = bad_descriptor(cur.desc);
    hand_off = c;
    active   = 1'b1;
    clear_job_state();
    idle_late = ($urandom_range(1, 0) != 0);
    if (!cur_bad) plan_model(cur.desc);
    else begin
      n_tiles      = 0;
      n_ld_factors = 0;
      n_st_factors = 0;
    end
    sched = cur.events;
  endfunction

  // Tiles stored by cycle c: an aw_done in cycle c or earlier, so the last AW handshake was
  // before c
  function automatic int stored_by(longint c);
    int count = 0;
    foreach (aw_cycle[i]) if (aw_cycle[i] <= c) count++;
    return count;
  endfunction

  function automatic string fmt_xfer(ksv_ntt_xfer_cmd_t c);
    return $sformatf(
        "pass %0d vec %0d pv %0d addr %h carry %0d stride %h segs %0d seglog %0d col %0d rows %0d cols %0d fac %0d last %0d",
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

  // Events that reach the sequencer in cycle c. Each candidate carries its rank key: pass,
  // vector, then read, write, abort.
  ev_t arriving[$];
  longint arriving_abort_cycle;

  function automatic void rank_events(longint c);
    bit              have;
    ksv_ntt_record_t best;
    longint          best_key;
    have     = 1'b0;
    best_key = 0;
    best     = '0;
    foreach (arriving[i]) begin
      ev_t             e = arriving[i];
      ksv_ntt_record_t cand;
      longint          key;
      cand        = '0;
      cand.job_id = cur.desc.job_id;
      if (e.kind == EvAbort) begin
        int    stored = stored_by(arriving_abort_cycle);
        tile_t first;
        if (stored >= n_tiles) continue;
        first       = tile_at(stored);
        cand.status = NttStatusAborted;
        cand.pass   = pass_t'(first.pass);
        cand.vector = vector_t'(first.vector);
      end else begin
        cand.status = e.code;
        cand.resp   = e.resp;
        cand.pass   = pass_t'(e.pass);
        cand.vector = vector_t'(e.vector);
      end
      key = (longint'(cand.pass) << 20) | (longint'(cand.vector) << 2) | longint'(e.kind);
      if (!have || key < best_key) begin
        have     = 1'b1;
        best_key = key;
        best     = cand;
      end
    end
    if (have) begin
      ev_taken   = 1'b1;
      ev_arrival = c;
      ev_record  = best;
    end
  endfunction

  function automatic bit all_idle();
    return ld_idle && bf_idle && st_idle && tw_idle && sc_idle;
  endfunction

  function automatic bit any_cmd_valid();
    return ld_cmd_valid || bf_cmd_valid || st_cmd_valid || tw_ld_cmd_valid || tw_st_cmd_valid;
  endfunction

  // MONITOR
  // One task per cycle, so that every local is fresh in each cycle
  always @(posedge clk) monitor_cycle();

  task automatic monitor_cycle();
    longint c;
    bit ld_new, bf_new, st_new, twl_new, tws_new;
    bit running;
    c = cyc;
    cyc <= cyc + 1;
    if (!rst_n) begin
      drive_reset();
    end else begin
      // History, index 0 this cycle
      for (int i = 2; i > 0; i--) begin
        idle_hist[i]      = idle_hist[i-1];
        lanes_hist[i]     = lanes_hist[i-1];
        wait_hist[i]      = wait_hist[i-1];
        wait_checkable[i] = wait_checkable[i-1];
      end
      idle_hist[0]      = all_idle();
      lanes_hist[0]     = lanes_busy;
      wait_hist[0]      = tile_wait;
      wait_checkable[0] = active && !cur_bad && c > hand_off && !record_valid && !abandon;

      if (trace) begin
        $display(
            "@%0d jv %0d jr %0d start %0d rec %0d ab %0d phase %p ld %0d/%0d bf %0d/%0d st %0d/%0d idle %0d%0d%0d%0d%0d",
            c, job_valid, job_ready, job_start, record_valid, abandon, buf_phase, ld_cmd_valid,
            ld_cmd_ready, bf_cmd_valid, bf_cmd_ready, st_cmd_valid, st_cmd_ready, ld_idle, bf_idle,
            st_idle, tw_idle, sc_idle);
      end

      // Job registers hold from job_start until the next hand-off
      if (hold_on) begin
        expect_true(job_out == start_job && plan == start_plan, "job registers changed");
      end

      // JOB HAND-OFF
      if (active && c > hand_off) begin
        expect_true(!job_ready, "job_ready_o high during a job");
      end else if (!active) begin
        expect_true(job_ready, "job_ready_o low without a job");
      end
      if (job_valid && job_ready) begin
        expect_true(!active, "job taken while one runs");
        expect_true(c > record_cycle, "job taken in its predecessor's record cycle");
        hand_off_job(c);
        hold_on = 1'b0;
      end

      // JOB START AND JOB REGISTERS
      if (active && !cur_bad && c == hand_off + 2) begin
        expect_true(job_start, "no job_start_o two cycles after the hand-off");
      end
      if (job_start) begin
        int_list_t m;
        expect_true(active && !cur_bad && c == hand_off + 2, $sformatf(
                    "job_start_o %0d cycles after the hand-off", c - hand_off));
        expect_true(job_out.desc == cur.desc, "job_o descriptor differs from the job");
        expect_true(job_out.ctx == cur.ctx, "job_o context differs from the job");
        expect_true(
            plan.log_n == cur.desc.log_n && plan.num_vectors == cur.desc.num_vectors
                    && plan.prescale_en == cur.desc.prescale_en
                    && plan.postscale_en == cur.desc.postscale_en,
            "plan_o fields");
        m = model_split(int'(cur.desc.log_n));
        expect_true(int'(plan.split.num_passes) == m.size(), $sformatf(
                    "plan_o has %0d passes, want %0d", plan.split.num_passes, m.size()));
        foreach (m[p]) begin
          expect_true(int'(plan.split.pass_log[p]) == m[p], $sformatf(
                      "plan_o pass %0d has %0d stages, want %0d", p, plan.split.pass_log[p], m[p]));
        end
      end
      if (job_start) begin
        start_job  = job_out;
        start_plan = plan;
        hold_on    = 1'b1;
      end

      // BUFFER PHASES
      // Free to load is the sequencer's move, for the next tile in order. The other moves follow
      // the units' completions one cycle later.
      check_phases(c);

      // COMMANDS
      ld_new  = ld_cmd_valid && !ld_pend;
      bf_new  = bf_cmd_valid && !bf_pend;
      st_new  = st_cmd_valid && !st_pend;
      twl_new = tw_ld_cmd_valid && !twl_pend;
      tws_new = tw_st_cmd_valid && !tws_pend;

      // A raised command holds until its handshake, unless abandon rises
      if (!(abandon && !abandon_prev)) begin
        if (ld_pend)
          expect_true(ld_cmd_valid && ld_cmd == ld_prev,
                      "load command dropped or changed before its handshake");
        if (bf_pend)
          expect_true(bf_cmd_valid && bf_cmd == bf_prev,
                      "compute command dropped or changed before its handshake");
        if (st_pend)
          expect_true(st_cmd_valid && st_cmd == st_prev,
                      "store command dropped or changed before its handshake");
        if (twl_pend)
          expect_true(tw_ld_cmd_valid && tw_ld_cmd == twl_prev,
                      "load factor command dropped or changed before its handshake");
        if (tws_pend)
          expect_true(tw_st_cmd_valid && tw_st_cmd == tws_prev,
                      "store factor command dropped or changed before its handshake");
      end

      running = active && !cur_bad && c > hand_off + 2;
      if (!running) expect_true(!any_cmd_valid(), "command before the job runs or without a job");
      if (active && ev_taken && c > ev_arrival) begin
        expect_true(!any_cmd_valid(), "command after the first event");
      end

      if (running && !(ev_taken && c > ev_arrival)) begin
        // Load
        if (ld_new) begin
          int    b = int'(ld_cmd.buffer);
          tile_t tile;
          expect_true(ld_raised < n_tiles, "load command past the last tile");
          if (ld_raised < n_tiles) begin
            expect_true(
                b < NumBuffers && model_phase[b] == BufLoad && model_tile[b] == ld_raised,
                $sformatf(
                "load of tile %0d raised for buffer %0d, which is not set to load it", ld_raised, b
                ));
            tile = tile_at(ld_raised);
            if (tile.barrier >= 0) begin
              expect_true(
                  ack_n >= tile.barrier, $sformatf(
                  "barrier: tile %0d raised after %0d of %0d acks", ld_raised, ack_n, tile.barrier
                  ));
            end
            tile_buffer.push_back(b);
            ld_raised++;
          end
        end
        // Compute
        if (bf_new) begin
          if (bf_raised < n_tiles && bf_raised < tile_buffer.size()) begin
            int b = tile_buffer[bf_raised];
            expect_true(
                int'(bf_cmd.buffer) == b && model_phase[b] == BufCompute
                        && model_tile[b] == bf_raised,
                $sformatf(
                "compute of tile %0d raised for buffer %0d, tile is in %0d",
                bf_raised,
                bf_cmd.buffer,
                b
                ));
            expect_true(tw_table_ready, "compute raised before the twiddle table");
          end else begin
            expect_true(1'b0, $sformatf("compute of tile %0d before its load", bf_raised));
          end
          bf_raised++;
        end
        // Store
        if (st_new) begin
          if (st_raised < n_tiles && st_raised < tile_buffer.size()) begin
            int b = tile_buffer[st_raised];
            expect_true(
                int'(st_cmd.buffer) == b && model_phase[b] == BufStore
                        && model_tile[b] == st_raised,
                $sformatf(
                "store of tile %0d raised for buffer %0d, tile is in %0d",
                st_raised,
                st_cmd.buffer,
                b
                ));
          end else begin
            expect_true(1'b0, $sformatf("store of tile %0d before its load", st_raised));
          end
          st_raised++;
        end
        // Factor commands follow their transfer command
        if (twl_new) begin
          expect_true(twl_raised < n_ld_factors, "load factor command not expected");
          if (twl_raised < n_ld_factors) begin
            expect_true(twl_raised < ld_raised, $sformatf(
                        "load factor of tile %0d raised before its load", twl_raised));
          end
          twl_raised++;
        end
        if (tws_new) begin
          expect_true(tws_raised < n_st_factors, "store factor command not expected");
          if (tws_raised < n_st_factors) begin
            expect_true(tws_raised < st_raised, $sformatf(
                        "store factor of tile %0d raised before its store", tws_raised));
          end
          tws_raised++;
        end
      end

      // Handshakes against the model
      if (ld_cmd_valid && ld_cmd_ready && running && ld_taken < n_tiles) begin
        ksv_ntt_xfer_cmd_t got = ld_cmd;
        tile_t             tile = tile_at(ld_taken);
        got.buffer = '0;
        expect_true(got == tile.ld, $sformatf(
                    "load cmd of tile %0d\n   got %s\n  want %s",
                    ld_taken,
                    fmt_xfer(
                        ld_cmd
                    ),
                    fmt_xfer(
                        tile.ld
                    )
                    ));
        if (ld_cmd.addr_carry) carries++;
        take_load(c, ld_taken);
        ld_taken++;
      end
      if (bf_cmd_valid && bf_cmd_ready && running && bf_taken < n_tiles) begin
        ksv_ntt_bfly_cmd_t got = bf_cmd;
        tile_t             tile = tile_at(bf_taken);
        got.buffer = '0;
        expect_true(got == tile.bf, $sformatf(
                    "compute cmd of tile %0d: rows %0d cols %0d shift %0d",
                    bf_taken,
                    bf_cmd.log_rows,
                    bf_cmd.log_cols,
                    bf_cmd.tw_shift
                    ));
        take_compute(c, bf_taken);
        bf_taken++;
      end
      if (st_cmd_valid && st_cmd_ready && running && st_taken < n_tiles) begin
        ksv_ntt_xfer_cmd_t got = st_cmd;
        tile_t             tile = tile_at(st_taken);
        got.buffer = '0;
        expect_true(got == tile.st, $sformatf(
                    "store cmd of tile %0d\n   got %s\n  want %s",
                    st_taken,
                    fmt_xfer(
                        st_cmd
                    ),
                    fmt_xfer(
                        tile.st
                    )
                    ));
        if (st_cmd.addr_carry) carries++;
        take_store(c, st_taken);
        st_taken++;
      end
      if (tw_ld_cmd_valid && tw_ld_cmd_ready && running && twl_taken < n_ld_factors) begin
        tile_t tile = tile_at(twl_taken);
        expect_true(tile.ld_factor && tw_ld_cmd == tile.ld_fac, $sformatf(
                    "load factor of tile %0d\n   got %s\n  want %s",
                    twl_taken,
                    fmt_fac(
                        tw_ld_cmd
                    ),
                    fmt_fac(
                        tile.ld_fac
                    )
                    ));
        twl_taken++;
      end
      if (tw_st_cmd_valid && tw_st_cmd_ready && running && tws_taken < n_st_factors) begin
        tile_t tile = tile_at(tws_taken);
        expect_true(tile.st_factor && tw_st_cmd == tile.st_fac, $sformatf(
                    "store factor of tile %0d\n   got %s\n  want %s",
                    tws_taken,
                    fmt_fac(
                        tw_st_cmd
                    ),
                    fmt_fac(
                        tile.st_fac
                    )
                    ));
        tws_taken++;
      end

      ld_pend  = ld_cmd_valid && !ld_cmd_ready;
      bf_pend  = bf_cmd_valid && !bf_cmd_ready;
      st_pend  = st_cmd_valid && !st_cmd_ready;
      twl_pend = tw_ld_cmd_valid && !tw_ld_cmd_ready;
      tws_pend = tw_st_cmd_valid && !tw_st_cmd_ready;
      ld_prev  = ld_cmd;
      bf_prev  = bf_cmd;
      st_prev  = st_cmd;
      twl_prev = tw_ld_cmd;
      tws_prev = tw_st_cmd;

      // COMPLETIONS SEEN THIS CYCLE
      if (ld_done) begin
        int b = int'(ld_done_buffer);
        expect_true(model_phase[b] == BufLoad, "stand-in load done for a buffer not loading");
        model_phase[b] = BufCompute;
        ld_done_n++;
      end
      if (bf_done) begin
        model_phase[bf_done_buffer] = BufStore;
        bf_done_n++;
      end
      if (st_read_done) begin
        model_phase[st_read_done_buffer] = BufFree;
        model_tile[st_read_done_buffer]  = -1;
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

      // EVENTS
      // Unit events arrive in the cycle they are driven, an abort one cycle after abort_i. An
      // abort before the job runs is held to the job's first running cycle.
      arriving.delete();
      arriving_abort_cycle = -1;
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
      if (abort_prev && abort_prev_serial == job_serial && active && !cur_bad) begin
        if (c < hand_off + 3) begin
          abort_held = 1'b1;
          held_abort_cycle = abort_cycle_prev;
        end else begin
          arriving.push_back(blank_ev(EvAbort));
          arriving_abort_cycle = abort_cycle_prev;
        end
      end
      if (abort_held && c == hand_off + 3) begin
        arriving.push_back(blank_ev(EvAbort));
        arriving_abort_cycle = held_abort_cycle;
        abort_held = 1'b0;
      end
      abort_prev        = abort;
      abort_cycle_prev  = c;
      abort_prev_serial = job_serial;
      if (active && !cur_bad && !ev_taken && !record_valid && arriving.size() > 0) rank_events(c);

      // ABANDON
      if (active && ev_taken && c > ev_arrival) begin
        expect_true(abandon, "abandon_o low after the first event");
      end else begin
        expect_true(!abandon, "abandon_o without an event");
      end
      abandon_prev = abandon;

      // TILE WAIT
      // Checked one cycle late, where the lanes held no tile, or held one, for three cycles
      if (wait_checkable[1] && wait_checkable[0] && wait_checkable[2]) begin
        if (lanes_hist[0] == 0 && lanes_hist[1] == 0 && lanes_hist[2] == 0) begin
          expect_true(wait_hist[1], "perf_tile_wait_o low with no tile in the lanes");
        end else if (lanes_hist[0] > 0 && lanes_hist[1] > 0 && lanes_hist[2] > 0) begin
          expect_true(!wait_hist[1], "perf_tile_wait_o high with a tile in the lanes");
        end
      end
      if (!active) expect_true(!tile_wait, "perf_tile_wait_o without a job");

      // TILE WAIT IN EVERY JOB CYCLE
      // Every cycle from the hand-off to the record is a job cycle. A tile is in the lanes from
      // the cycle after its handshake to the cycle before its done. An abandoned tile gets no
      // done, so under abandon the lanes hold nothing once bf_idle has been high.
      if (bf_done && lane_tiles > 0) lane_tiles--;
      if (active && ev_taken && c > ev_arrival && bf_idle) lanes_drained = 1'b1;
      if (active) check_wait(c);
      if (bf_cmd_valid && bf_cmd_ready) lane_tiles++;

      // PROGRESS
      // Every stand-in answers within a few hundred cycles, so a running or queued job that
      // shows no handshake, completion, event or record for StallCycles has hung
      if ((ld_cmd_valid && ld_cmd_ready) || (bf_cmd_valid && bf_cmd_ready)
          || (st_cmd_valid && st_cmd_ready) || (tw_ld_cmd_valid && tw_ld_cmd_ready)
          || (tw_st_cmd_valid && tw_st_cmd_ready) || ld_done || bf_done || st_read_done
          || st_aw_done || st_acked || ld_event.valid || st_event.valid || record_valid
          || job_start || (job_valid && job_ready) || !(active || pending.size() > 0)) begin
        last_progress = c;
      end else if (c - last_progress >= StallCycles) begin
        expect_true(1'b0, $sformatf("no progress for %0d cycles: %s", StallCycles, stall_state()));
      end

      // RECORD
      check_record(c);

      drive_next(c);
    end
  endtask


  function automatic string stall_state();
    return $sformatf(
        "job %0d active %0d, %0d tiles, load %0d/%0d compute %0d/%0d store %0d/%0d raised/taken, dones %0d %0d %0d, acks %0d, phases %p, valid %0d%0d%0d ready %0d%0d%0d, table %0d, idle %0d%0d%0d%0d%0d",
        job_serial, active, n_tiles, ld_raised, ld_taken, bf_raised, bf_taken, st_raised, st_taken,
        ld_done_n, bf_done_n, rd_done_n, ack_n, buf_phase, ld_cmd_valid, bf_cmd_valid,
        st_cmd_valid, ld_cmd_ready, bf_cmd_ready, st_cmd_ready, tw_table_ready, ld_idle, bf_idle,
        st_idle, tw_idle, sc_idle);
  endfunction

  function automatic string wait_place(longint c);
    string place = $sformatf("S + %0d", c - hand_off);
    if (c == hand_off) place = {place, ", the hand-off cycle"};
    if (record_valid) place = {place, ", the record cycle"};
    if (bf_done) place = {place, ", a lanes done cycle"};
    if (bf_cmd_valid && bf_cmd_ready) place = {place, ", a compute handshake cycle"};
    if (ev_taken && c > ev_arrival) place = {place, ", abandoned"};
    return place;
  endfunction

  // Messages are formatted only on a mismatch, because this runs every cycle
  task automatic check_wait(longint c);
    bit none_held = (lane_tiles == 0) || lanes_drained;
    bit abandoned = ev_taken && c > ev_arrival;
    bit last_done = bf_done && lane_tiles == 0 && !lanes_drained;
    checks++;
    if (last_done) wait_last_dones++;
    if (last_done && bf_cmd_valid && bf_cmd_ready) wait_done_takes++;
    if (none_held) begin
      wait_high_cycles++;
      if (c == hand_off) wait_handoffs++;
      if (record_valid) wait_records++;
      if (lanes_drained && lane_tiles > 0) wait_drained++;
      if (bf_cmd_valid && bf_cmd_ready && lane_tiles == 0) wait_first_takes++;
      if (!tile_wait) begin
        expect_true(1'b0, $sformatf(
                    "perf_tile_wait_o low in %s with no tile in the lanes", wait_place(c)));
      end
    end else if (!abandoned) begin
      wait_low_cycles++;
      if (tile_wait) begin
        expect_true(1'b0, $sformatf(
                    "perf_tile_wait_o high in %s with %0d tiles in the lanes",
                    wait_place(c),
                    lane_tiles
                    ));
      end
    end else begin
      wait_open_cycles++;
    end
  endtask

  task automatic check_phases(longint c);
    for (int b = 0; b < NumBuffers; b++) begin
      if (active && !cur_bad && model_phase[b] == BufFree && buf_phase[b] == BufLoad
          && !(ev_taken && c > ev_arrival)) begin
        expect_true(next_load_tile < n_tiles, $sformatf(
                    "buffer %0d set to load past the last tile", b));
        model_phase[b] = BufLoad;
        model_tile[b]  = next_load_tile;
        model_cols[b]  = tile_at(next_load_tile).ld.log_cols;
        next_load_tile++;
      end
      // The record frees every buffer, in its own cycle or the next. Messages are formatted only
      // on a mismatch, because this runs every cycle.
      checks++;
      if (!(buf_phase[b] == model_phase[b] || (record_valid && buf_phase[b] == BufFree))) begin
        expect_true(1'b0, $sformatf(
                    "buffer %0d phase %0d, expected %0d", b, buf_phase[b], model_phase[b]));
      end
      if (model_phase[b] != BufFree && model_tile[b] >= 0 && model_tile[b] < n_tiles) begin
        checks++;
        if (buf_log_cols[b] != model_cols[b]) begin
          expect_true(1'b0, $sformatf(
                      "buffer %0d log_cols %0d, tile %0d has %0d",
                      b,
                      buf_log_cols[b],
                      model_tile[b],
                      model_cols[b]
                      ));
        end
      end
    end
  endtask

  // Record: the bad-descriptor record two cycles after the hand-off, any other in the first cycle
  // after two cycles with every unit idle, the last acked no later than the first of them
  task automatic check_record(longint c);
    bit lower_ok;
    bit done_ok;
    if (active && !cur_bad) begin
      done_ok  = ev_taken ? (c >= ev_arrival + 2) : (ack_n == n_tiles && ld_taken == n_tiles);
      lower_ok = done_ok && idle_hist[1] && idle_hist[2] && (last_ack_cycle <= c - 2);
      if (lower_ok && first_eligible < 0) first_eligible = c;
      if (!record_valid && first_eligible >= 0 && c > first_eligible && !late_reported) begin
        expect_true(1'b0, $sformatf(
                    "no record %0d cycles after the job could end", c - first_eligible));
        late_reported = 1'b1;
      end
    end
    if (active && cur_bad && c > hand_off + 2 && !record_valid && !late_reported) begin
      expect_true(1'b0, "no record two cycles after a bad descriptor");
      late_reported = 1'b1;
    end
    if (!record_valid) return;

    expect_true(active, "record without a job");
    if (active) begin
      ksv_ntt_record_t want;
      want        = '0;
      want.job_id = cur.desc.job_id;
      if (cur_bad) begin
        want.status = NttStatusBadDescriptor;
        expect_true(c == hand_off + 2, $sformatf(
                    "bad descriptor record %0d cycles after the hand-off", c - hand_off));
      end else begin
        expect_true(lower_ok, $sformatf(
                    "record too soon: idle %0d %0d, last ack %0d cycles ago, event %0d",
                    idle_hist[2],
                    idle_hist[1],
                    c - last_ack_cycle,
                    ev_taken
                    ));
        if (ev_taken) begin
          want = ev_record;
        end else begin
          expect_true(
              ld_taken == n_tiles && bf_taken == n_tiles && st_taken == n_tiles
                      && ld_done_n == n_tiles && bf_done_n == n_tiles && rd_done_n == n_tiles
                      && aw_n == n_tiles && ack_n == n_tiles,
              $sformatf(
              "record before the end: ld %0d bf %0d st %0d ack %0d of %0d",
              ld_taken,
              bf_taken,
              st_taken,
              ack_n,
              n_tiles
              ));
          expect_true(twl_taken == n_ld_factors && tws_taken == n_st_factors,
                      "factor commands missing at the record");
        end
      end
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
            "@%0d record of job %h: status %0d pass %0d vector %0d after %0d cycles, %0d tiles", c,
            record.job_id, record.status, record.pass, record.vector, c - hand_off, n_tiles);
      end
    end
    active = 1'b0;
    record_cycle = c;
    records++;
    // Every buffer is free after the record
    for (int b = 0; b < NumBuffers; b++) begin
      model_phase[b] = BufFree;
      model_tile[b]  = -1;
    end
    ld_work.delete();
    bf_work.delete();
    st_work.delete();
    lanes_busy = 0;
    scale_busy = 0;
    sched.delete();
    job_valid_from = c + 1 + longint'($urandom_range(job_gap_max, 0));
    // Abandoned tiles never get their done
    lane_tiles = 0;
  endtask

  // STAND-INS
  function automatic longint work_time(longint c);
    return c + longint'($urandom_range(work_max, work_min));
  endfunction

  function automatic void take_load(longint c, int tile);
    ld_work_t w;
    w.tile     = tile;
    w.factor   = tile_at(tile).ld_factor;
    w.ready_at = work_time(c);
    if (w.factor) w.ready_at += longint'($urandom_range(factor_work_max, factor_work_min));
    ld_work.push_back(w);
    if (w.factor) scale_busy++;
  endfunction

  function automatic void take_compute(longint c, int tile);
    bf_work_t w;
    w.tile     = tile;
    w.ready_at = work_time(c);
    if (bf_work.size() > 0 && bf_work[$].ready_at >= w.ready_at)
      w.ready_at = bf_work[$].ready_at + 1;
    bf_work.push_back(w);
    lanes_busy++;
  endfunction

  function automatic void take_store(longint c, int tile);
    st_work_t w;
    w.tile     = tile;
    w.factor   = tile_at(tile).st_factor;
    w.rd_at    = work_time(c);
    w.aw_at    = w.rd_at + 1 + longint'($urandom_range(work_max, 0));
    w.ack_at   = w.aw_at + 1 + longint'($urandom_range(work_max * 2, 0) + ack_extra);
    w.rd_given = 1'b0;
    w.aw_given = 1'b0;
    st_work.push_back(w);
    if (w.factor) scale_busy++;
  endfunction

  // Drops what a unit holds when it halts: the store keeps the tiles whose last AW has gone,
  // which still get their acks
  function automatic void drop_work(int unit);
    case (unit)
      UnitLoad: begin
        ld_work.delete();
      end
      UnitLanes: begin
        bf_work.delete();
        lanes_busy = 0;
      end
      UnitStore: begin
        for (int i = st_work.size() - 1; i >= 0; i--) begin
          if (!st_work[i].aw_given) st_work.delete(i);
        end
      end
      UnitTwiddle: begin
        table_building = 1'b0;
      end
      default: begin
        scale_busy = 0;
      end
    endcase
  endfunction

  task automatic drive_reset();
    ld_cmd_ready <= 1'b0;
    bf_cmd_ready <= 1'b0;
    st_cmd_ready <= 1'b0;
    tw_ld_cmd_ready <= 1'b0;
    tw_st_cmd_ready <= 1'b0;
    ld_done <= 1'b0;
    ld_done_buffer <= '0;
    bf_done <= 1'b0;
    bf_done_buffer <= '0;
    st_read_done <= 1'b0;
    st_read_done_buffer <= '0;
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
  endtask

  // Inputs for cycle c + 1
  task automatic drive_next(longint c);
    longint n = c + 1;
    bit ld_pulse, bf_pulse, rd_pulse, aw_pulse, ack_pulse;
    bit ld_busy, bf_busy, st_busy;

    // Abandon reaches every unit, each dropping its work a few cycles later
    if (abandon) begin
      for (int u = 0; u < NumUnits; u++) begin
        if (!halted[u]) begin
          halted[u]   = 1'b1;
          drain_at[u] = c + longint'($urandom_range(10, 0));
        end
      end
    end
    for (int u = 0; u < NumUnits; u++) begin
      if (halted[u] && n >= drain_at[u]) drop_work(u);
    end

    ld_done <= 1'b0;
    bf_done <= 1'b0;
    st_read_done <= 1'b0;
    st_aw_done <= 1'b0;
    st_acked <= 1'b0;
    ld_pulse  = 1'b0;
    bf_pulse  = 1'b0;
    rd_pulse  = 1'b0;
    aw_pulse  = 1'b0;
    ack_pulse = 1'b0;

    // Load: tiles with a factor finish in order, and a tile without one may pass them
    if (!halted[UnitLoad] && active) begin
      int direct = -1;
      int scaled = -1;
      foreach (ld_work[i]) begin
        if (!ld_work[i].factor && direct < 0) direct = i;
        if (ld_work[i].factor && scaled < 0 && direct < 0) scaled = i;
      end
      if (direct >= 0 && ld_work[direct].ready_at > n) direct = -1;
      if (scaled >= 0 && (ld_work[scaled].ready_at > n || !factor_taken_ld(ld_work[scaled].tile)))
        scaled = -1;
      if (direct >= 0 && scaled >= 0) begin
        if ($urandom_range(1, 0) != 0) direct = -1;
        else scaled = -1;
      end
      if (direct >= 0 || scaled >= 0) begin
        int i = (direct >= 0) ? direct : scaled;
        if (i > 0) load_overtakes++;
        ld_done <= 1'b1;
        ld_done_buffer <= buf_idx_t'(tile_buffer[ld_work[i].tile]);
        if (ld_work[i].factor) begin
          if (scale_busy > 0) scale_busy--;
          scale_tail = n + 2;
          ld_fac_done++;
        end
        ld_work.delete(i);
        ld_pulse = 1'b1;
      end
    end

    // Lanes, in order
    if (!halted[UnitLanes] && active && bf_work.size() > 0 && bf_work[0].ready_at <= n) begin
      bf_done <= 1'b1;
      bf_done_buffer <= buf_idx_t'(tile_buffer[bf_work[0].tile]);
      void'(bf_work.pop_front());
      lanes_busy--;
      bf_pulse = 1'b1;
    end

    // Store: read_done, aw_done and acked, each in tile order and each after the one before
    if (active) begin
      int rd_next = -1;
      int aw_next = -1;
      int ack_next = -1;
      foreach (st_work[i]) begin
        if (!st_work[i].rd_given && rd_next < 0) rd_next = i;
        if (st_work[i].rd_given && !st_work[i].aw_given && aw_next < 0) aw_next = i;
        if (st_work[i].aw_given && ack_next < 0) ack_next = i;
      end
      if (!halted[UnitStore] && rd_next >= 0 && st_work[rd_next].rd_at <= n
          && (!st_work[rd_next].factor || factor_taken_st(
              st_work[rd_next].tile
          ))) begin
        st_read_done <= 1'b1;
        st_read_done_buffer <= buf_idx_t'(tile_buffer[st_work[rd_next].tile]);
        st_work[rd_next].rd_given = 1'b1;
        if (st_work[rd_next].aw_at <= n) st_work[rd_next].aw_at = n + 1;
        if (st_work[rd_next].factor) begin
          if (scale_busy > 0) scale_busy--;
          scale_tail = n + 2;
          st_fac_done++;
        end
        rd_pulse = 1'b1;
      end
      // An AW already raised may complete its handshake while the store halts
      if (aw_next >= 0 && st_work[aw_next].aw_at <= n && !(halted[UnitStore] && n >= drain_at[UnitStore])) begin
        bit give = 1'b1;
        if (st_work[aw_next].tile == n_tiles - 1) begin
          // The last tile's aw_done is pinned a few cycles ahead, so that aborts can be placed
          // on either side of it
          if (last_aw_pin < 0) begin
            last_aw_pin = n + 4;
            resolve_anchor(AtLastAw, last_aw_pin);
          end
          give = (n >= last_aw_pin);
        end
        if (give) begin
          st_aw_done <= 1'b1;
          st_work[aw_next].aw_given = 1'b1;
          if (st_work[aw_next].ack_at <= n) st_work[aw_next].ack_at = n + 1;
          aw_pulse = 1'b1;
        end
      end
      if (ack_next >= 0 && st_work[ack_next].ack_at <= n) begin
        st_acked <= 1'b1;
        if (st_work[ack_next].tile == n_tiles - 1) begin
          last_ack_seen = n;
          resolve_anchor(AtLastAck, n);
        end
        st_work.delete(ack_next);
        ack_pulse = 1'b1;
      end
    end

    // Readiness: each unit holds at most in_flight tiles
    ld_cmd_ready <= ($urandom_range(
        99, 0
    ) < ready_pct) && ld_work.size() < in_flight && !halted[UnitLoad];
    bf_cmd_ready <= ($urandom_range(
        99, 0
    ) < ready_pct) && bf_work.size() < in_flight && !halted[UnitLanes];
    st_cmd_ready <= ($urandom_range(
        99, 0
    ) < ready_pct) && st_work.size() < in_flight && !halted[UnitStore];
    tw_ld_cmd_ready <= ($urandom_range(99, 0) < ready_pct);
    tw_st_cmd_ready <= ($urandom_range(99, 0) < ready_pct);

    // Twiddle table, built from a random delay after job_start and held to the next job_start
    if (job_start) begin
      tw_table_ready <= 1'b0;
      table_at = n + longint'($urandom_range(table_max, 1));
      table_building = 1'b1;
    end else if (table_building && n >= table_at) begin
      tw_table_ready <= 1'b1;
      table_building = 1'b0;
    end

    // Idle: low from the cycle after a command is taken, high with the last pulse or a cycle
    // later
    ld_busy = (ld_work.size() > 0);
    bf_busy = (bf_work.size() > 0);
    st_busy = (st_work.size() > 0);
    ld_idle <= !ld_busy && !(idle_late && ld_busy_prev);
    bf_idle <= !bf_busy && !(idle_late && bf_busy_prev);
    st_idle <= !st_busy && !(idle_late && st_busy_prev);
    ld_busy_prev = ld_busy;
    bf_busy_prev = bf_busy;
    st_busy_prev = st_busy;
    tw_idle <= !table_building && ((twl_taken == ld_fac_done && tws_taken == st_fac_done)
        || (halted[UnitTwiddle] && n >= drain_at[UnitTwiddle]));
    sc_idle <= (scale_busy == 0 && n >= scale_tail) || (halted[UnitScale] && n >= drain_at[UnitScale]);

    // Scheduled events
    ld_event <= '0;
    st_event <= '0;
    abort <= 1'b0;
    // A bad descriptor gets aborts only, which must not act on it or on the next job
    if (active && !record_valid) begin
      for (int i = sched.size() - 1; i >= 0; i--) begin
        ev_t    e = sched[i];
        longint at;
        if (e.anchor != AtStart || (cur_bad && e.kind != EvAbort)) continue;
        at = hand_off + e.at;
        if (e.kind == EvAbort && at == n) begin
          abort <= 1'b1;
          if (verbose) $display("@%0d abort of job %h", n, cur.desc.job_id);
          sched.delete(i);
        end else if (e.kind != EvAbort && at + 1 == n) begin
          drive_unit_event(c, e);
          sched.delete(i);
        end else if (at < c) begin
          sched.delete(i);
        end
      end
    end

    // Jobs, offered from a random gap after the last record and held until taken
    job_valid <= (job_valid && !job_ready && pending.size() > 0)
        || ((pending.size() > 0) && (n >= job_valid_from));
    if (pending.size() > 0) begin
      job.desc <= pending[0].desc;
      job.ctx  <= pending[0].ctx;
    end
  endtask

  // Factor commands taken for a tile, so its elements can pass the scale unit
  function automatic bit factor_taken_ld(int tile);
    return tile < twl_taken;
  endfunction

  function automatic bit factor_taken_st(int tile);
    return tile < tws_taken;
  endfunction

  // Anchored events become start-relative once their anchor is known
  function automatic void resolve_anchor(anchor_e anchor, longint cycle);
    foreach (sched[i]) begin
      if (sched[i].anchor == anchor) begin
        sched[i].at     = cycle + sched[i].at - hand_off;
        sched[i].anchor = AtStart;
      end
    end
  endfunction

  // A unit reports one event, then halts until abandon
  task automatic drive_unit_event(longint c, ev_t e);
    ksv_ntt_event_t ev;
    int             unit = (e.kind == EvRead) ? UnitLoad : UnitStore;
    if (reported[unit]) return;
    ev        = '0;
    ev.valid  = 1'b1;
    ev.code   = e.code;
    ev.resp   = e.resp;
    ev.pass   = pass_t'(e.pass);
    ev.vector = vector_t'(e.vector);
    if (e.rel_stored) begin
      int    stored = stored_by(c);
      tile_t first;
      if (stored >= n_tiles) stored = n_tiles - 1;
      first = tile_at(stored);
      ev.pass = pass_t'(first.pass);
      ev.vector = vector_t'(first.vector + e.vector_delta);
    end
    if (e.kind == EvRead) ld_event <= ev;
    else st_event <= ev;
    reported[unit] = 1'b1;
    if (!halted[unit]) begin
      halted[unit]   = 1'b1;
      drain_at[unit] = c + 1 + longint'($urandom_range(6, 0));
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
    d.context_idx  = 2'($urandom_range(int'(Cfg.NumContexts) - 1, 0));
    d.prescale_en  = pre;
    d.postscale_en = post;
    d.job_id       = job_id_t'($urandom());
    // Values below the smallest modulus that push_job draws
    d.root         = elem_t'($urandom_range(32'hffff, 1));
    d.pre_mul      = elem_t'($urandom_range(32'hffff, 1));
    d.pre_ratio    = elem_t'($urandom_range(32'hffff, 1));
    d.post_mul     = elem_t'($urandom_range(32'hffff, 1));
    d.post_ratio   = elem_t'($urandom_range(32'hffff, 1));
    return d;
  endfunction

  task automatic push_job(ksv_ntt_desc_t d, ev_t events[$] = {}, bit check = 1'b0,
                          ntt_status_e want = NttStatusOk);
    job_entry_t e;
    e.desc          = d;
    e.ctx           = '0;
    // An odd modulus of 17 to ElemWidth - 1 bits, as the preconditions ask
    e.ctx.modulus   = elem_t'({$urandom(), $urandom()}) & ((elem_t'(1) << (Cfg.ElemWidth - 1)) - 1);
    e.ctx.modulus   = e.ctx.modulus | elem_t'(32'h0001_0001);
    e.ctx.mont_ninv = {$urandom(), $urandom()};
    e.ctx.mont_one  = elem_t'($urandom_range(32'hffff, 1));
    e.events        = events;
    e.check_status  = check;
    e.want_status   = want;
    pending.push_back(e);
    jobs_pushed++;
  endtask

  task automatic wait_all();
    while (records < jobs_pushed) @(posedge clk);
    repeat (5) @(posedge clk);
  endtask

  function automatic ev_t ev_at(ev_kind_e kind, longint at, int pass, int vector);
    ev_t e;
    e = blank_ev(kind);
    e.at = at;
    e.pass = pass;
    e.vector = vector;
    e.code   = (kind == EvRead) ? NttStatusReadError : (kind == EvWrite) ? NttStatusWriteError
        : NttStatusAborted;
    e.resp = (kind == EvAbort) ?
        2'b00 : (($urandom_range(1, 0) != 0) ? AxiRespSlverr : AxiRespDecerr);
    return e;
  endfunction

  // Every k with several batch sizes and scale enables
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
      // One vector with every pair of enables, larger batches with random ones
      foreach (sizes[i]) begin
        int v = sizes[i];
        if (v > 65535 || tiles_of(k, v) > max_tiles) continue;
        if (v == 1 && all_flags) begin
          for (int flags = 0; flags < 4; flags++) push_job(make_desc(k, v, flags[0], flags[1]));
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
      ksv_ntt_desc_t d;
      if (k > MaxLog || tiles_of(k, v) > 4000) continue;
      d = make_desc(k, v, 1'b1, 1'b1);
      d.stride = addr_t'(ElemBytes) << k;
      d.src_base = 64'hffff_ffff_ffff_ffc0 - (d.stride * 2) + 64'h40;
      d.dst_base = 64'hffff_ffff_ffff_ffc0 - d.stride;
      // Vector 2 of the scratch carries in mid-region
      d.scratch_base = 64'hffff_ffff_ffff_ffc0 - (d.stride * 3)
          + ((k > 1) ? (addr_t'(ElemBytes) << (k - 1)) : addr_t'(64));
      push_job(d);
      wait_all();
      // A stride past 2^63 carries from vector 2 on
      d = make_desc(k, v, 1'b0, 1'b1);
      d.stride = 64'h8000_0000_0000_0040;
      push_job(d);
      wait_all();
    end
    expect_true(carries > 20, $sformatf("only %0d commands carried past 2^64", carries));
  endtask

  // Each descriptor check alone, with a good job behind
  task automatic case_bad();
    ksv_ntt_desc_t d;
    for (int i = 0; i < 10; i++) begin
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
        8: d.log_n = log_t'(MaxLog);
        default: d.context_idx = '1;
      endcase
      // Every context index is legal at four contexts, and k = MaxLog is legal
      if (i == 8) d.num_vectors = 1;
      if (i == 9 && int'(Cfg.NumContexts) > 3) d.log_n = 2;
      if (i == 8 && tiles_of(MaxLog, 1) > 20000) continue;
      // An abort in the check cycle or the record cycle of the bad job does nothing
      if (i < 8) begin
        push_job(d, '{ev_at(EvAbort, 1 + (i % 2), 0, 0)}, 1'b1, NttStatusBadDescriptor);
      end else begin
        push_job(d, '{}, 1'b1, bad_descriptor(d) ? NttStatusBadDescriptor : NttStatusOk);
      end
      push_job(make_desc(2, 5, 1'b0, 1'b0), '{}, 1'b1, NttStatusOk);
      wait_all();
    end
  endtask

  // Events at random cycles of random jobs
  task automatic case_events(int jobs);
    for (int j = 0; j < jobs; j++) begin
      int k = (j % 3 == 0) ? $urandom_range(TileLog, 1) : $urandom_range(TileLog + 3, TileLog + 1);
      int v = $urandom_range(5, 1);
      int_list_t m;
      int span;
      ev_t evs[$];
      if (k > MaxLog) k = MaxLog;
      m    = model_split(k);
      span = tiles_of(k, v) * 8 + 20;
      for (int i = $urandom_range(3, 1); i > 0; i--) begin
        ev_kind_e kind = ev_kind_e'($urandom_range(2, 0));
        // A unit event needs a command, so it comes after the job's first cycles
        longint   at = $urandom_range(span, (kind == EvAbort) ? 1 : 6);
        ev_t      e = ev_at(kind, at, $urandom_range(m.size() - 1, 0), $urandom_range(v - 1, 0));
        if (kind != EvAbort && $urandom_range(3, 0) == 0) begin
          e.code = NttStatusAddressRange;
          e.resp = 2'b00;
        end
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
          // Read and write at one pass and vector: the read
          evs.push_back(ev_at(EvRead, at, 0, 2));
          evs.push_back(ev_at(EvWrite, at, 0, 2));
        end
        1: begin
          // The write at a lower vector
          evs.push_back(ev_at(EvRead, at, 0, 3));
          evs.push_back(ev_at(EvWrite, at, 0, 1));
        end
        2: begin
          // The read at a lower pass, over a lower vector
          evs.push_back(ev_at(EvRead, at, 0, 3));
          evs.push_back(ev_at(EvWrite, at, 1, 0));
        end
        3: begin
          // Both errors and the abort at the first tile not stored: the read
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
          // Later events are not recorded
          evs.push_back(ev_at(EvWrite, at, 1, 3));
          evs.push_back(ev_at(EvRead, at + 1, 0, 0));
          evs.push_back(ev_at(EvAbort, at + 2, 0, 0));
        end
        7: begin
          // Abort in the job's first cycles, held until it runs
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

  // Abort in each cycle around the last tile's aw_done
  task automatic case_abort_last();
    int ks[$] = '{2, TileLog, TileLog + 1, 2 * TileLog - 1};
    work_min = 6;
    foreach (ks[i]) begin
      for (int d = -4; d <= 3; d++) begin
        ev_t e = ev_at(EvAbort, d, 0, 0);
        e.anchor = AtLastAw;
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
        e.anchor = AtLastAck;
        push_job(make_desc(ks[i], 2, 1'b1, 1'b1), '{e}, 1'b1, NttStatusOk);
        push_job(make_desc(ks[i], 3, 1'b0, 1'b0), none, 1'b1, NttStatusOk);
        wait_all();
      end
    end
  endtask

  // A write error on the job's last B arrives with its acked and must be ranked. An abort after
  // the last AW handshake is ignored, one before it ends the job first.
  task automatic case_last_b_error();
    int ks[$] = '{2, TileLog, TileLog + 1, 2 * TileLog - 1};
    foreach (ks[i]) begin
      for (int variant = 0; variant < 3; variant++) begin
        ev_t evs[$];
        ev_t e = ev_at(EvWrite, -1, 0, 0);
        e.anchor     = AtLastAck;
        e.rel_stored = 1'b1;
        evs.push_back(e);
        if (variant > 0) begin
          e = ev_at(EvAbort, (variant == 1) ? 1 : -1, 0, 0);
          e.anchor = AtLastAw;
          evs.push_back(e);
        end
        push_job(make_desc(ks[i], 3, 1'b0, 1'b1), evs, 1'b1,
                 (variant == 2) ? NttStatusAborted : NttStatusWriteError);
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

  // Pre-scaled loads made slow, so loads without a factor of the next pass finish first
  task automatic case_load_order();
    int ks[$] = '{TileLog + 1, TileLog + 2, 2 * TileLog - 1};
    factor_work_min = 20;
    factor_work_max = 60;
    work_max        = 4;
    ready_pct       = 95;
    load_overtakes  = 0;
    foreach (ks[i]) begin
      if (ks[i] > MaxLog) continue;
      for (int v = 2; v <= 4; v++) push_job(make_desc(ks[i], v, 1'b1, $urandom_range(1, 0) != 0));
      wait_all();
    end
    expect_true(load_overtakes > 0, "no load without a factor finished ahead of one with a factor");
    $display("%0d load dones out of command order", load_overtakes);
  endtask

  // Tile wait at the job's edges and with tiles in the lanes under abandon
  task automatic case_tile_wait();
    ksv_ntt_desc_t d;
    int ks[$] = '{1, 2, TileLog, TileLog + 1};
    // One tile, then a few, so the first handshake and the last done are the job's edges
    foreach (ks[i]) begin
      for (int v = 1; v <= 3; v++) push_job(make_desc(ks[i], v, 1'b0, v == 2));
      wait_all();
    end

    // One tile per unit, so a done and the next handshake meet
    ready_pct = 100;
    in_flight = 1;
    work_max  = 4;
    push_job(make_desc(TileLog, 6, 1'b0, 1'b0));
    push_job(make_desc(TileLog + 1, 2, 1'b0, 1'b0));
    wait_all();
    ready_pct = 70;
    in_flight = NumBuffers;

    // Bad descriptors, whose job is the hand-off cycle to the record
    for (int i = 0; i < 3; i++) begin
      d = make_desc(2, 2, 1'b0, 1'b0);
      d.num_vectors = '0;
      push_job(d, '{}, 1'b1, NttStatusBadDescriptor);
      push_job(make_desc(2, 2, 1'b0, 1'b0));
      wait_all();
    end

    // Slow lanes, so that tiles are in the lanes when the event is taken
    work_min = 15;
    work_max = 40;
    for (int at = 10; at <= 130; at += 8) begin
      ev_kind_e kind = (at % 3 == 0) ? EvRead : EvAbort;
      push_job(make_desc(TileLog + 1, 2, 1'b0, 1'b0), '{ev_at(kind, at, 0, 0)});
      wait_all();
    end
    work_min = 2;
    work_max = 12;

    $display(
        "tile wait: %0d cycles high, %0d low, %0d open under abandon, high at %0d hand-offs, %0d records, %0d first handshakes, %0d drained, %0d last dones, %0d of them with a handshake",
        wait_high_cycles, wait_low_cycles, wait_open_cycles, wait_handoffs,
        wait_records, wait_first_takes, wait_drained, wait_last_dones, wait_done_takes);
    expect_true(wait_handoffs > 0 && wait_records > 0 && wait_last_dones > 0 && wait_done_takes > 0
                && wait_first_takes > 0 && wait_drained > 0 && wait_low_cycles > 0,
                "an edge of perf_tile_wait_o was never reached");
  endtask

  // Reset in mid-job, then clean jobs
  task automatic case_reset();
    for (int i = 0; i < 4; i++) begin
      push_job(make_desc(TileLog + 1 + i, 3, 1'b1, 1'b1));
      repeat ($urandom_range(400, 20)) @(posedge clk);
      rst_n <= 1'b0;
      pending.delete();
      @(posedge clk);
      reset_model();
      jobs_pushed = records;
      repeat (3) @(posedge clk);
      expect_true(!record_valid && !abandon && !job_start && !any_cmd_valid() && (buf_phase == '0),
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
      push_job(make_desc(k, 3, 1'b1, 1'b1), '{e}, 1'b1, NttStatusAborted);
      wait_all();
    end
  endtask

  initial begin
    string name;
    reset_model();
    records        = 0;
    jobs_pushed    = 0;
    job_valid_from = 0;
    load_overtakes = 0;
    if (!$value$plusargs("case=%s", name)) name = "sweep";
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("work_max=%d", work_max));
    verbose = $test$plusargs("verbose");
    trace   = $test$plusargs("trace");
    void'($value$plusargs("in_flight=%d", in_flight));
    check_model_tables();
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
      "load_order": case_load_order();
      "last_b_error": case_last_b_error();
      "tile_wait": case_tile_wait();
      default: $fatal(1, "unknown case %s", name);
    endcase
    wait_all();
    $display("%0d jobs, %0d checks", records, checks);
    if (records > 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
