// Unit testbench of ksv_ntt_load with an AXI4 read memory, a tile buffer and a scale stand-in.
module tb_ksv_ntt_load;
  import ksv_ntt_pkg::*;
  import tb_ntt_xfer_pkg::*;

  function automatic ksv_ntt_cfg_t tb_cfg();
    ksv_ntt_cfg_t cfg;
`ifdef TB_TEST_CFG
    cfg = KsvNttTestCfg;
`else
    cfg = KsvNttCfg;
`endif
`ifdef TB_ONE_LANE
    cfg.NumLanes = 1;
`endif
    return cfg;
  endfunction

  localparam ksv_ntt_cfg_t Cfg = tb_cfg();
  localparam int unsigned T = Cfg.TileLog;
  localparam int unsigned W = Cfg.ElemWidth;
  localparam int unsigned WatchdogCycles = 3000000;
  localparam logic [63:0] Salt = 64'h0123_4567_89ab_cdef;

  typedef logic [W-1:0] word_t;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  ksv_ntt_xfer_cmd_t    cmd;
  logic                 cmd_valid = 1'b0;
  logic                 cmd_ready;
  ksv_pkg::axi_rd_req_t axi_req;
  ksv_pkg::axi_rd_rsp_t axi_rsp;
  buf_idx_t             wr_buffer;
  logic [1:0]           wr_en;
  logic [1:0][T-1:0]    wr_addr;
  logic [1:0][W-1:0]    wr_data;
  word_t                sc_elem;
  ksv_ntt_ld_meta_t     sc_meta;
  logic                 sc_valid;
  logic                 sc_ready;
  word_t                sc_result;
  ksv_ntt_ld_meta_t     sc_result_meta;
  logic                 sc_result_valid;
  logic                 sc_result_ready;
  logic                 done;
  buf_idx_t             done_buffer;
  ksv_ntt_event_t       event_out;
  logic                 abandon = 1'b0;
  logic                 idle;

  ksv_ntt_load #(
      .Cfg      (Cfg),
      .axi_req_t(ksv_pkg::axi_rd_req_t),
      .axi_rsp_t(ksv_pkg::axi_rd_rsp_t)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cmd_i            (cmd),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp),
      .wr_buffer_o      (wr_buffer),
      .wr_en_o          (wr_en),
      .wr_addr_o        (wr_addr),
      .wr_data_o        (wr_data),
      .sc_elem_o        (sc_elem),
      .sc_meta_o        (sc_meta),
      .sc_valid_o       (sc_valid),
      .sc_ready_i       (sc_ready),
      .sc_result_i      (sc_result),
      .sc_result_meta_i (sc_result_meta),
      .sc_result_valid_i(sc_result_valid),
      .sc_result_ready_o(sc_result_ready),
      .done_o           (done),
      .done_buffer_o    (done_buffer),
      .event_o          (event_out),
      .abandon_i        (abandon),
      .idle_o           (idle)
  );

  // CHECKING
  int unsigned     errors = 0;
  int unsigned     checks = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void expect_true(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR @%0d: %s", cycle, what);
      end
    end
  endfunction

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  // SETTINGS
  int unsigned ar_ready_pct = 100;
  int unsigned r_gap_pct = 0;
  int unsigned latency_min = 50;
  int unsigned latency_max = 50;
  int unsigned sc_ready_pct = 100;
  int unsigned sc_latency_min = 12;
  int unsigned sc_latency_max = 12;

  // EXPECTATIONS
  typedef struct {
    burst_t    burst;
    pass_t     pass;
    bit        factor;
    bit        error_beat_set;
    int unsigned error_beat;
    logic [1:0] error_resp;
  } exp_ar_t;

  typedef struct {
    buf_idx_t    buffer;
    int unsigned addr;
    bit          last;
  } exp_sc_t;

  exp_ar_t     exp_ar[$];      // bursts still to be raised, in order
  exp_sc_t     exp_sc[$];      // elements still to reach the scale unit, in order
  word_t       exp_tile[NumBuffers][int unsigned];
  bit          buf_busy[NumBuffers];
  int unsigned ar_count = 0;   // AR handshakes since the last reset
  int unsigned tiles_done = 0;
  bit          expect_event = 1'b0;
  ksv_ntt_event_t exp_event;
  longint unsigned exp_event_cycle;
  bit          event_seen = 1'b0;
  longint unsigned event_cycle;
  bit          abandoned = 1'b0;   // the current commands are dropped

  // Error injection: burst number since reset, beat inside it, response
  int          inject_burst = -1;
  int unsigned inject_beat = 0;
  logic [1:0]  inject_resp = 2'b10;

  // Register a command that the DUT has taken
  function automatic void expect_cmd(ksv_ntt_xfer_cmd_t c);
    burst_t list[$];
    bit     over_seen;
    bursts_of(c, list);
    over_seen = 1'b0;
    foreach (list[n]) begin
      if (over_seen) begin
        break;
      end
      if (burst_over(list[n])) begin
        over_seen = 1'b1;
        if (!expect_event) begin
          expect_event = 1'b1;
          exp_event = '0;
          exp_event.valid = 1'b1;
          exp_event.pass = c.pass;
          exp_event.vector = vector_t'(list[n].vector);
          exp_event.code = NttStatusAddressRange;
        end
      end else begin
        exp_ar_t x;
        x.burst = list[n];
        x.pass = c.pass;
        x.factor = c.factor;
        x.error_beat_set = 1'b0;
        x.error_beat = 0;
        x.error_resp = 2'b00;
        exp_ar.push_back(x);
      end
    end
    for (int unsigned i = 0; i < c.num_segs; i++) begin
      addr_t seg_start = c.seg_addr + c.seg_stride * i;
      for (int unsigned e = 0; e < (1 << c.seg_log); e++) begin
        int unsigned a = load_addr(c, i, e);
        elem_t       value = mem_elem(seg_start + 32 * e, Salt);
        if (c.factor) begin
          exp_sc_t s;
          s.buffer = c.buffer;
          s.addr   = a;
          s.last   = (i == c.num_segs - 1) && (e == (1 << c.seg_log) - 1);
          exp_sc.push_back(s);
          value = scale_of(value, W);
        end
        exp_tile[c.buffer][a] = value[W-1:0];
      end
    end
    buf_busy[c.buffer] = 1'b1;
  endfunction

  // AXI4 READ MEMORY
  typedef struct {
    addr_t           addr;
    int unsigned     beats;
    longint unsigned due;
    int              number;
    bit              factor;
  } pending_t;

  pending_t        pending[$];
  int unsigned     r_beat = 0;
  int unsigned     in_flight = 0;
  int unsigned     max_in_flight = 0;
  bit              ar_wait = 1'b0;
  ksv_pkg::axi_ar_t ar_last;
  bit              ar_prev_valid = 1'b0;
  bit              ar_prev_ready = 1'b0;
  bit              abandon_prev = 1'b0;
  int unsigned     ar_new_in_abandon = 0;
  int unsigned     rready_low = 0;
  bit              hold_last_ar = 1'b0;  // ARREADY low while at most one AR is expected
  bit              hold_r = 1'b0;   // no new R beat
  int unsigned     both_busy = 0;   // cycles with a scale result and an R beat together
  longint unsigned last_ar_fire = 0;
  longint unsigned last_r_error = 0;
  int unsigned     r_beats = 0;
  longint unsigned first_r = 0;
  longint unsigned last_r = 0;
  longint unsigned first_ar = 0;
  longint unsigned last_ar = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      pending.delete();
      r_beat = 0;
      in_flight = 0;
      ar_wait = 1'b0;
      ar_prev_valid = 1'b0;
      ar_prev_ready = 1'b0;
      ar_count = 0;
    end else begin
      // AR channel
      if (ar_wait) begin
        expect_true(axi_req.ar_valid && (axi_req.ar == ar_last), "AR changed before ARREADY");
      end
      // A new AR rises while abandon was high in the cycle before
      if (axi_req.ar_valid && (!ar_prev_valid || ar_prev_ready) && abandon_prev) begin
        ar_new_in_abandon++;
      end
      if (event_seen && axi_req.ar_valid && (!ar_prev_valid || ar_prev_ready)
          && (cycle >= event_cycle + 2)) begin
        expect_true(1'b0, "AR raised from the third cycle after the event cycle");
      end
      ar_wait = axi_req.ar_valid && !axi_rsp.ar_ready;
      ar_last = axi_req.ar;
      ar_prev_valid = axi_req.ar_valid;
      ar_prev_ready = axi_rsp.ar_ready;
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        pending_t p;
        p.factor = 1'b0;
        expect_true(exp_ar.size() != 0, $sformatf("unexpected AR at %h", axi_req.ar.addr));
        if (exp_ar.size() != 0) begin
          exp_ar_t x;
          x = exp_ar.pop_front();
          expect_true(axi_req.ar.addr == x.burst.addr[63:0],
                      $sformatf("ARADDR %h, expected %h", axi_req.ar.addr, x.burst.addr[63:0]));
          expect_true(int'(axi_req.ar.len) == x.burst.beats - 1,
                      $sformatf("ARLEN %0d, expected %0d", axi_req.ar.len, x.burst.beats - 1));
          p.factor = x.factor;
        end
        expect_true(axi_req.ar.size == 3'd6 && axi_req.ar.burst == 2'b01 && axi_req.ar.id == '0
                    && axi_req.ar.cache == '0 && axi_req.ar.prot == '0, "AR attributes");
        expect_true(int'(axi_req.ar.addr[9:6]) + int'(axi_req.ar.len) < 16,
                    "AR crosses a 1 KiB boundary");
        p.addr = axi_req.ar.addr;
        p.beats = int'(axi_req.ar.len) + 1;
        p.due = cycle + 64'($urandom_range(latency_max, latency_min));
        p.number = int'(ar_count);
        pending.push_back(p);
        ar_count++;
        in_flight++;
        if (in_flight > max_in_flight) begin
          max_in_flight = in_flight;
        end
        expect_true(in_flight <= Cfg.ReadBursts, "more bursts in flight than ReadBursts");
        if (first_ar == 0) begin
          first_ar = cycle;
        end
        last_ar = cycle;
        last_ar_fire = cycle;
      end
      abandon_prev = abandon;

      // R channel, in order for one ID
      if (axi_rsp.r_valid && !axi_req.r_ready) begin
        rready_low++;
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        r_beats++;
        if (first_r == 0) begin
          first_r = cycle;
        end
        last_r = cycle;
        if (axi_rsp.r.resp[1] && !event_seen && !abandon) begin
          // An R error ranks before an address error of the same cycle
          expect_event = 1'b1;
          exp_event = '0;
          exp_event_cycle = cycle + 1;
          last_r_error = cycle;
        end
        if (r_beat + 1 == pending[0].beats) begin
          void'(pending.pop_front());
          r_beat = 0;
          in_flight--;
        end else begin
          r_beat++;
        end
      end
      if (!axi_rsp.r_valid || axi_req.r_ready) begin
        if (!hold_r && (pending.size() != 0) && (pending[0].due <= cycle + 1)
            && ($urandom_range(99) >= r_gap_pct)) begin
          ksv_pkg::axi_r_t r;
          int unsigned     beat;
          addr_t           beat_addr;
          beat = r_beat;
          beat_addr = pending[0].addr + 64 * beat;
          r = '0;
          r.data = {mem_elem(beat_addr + 32, Salt), mem_elem(beat_addr, Salt)};
          r.last = (beat + 1 == pending[0].beats);
          r.resp = ($urandom_range(7) == 0) ? 2'b01 : 2'b00;
          if ((pending[0].number == inject_burst) && (beat == inject_beat)) begin
            r.resp = inject_resp;
          end
          axi_rsp.r <= r;
          axi_rsp.r_valid <= 1'b1;
        end else begin
          axi_rsp.r_valid <= 1'b0;
        end
      end
      axi_rsp.ar_ready <= !(hold_last_ar && exp_ar.size() <= 1)
                          && ($urandom_range(99) < ar_ready_pct);
      if (sc_result_valid && axi_rsp.r_valid && (pending.size() != 0) && !pending[0].factor) begin
        both_busy++;
      end
    end
  end

  // An error beat sets the expected event from the head burst's command, kept here
  int unsigned err_pass;
  int unsigned err_vector;

  // SCALE STAND-IN
  typedef struct {
    word_t            data;
    ksv_ntt_ld_meta_t meta;
    longint unsigned  due;
  } scale_job_t;

  scale_job_t sc_pipe[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_ready <= 1'b0;
      sc_result_valid <= 1'b0;
      sc_pipe.delete();
    end else begin
      if (sc_valid && sc_ready) begin
        scale_job_t j;
        expect_true(!abandon, "element sent to the scale unit under abandon");
        expect_true(exp_sc.size() != 0, "unexpected element to the scale unit");
        if (exp_sc.size() != 0) begin
          exp_sc_t s;
          s = exp_sc.pop_front();
          expect_true(sc_meta.buffer == s.buffer && int'(sc_meta.addr) == s.addr
                      && sc_meta.tile_last == s.last,
                      $sformatf("scale meta buffer %0d addr %0d last %0d, expected %0d %0d %0d",
                                sc_meta.buffer, sc_meta.addr, sc_meta.tile_last, s.buffer, s.addr,
                                s.last));
        end
        j.data = word_t'(scale_of(elem_t'(sc_elem), W));
        j.meta = sc_meta;
        j.due  = cycle + 64'($urandom_range(sc_latency_max, sc_latency_min));
        sc_pipe.push_back(j);
      end
      // The scale unit drops its results under abandon
      if (abandon) begin
        sc_pipe.delete();
      end
      expect_true(sc_result_ready, "sc_result_ready low");
      if ((sc_pipe.size() != 0) && (sc_pipe[0].due <= cycle)) begin
        scale_job_t j;
        j = sc_pipe.pop_front();
        sc_result <= j.data;
        sc_result_meta <= j.meta;
        sc_result_valid <= 1'b1;
      end else begin
        sc_result_valid <= 1'b0;
      end
      sc_ready <= ($urandom_range(99) < sc_ready_pct);
    end
  end

  // TILE BUFFER
  always @(posedge clk) begin
    if (rst_n) begin
      if (abandon) begin
        expect_true(wr_en == '0, "buffer write under abandon");
        expect_true(!done, "done under abandon");
      end
      if (wr_en[1]) begin
        expect_true(wr_en[0] && wr_addr[0] != wr_addr[1], "two writes to one address");
      end
      for (int p = 0; p < 2; p++) begin
        if (wr_en[p]) begin
          int unsigned a;
          a = int'(wr_addr[p]);
          expect_true(buf_busy[wr_buffer], $sformatf("write to idle buffer %0d", wr_buffer));
          expect_true(exp_tile[wr_buffer].exists(a),
                      $sformatf("write to buffer %0d address %0d not expected or twice", wr_buffer,
                                a));
          if (exp_tile[wr_buffer].exists(a)) begin
            expect_true(wr_data[p] == exp_tile[wr_buffer][a],
                        $sformatf("buffer %0d address %0d data %h, expected %h", wr_buffer, a,
                                  wr_data[p], exp_tile[wr_buffer][a]));
            exp_tile[wr_buffer].delete(a);
          end
        end
      end
      if (done) begin
        expect_true(buf_busy[done_buffer] && exp_tile[done_buffer].size() == 0,
                    $sformatf("done for buffer %0d with %0d elements missing", done_buffer,
                              exp_tile[done_buffer].size()));
        buf_busy[done_buffer] = 1'b0;
        tiles_done++;
      end
    end
  end

  // EVENTS AND THE SEQUENCER
  // Abandon rises the cycle after the event is seen and holds until the unit has been idle
  // for two cycles.
  always @(posedge clk) begin
    if (rst_n && event_out.valid) begin
      expect_true(!event_seen, "second event of a job");
      expect_true(expect_event, $sformatf("unexpected event code %0d", event_out.code));
      if (expect_event && !event_seen) begin
        if (exp_event.code == NttStatusAddressRange) begin
          expect_true(event_out == exp_event,
                      $sformatf("event pass %0d vector %0d code %0d, expected %0d %0d %0d",
                                event_out.pass, event_out.vector, event_out.code, exp_event.pass,
                                exp_event.vector, exp_event.code));
        end else begin
          expect_true(event_out.code == NttStatusReadError && event_out.resp == inject_resp
                      && int'(event_out.pass) == err_pass && int'(event_out.vector) == err_vector,
                      $sformatf("read error event pass %0d vector %0d code %0d resp %0d",
                                event_out.pass, event_out.vector, event_out.code, event_out.resp));
          expect_true(cycle == exp_event_cycle, "read error event not one cycle after the beat");
        end
      end
      event_seen  = 1'b1;
      event_cycle = cycle;
    end
  end

  bit          withdrawn = 1'b0;
  int unsigned withdrawals = 0;

  task automatic run_abandon();
    int unsigned idle_cycles = 0;
    @(negedge clk);
    abandon = 1'b1;
    // The sequencer withdraws an offered command in the cycle abandon rises, or lets it go
    if (cmd_valid && ($urandom_range(1) == 0)) begin
      cmd_valid = 1'b0;
      withdrawn = 1'b1;
      withdrawals++;
    end
    while (idle_cycles < 2) begin
      @(negedge clk);
      idle_cycles = idle ? idle_cycles + 1 : 0;
    end
    expect_true(pending.size() == 0, "idle with reads outstanding");
    abandon = 1'b0;
    withdrawn = 1'b0;
    abandoned = 1'b0;
    exp_ar.delete();
    exp_sc.delete();
    for (int b = 0; b < NumBuffers; b++) begin
      exp_tile[b].delete();
      buf_busy[b] = 1'b0;
    end
    expect_event = 1'b0;
    event_seen = 1'b0;
    @(negedge clk);
  endtask

  // COMMANDS
  buf_idx_t next_buffer = '0;

  task automatic send(input ksv_ntt_xfer_cmd_t c);
    while (buf_busy[c.buffer]) begin
      @(negedge clk);
    end
    cmd = c;
    cmd_valid = 1'b1;
    @(posedge clk);
    while (!cmd_ready && !withdrawn) begin
      @(posedge clk);
    end
    if (!withdrawn) begin
      expect_cmd(c);
    end
    withdrawn = 1'b0;
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd = 'x;
  endtask

  function automatic buf_idx_t take_buffer();
    buf_idx_t b = next_buffer;
    next_buffer = (next_buffer == buf_idx_t'(NumBuffers - 1)) ? '0 : next_buffer + 1'b1;
    return b;
  endfunction

  task automatic wait_quiet(input int unsigned limit);
    int unsigned n = 0;
    while (!(idle && exp_ar.size() == 0 && pending.size() == 0 && sc_pipe.size() == 0
             && !buf_busy[0] && !buf_busy[1] && !buf_busy[2]) && n < limit) begin
      @(negedge clk);
      n++;
    end
    expect_true(n < limit, "unit did not finish its commands");
    expect_true(exp_sc.size() == 0, "elements never reached the scale unit");
    repeat (3) @(negedge clk);
    expect_true(idle, "idle low at the end");
  endtask

  bit stop = 1'b0;
  int unsigned sent_count = 0;  // commands started by random_traffic

  task automatic random_traffic(input int unsigned count, input int unsigned factor_pct,
                                input int unsigned max_stride_kib);
    for (int unsigned n = 0; n < count && !stop; n++) begin
      ksv_ntt_xfer_cmd_t c;
      c = random_cmd(T, take_buffer(), $urandom_range(99) < factor_pct, max_stride_kib);
      send(c);
      sent_count++;
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    abandon = 1'b0;
    cmd_valid = 1'b0;
    repeat (3) @(negedge clk);
    exp_ar.delete();
    exp_sc.delete();
    for (int b = 0; b < NumBuffers; b++) begin
      exp_tile[b].delete();
      buf_busy[b] = 1'b0;
    end
    expect_event = 1'b0;
    event_seen = 1'b0;
    inject_burst = -1;
    rst_n = 1'b1;
    @(negedge clk);
    expect_true(!axi_req.ar_valid && wr_en == '0 && !done && !event_out.valid && !sc_valid,
                "outputs out of reset");
    expect_true(idle && cmd_ready && axi_req.r_ready, "idle out of reset");
  endtask

  // Single-beat bursts at the tile's full count of segments
  function automatic ksv_ntt_xfer_cmd_t single_beat_cmd(buf_idx_t buffer);
    ksv_ntt_xfer_cmd_t c;
    c = random_cmd(T, buffer, 1'b0, 1);
    c.column_layout = 1'b0;
    c.log_rows = shape_t'(T - 1);
    c.log_cols = 1;
    c.seg_log = 1;
    c.num_segs = count_t'(1 << (T - 1));
    c.seg_stride = addr_t'($urandom_range(40, 1)) << 6;
    return c;
  endfunction

  // MODES
  string mode;
  int unsigned seed;

  task automatic mode_random(input int unsigned factor_pct);
    ar_ready_pct = 70;
    r_gap_pct = 20;
    latency_min = 50;
    latency_max = 300;
    sc_ready_pct = 60;
    sc_latency_min = 8;
    sc_latency_max = 40;
    random_traffic(30, factor_pct, 8);
    wait_quiet(2000000);
  endtask

  task automatic mode_rate_ar();
    longint unsigned span;
    ar_ready_pct = 100;
    latency_min = 40;
    latency_max = 40;
    first_ar = 0;
    for (int n = 0; n < NumBuffers; n++) begin
      send(single_beat_cmd(take_buffer()));
    end
    wait_quiet(200000);
    span = last_ar - first_ar + 1;
    $display("rate_ar: %0d ARs in %0d cycles", ar_count, span);
    expect_true(span == longint'(ar_count), "single-beat bursts not raised one per cycle");
  endtask

  task automatic mode_rate_r();
    longint unsigned span;
    ar_ready_pct = 100;
    r_gap_pct = 0;
    latency_min = 60;
    latency_max = 60;
    first_r = 0;
    r_beats = 0;
    for (int n = 0; n < NumBuffers; n++) begin
      ksv_ntt_xfer_cmd_t c = random_cmd(T, take_buffer(), 1'b0, 2);
      send(c);
    end
    wait_quiet(200000);
    span = last_r - first_r + 1;
    $display("rate_r: %0d beats in %0d cycles, RREADY low %0d", r_beats, span, rready_low);
    expect_true(rready_low == 0, "RREADY low without factor");
    // The memory holds a beat back only for a burst not yet due
    expect_true(r_beats * 100 >= span * 95, "R beats below one per cycle");
  endtask

  task automatic mode_rate_factor();
    longint unsigned span;
    ar_ready_pct = 100;
    latency_min = 60;
    latency_max = 60;
    sc_ready_pct = 100;
    sc_latency_min = 36;
    sc_latency_max = 36;
    first_r = 0;
    r_beats = 0;
    for (int n = 0; n < NumBuffers; n++) begin
      send(random_cmd(T, take_buffer(), 1'b1, 2));
    end
    wait_quiet(400000);
    span = last_r - first_r + 1;
    $display("rate_factor: %0d beats in %0d cycles", r_beats, span);
    expect_true(r_beats * 200 >= span * 95, "factor beats below one every two cycles");
  endtask

  // A command whose segments run past 2^64
  task automatic mode_range(input bit carry_in);
    ksv_ntt_xfer_cmd_t c;
    ar_ready_pct = 80;
    latency_min = 50;
    latency_max = 150;
    send(random_cmd(T, take_buffer(), 1'b0, 4));
    c = random_cmd(T, take_buffer(), $urandom_range(1), 4);
    if (carry_in) begin
      c.addr_carry = 1'b1;
    end else begin
      // Segment j starts at or just below 2^64
      int unsigned j = $urandom_range(c.num_segs - 1);
      addr_t offset = addr_t'($urandom_range((1 << c.seg_log) / 2 - 1)) << 6;
      c.seg_addr = addr_t'(0) - c.seg_stride * addr_t'(j) - offset;
    end
    send(c);
    wait_event(200000);
    expect_true(event_seen, "no address range event");
    expect_true(exp_ar.size() == 0, "bursts below 2^64 not raised before the event");
    run_abandon();
    // The unit runs again after the job
    random_traffic(4, 50, 4);
    wait_quiet(400000);
  endtask

  // Read error on a random beat of a random burst of the second tile
  task automatic mode_read_error();
    burst_t list0[$];
    burst_t list1[$];
    ksv_ntt_xfer_cmd_t c0;
    ksv_ntt_xfer_cmd_t c1;
    int unsigned pick;
    ar_ready_pct = 80;
    r_gap_pct = 10;
    latency_min = 50;
    latency_max = 200;
    sc_ready_pct = 70;
    c0 = random_cmd(T, take_buffer(), $urandom_range(1), 4);
    c1 = random_cmd(T, take_buffer(), $urandom_range(1), 4);
    bursts_of(c0, list0);
    bursts_of(c1, list1);
    pick = $urandom_range(list1.size() - 1);
    inject_burst = list0.size() + pick;
    inject_beat = $urandom_range(list1[pick].beats - 1);
    inject_resp = $urandom_range(1) ? 2'b10 : 2'b11;
    err_pass = c1.pass;
    err_vector = list1[pick].vector;
    send(c0);
    send(c1);
    send(random_cmd(T, take_buffer(), $urandom_range(1), 4));
    wait_event(400000);
    expect_true(event_seen, "no read error event");
    run_abandon();
    inject_burst = -1;
    random_traffic(4, 50, 4);
    wait_quiet(400000);
  endtask

  task automatic wait_event(input int unsigned limit);
    int unsigned n = 0;
    while (!event_seen && n < limit) begin
      @(negedge clk);
      n++;
    end
  endtask

  // Scaled results of a tile meet the direct beats of the next. The results take the
  // write ports and the beats wait, so no cycle writes two buffers.
  task automatic mode_overlap();
    ar_ready_pct = 100;
    latency_min = 20;
    latency_max = 20;
    sc_ready_pct = 100;
    sc_latency_min = 40;
    sc_latency_max = 40;
    both_busy = 0;
    send(random_cmd(T, take_buffer(), 1'b1, 2));
    send(random_cmd(T, take_buffer(), 1'b0, 2));
    send(random_cmd(T, take_buffer(), 1'b0, 2));
    wait_quiet(400000);
    $display("overlap: %0d cycles with a scale result and an R beat", both_busy);
    expect_true(both_busy > 0, "scaled results never met direct beats");
  endtask

  // An R error and the address error of the next burst in one cycle: the raised burst ranks
  // first. The last good AR and the read data are held, then released together.
  function automatic ksv_ntt_xfer_cmd_t two_burst_cmd(buf_idx_t buffer);
    ksv_ntt_xfer_cmd_t c;
    c = random_cmd(T, buffer, 1'b0, 1);
    c.column_layout = 1'b0;
    c.log_rows = 1;
    c.log_cols = 3;
    c.seg_log = 3;
    c.num_segs = 2;
    c.seg_addr[9:0] = '0;
    c.seg_stride = 64'd1024;
    return c;
  endfunction

  task automatic mode_rank();
    ksv_ntt_xfer_cmd_t c0;
    ksv_ntt_xfer_cmd_t c1;
    ar_ready_pct = 100;
    latency_min = 10;
    latency_max = 10;
    c0 = two_burst_cmd(take_buffer());
    c1 = random_cmd(T, take_buffer(), 1'b0, 2);
    c1.addr_carry = 1'b1;
    inject_burst = 0;
    inject_beat = 0;
    inject_resp = 2'b10;
    err_pass = c0.pass;
    err_vector = c0.vector;
    hold_r = 1'b1;
    hold_last_ar = 1'b1;
    send(c0);
    send(c1);
    repeat (30) @(negedge clk);
    expect_true(axi_req.ar_valid && exp_ar.size() == 1, "second AR not waiting");
    hold_last_ar = 1'b0;
    hold_r = 1'b0;
    wait_event(2000);
    expect_true(event_seen, "no event");
    expect_true(last_ar_fire == last_r_error, "AR handshake and error beat not in one cycle");
    run_abandon();
    inject_burst = -1;
    random_traffic(3, 50, 2);
    wait_quiet(400000);
  endtask

  // Traffic stops at a random point, and abandon or reset follows while its bursts are out
  task automatic traffic_then_stop();
    stop = 1'b0;
    fork
      random_traffic(6, 50, 4);
      begin
        repeat ($urandom_range(2000, 100)) @(negedge clk);
        stop = 1'b1;
      end
    join
    stop = 1'b0;
    repeat ($urandom_range(200)) @(negedge clk);
  endtask

  task automatic mode_abandon();
    ar_ready_pct = 70;
    r_gap_pct = 20;
    latency_min = 50;
    latency_max = 300;
    sc_ready_pct = 60;
    // Abandon rises while commands are still being sent and bursts wait to be raised
    ar_new_in_abandon = 0;
    for (int round = 0; round < 4; round++) begin
      stop = 1'b0;
      fork
        random_traffic(8, 50, 4);
        begin
          // A few cycles after a command, while its bursts are being raised
          int unsigned start = sent_count + $urandom_range(5, 1);
          while (sent_count < start) begin
            @(negedge clk);
          end
          repeat ($urandom_range(12)) @(negedge clk);
          stop = 1'b1;
          run_abandon();
        end
      join
      stop = 1'b0;
      wait_quiet(400000);
    end
    expect_true(ar_new_in_abandon == 0, "AR raised under abandon");
    random_traffic(4, 50, 4);
    wait_quiet(400000);
    $display("abandon: %0d offered commands withdrawn", withdrawals);
  endtask

  task automatic mode_reset();
    ar_ready_pct = 70;
    r_gap_pct = 20;
    latency_min = 50;
    latency_max = 300;
    sc_ready_pct = 60;
    traffic_then_stop();
    reset_dut();
    random_traffic(6, 50, 4);
    wait_quiet(400000);
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) begin
      mode = "random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cmd = '0;
    reset_dut();
    case (mode)
      "smoke": begin
        random_traffic(6, 0, 2);
        wait_quiet(400000);
      end
      "random":      mode_random(0);
      "factor":      mode_random(100);
      "mixed":       mode_random(50);
      "rate_ar":     mode_rate_ar();
      "rate_r":      mode_rate_r();
      "rate_factor": mode_rate_factor();
      "range":       mode_range(1'b0);
      "range_carry": mode_range(1'b1);
      "read_error":  mode_read_error();
      "abandon":     mode_abandon();
      "reset":       mode_reset();
      "overlap":     mode_overlap();
      "rank":        mode_rank();
      default: expect_true(1'b0, {"unknown mode ", mode});
    endcase
    $display("%0d checks, %0d errors, %0d tiles, %0d bursts, at most %0d in flight", checks,
             errors, tiles_done, ar_count, max_in_flight);
    if (errors == 0 && checks > 100 && tiles_done > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
