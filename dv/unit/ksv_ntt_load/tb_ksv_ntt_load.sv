// Unit testbench of ksv_ntt_load against a transfer model, with an AXI4 read memory and stand-ins.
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

  function automatic bit check(bit ok);
    checks++;
    if (!ok) begin
      errors++;
    end
    return ok;
  endfunction

  function automatic void report(string what);
    if (errors < 20) begin
      $display("ERROR @%0d: %s", cycle, what);
    end
  endfunction

  function automatic void expect_true(bit ok, string what);
    if (!check(ok)) begin
      report(what);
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
  int unsigned sc_result_hold_pct = 0;  // chance that a scale result waits a cycle more

  // MODEL STATE
  // A beat is named by its burst serial and its index, serial * 16 + beat
  typedef struct {
    xfer_burst_t burst;
    int unsigned serial;
    bit          factor;
  } exp_ar_t;

  typedef struct {
    word_t       value;
    int unsigned beat_key;
  } exp_elem_t;

  typedef struct {
    buf_idx_t    buffer;
    int unsigned pos;
    bit          last;
    word_t       elem;
    int unsigned beat_key;
  } exp_sc_t;

  exp_ar_t         exp_ar[$];                       // bursts still to be raised, in order
  exp_sc_t         exp_sc[$];                       // elements still to reach the scale unit
  exp_elem_t       exp_tile[NumBuffers][int unsigned];
  bit              buf_busy[NumBuffers];
  longint unsigned beat_cycle[int unsigned];        // R handshake cycle of every beat
  int unsigned     next_serial = 0;
  int unsigned     next_factor = 0;                 // factor index of the next scaled element
  int unsigned     tiles_done = 0;
  int unsigned     tiles_taken = 0;

  // First event of the job
  bit              resp_err_set = 1'b0;
  longint unsigned resp_err_cycle = 0;
  ksv_ntt_event_t  resp_err_event;
  bit              event_seen = 1'b0;
  int              rise_after_event = -1;  // latest burst raised, in cycles after an event cycle
  longint unsigned event_cycle = 0;                 // cycle the event was reported in
  longint unsigned last_ar_hs = 0;

  // Error injection: burst serial, beat inside it, response
  int              inject_serial = -1;
  int unsigned     inject_beat = 0;
  logic [1:0]      inject_resp = AxiRespSlverr;

  function automatic word_t low_word(elem_t value);
    return value[W-1:0];
  endfunction

  // A command the DUT has taken
  function automatic void expect_cmd(ksv_ntt_xfer_cmd_t c);
    xfer_t       x;
    int unsigned serial0;
    bit          cut;
    build_xfer(c, 1'b0, x);
    serial0 = next_serial;
    next_serial += x.bursts.size();

    // Bursts up to the first one past 2^64, which is never raised
    cut = 1'b0;
    foreach (x.bursts[n]) begin
      if (!cut) begin
        exp_ar_t a;
        a.burst = x.bursts[n];
        a.serial = serial0 + n;
        a.factor = c.factor;
        exp_ar.push_back(a);
        cut = x.bursts[n].over;
      end
    end

    // Landing place and value of every element
    foreach (x.elems[n]) begin
      exp_elem_t el;
      elem_t     source;
      source = mem_elem(x.elems[n].addr[63:0], Salt);
      el.beat_key = (serial0 + x.elems[n].burst) * 16 + x.elems[n].beat;
      el.value = low_word(source);
      if (c.factor) begin
        exp_sc_t s;
        s.buffer = c.buffer;
        s.pos = x.elems[n].tile_pos;
        s.last = (n == x.elems.size() - 1);
        s.elem = low_word(source);
        s.beat_key = el.beat_key;
        exp_sc.push_back(s);
        el.value = low_word(scaled(elem_t'(s.elem), next_factor, Salt, W));
        next_factor++;
      end
      expect_true(!exp_tile[c.buffer].exists(x.elems[n].tile_pos), "model places two elements");
      exp_tile[c.buffer][x.elems[n].tile_pos] = el;
    end
    buf_busy[c.buffer] = 1'b1;
    tiles_taken++;
  endfunction

  function automatic int unsigned raisable();
    int unsigned n = 0;
    foreach (exp_ar[k]) begin
      if (!exp_ar[k].burst.over) begin
        n++;
      end
    end
    return n;
  endfunction

  // The beat of an element was received, and not after the unit reported its event
  function automatic void check_beat(int unsigned key, string what);
    expect_true(beat_cycle.exists(key), {what, " before its R beat"});
    if (beat_cycle.exists(key) && event_seen) begin
      expect_true(beat_cycle[key] <= event_cycle, {what, " from a beat after the event"});
    end
  endfunction

  // AXI4 READ MEMORY
  typedef struct {
    byte_addr_t      addr;
    int unsigned     beats;
    longint unsigned due;
    int unsigned     serial;
    int unsigned     pass;
    int unsigned     vector;
    bit              factor;
  } pending_t;

  pending_t        pending[$];
  int unsigned     r_beat = 0;
  int unsigned     max_in_flight = 0;
  int unsigned     ar_count = 0;
  bit              ar_wait = 1'b0;
  ksv_pkg::axi_ar_t ar_last;
  bit              ar_prev_valid = 1'b0;
  bit              ar_prev_ready = 1'b0;
  bit              abandon_prev = 1'b0;
  int unsigned     rready_low = 0;
  bit              hold_last_ar = 1'b0;  // ARREADY low while at most one AR is expected
  bit              hold_r = 1'b0;        // no new R beat
  int unsigned     both_busy = 0;        // cycles with a scale result and a direct R beat
  longint unsigned last_r_error = 0;
  int unsigned     r_beats = 0;
  longint unsigned first_r = 0;
  longint unsigned last_r = 0;
  longint unsigned first_ar = 0;
  longint unsigned last_ar = 0;
  int unsigned     cmds_while_reading = 0;
  int unsigned     beats_after_event = 0;  // beats whose data must be dropped

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      axi_rsp.r_valid <= 1'b0;
      pending.delete();
      r_beat = 0;
      ar_wait = 1'b0;
      ar_prev_valid = 1'b0;
      ar_prev_ready = 1'b0;
    end else begin
      // AR channel
      if (ar_wait) begin
        expect_true(axi_req.ar_valid && (axi_req.ar == ar_last), "AR changed before ARREADY");
      end
      if (axi_req.ar_valid && (!ar_prev_valid || ar_prev_ready)) begin
        expect_true(!abandon_prev, "AR raised under abandon");
        if (event_seen) begin
          expect_true(cycle < event_cycle + 2, "AR raised from the third cycle after the event");
          if (int'(cycle - event_cycle) + 1 > rise_after_event) begin
            rise_after_event = int'(cycle - event_cycle) + 1;
          end
        end
      end
      ar_wait = axi_req.ar_valid && !axi_rsp.ar_ready;
      ar_last = axi_req.ar;
      ar_prev_valid = axi_req.ar_valid;
      ar_prev_ready = axi_rsp.ar_ready;

      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        pending_t p;
        p.addr = byte_addr_t'(axi_req.ar.addr);
        p.beats = int'(axi_req.ar.len) + 1;
        p.due = cycle + 64'($urandom_range(latency_max, latency_min));
        p.serial = 0;
        p.pass = 0;
        p.vector = 0;
        p.factor = 1'b0;
        if (!check(exp_ar.size() != 0 && !exp_ar[0].burst.over)) begin
          report($sformatf("unexpected AR at %h", axi_req.ar.addr));
        end
        if (exp_ar.size() != 0 && !exp_ar[0].burst.over) begin
          exp_ar_t a;
          a = exp_ar.pop_front();
          if (!check(axi_req.ar.addr == a.burst.addr[63:0])) begin
            report($sformatf("ARADDR %h, expected %h", axi_req.ar.addr, a.burst.addr[63:0]));
          end
          if (!check(int'(axi_req.ar.len) + 1 == a.burst.beats)) begin
            report($sformatf("ARLEN %0d, expected %0d", axi_req.ar.len, a.burst.beats - 1));
          end
          p.serial = a.serial;
          p.pass = a.burst.pass;
          p.vector = a.burst.vector;
          p.factor = a.factor;
        end
        expect_true(axi_req.ar.size == AxiSizeBeat && axi_req.ar.burst == AxiBurstIncr
                    && axi_req.ar.id == '0 && axi_req.ar.cache == '0 && axi_req.ar.prot == '0,
                    "AR attributes");
        expect_true((p.addr % BeatBytes) == 0, "ARADDR not beat aligned");
        expect_true((p.addr / SplitBytes) == ((p.addr + p.beats * BeatBytes - 1) / SplitBytes),
                    "AR crosses a 1 KiB boundary");
        expect_true((p.addr / PageBytes) == ((p.addr + p.beats * BeatBytes - 1) / PageBytes),
                    "AR crosses a 4 KiB boundary");
        pending.push_back(p);
        ar_count++;
        if (pending.size() > max_in_flight) begin
          max_in_flight = pending.size();
        end
        expect_true(pending.size() <= Cfg.ReadBursts, "more bursts in flight than ReadBursts");
        if (first_ar == 0) begin
          first_ar = cycle;
        end
        last_ar = cycle;
        last_ar_hs = cycle;
      end

      // R channel, in order for one ID. The dropping under abandon needs RREADY high.
      if (abandon && abandon_prev) begin
        expect_true(axi_req.r_ready, "RREADY low under abandon");
      end
      abandon_prev = abandon;
      if (axi_rsp.r_valid && !axi_req.r_ready) begin
        rready_low++;
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        r_beats++;
        if (first_r == 0) begin
          first_r = cycle;
        end
        last_r = cycle;
        beat_cycle[pending[0].serial*16+r_beat] = cycle;
        if (event_seen && cycle > event_cycle) begin
          beats_after_event++;
        end
        if (axi_rsp.r.resp[1] && !event_seen && !resp_err_set && !abandon) begin
          resp_err_set = 1'b1;
          resp_err_cycle = cycle;
          resp_err_event = '0;
          resp_err_event.valid = 1'b1;
          resp_err_event.pass = pass_t'(pending[0].pass);
          resp_err_event.vector = vector_t'(pending[0].vector);
          resp_err_event.code = NttStatusReadError;
          resp_err_event.resp = axi_rsp.r.resp;
          last_r_error = cycle;
        end
        if (r_beat + 1 == pending[0].beats) begin
          void'(pending.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (!axi_rsp.r_valid || axi_req.r_ready) begin
        if (!hold_r && (pending.size() != 0) && (pending[0].due <= cycle + 1)
            && ($urandom_range(99) >= r_gap_pct)) begin
          ksv_pkg::axi_r_t r;
          logic [63:0]     beat_addr;
          beat_addr = pending[0].addr[63:0] + 64'(BeatBytes * r_beat);
          r = '0;
          r.data = {mem_elem(beat_addr + 64'(ElemStep), Salt), mem_elem(beat_addr, Salt)};
          r.last = (r_beat + 1 == pending[0].beats);
          r.resp = ($urandom_range(7) == 0) ? 2'b01 : AxiRespOkay;
          if ((int'(pending[0].serial) == inject_serial) && (r_beat == inject_beat)) begin
            r.resp = inject_resp;
          end
          axi_rsp.r <= r;
          axi_rsp.r_valid <= 1'b1;
        end else begin
          axi_rsp.r_valid <= 1'b0;
        end
      end
      begin
        bit allow;
        allow = ($urandom_range(99) < ar_ready_pct);
        if (hold_last_ar && raisable() <= 1) begin
          allow = 1'b0;
        end
        axi_rsp.ar_ready <= allow;
      end
      if (sc_result_valid && axi_rsp.r_valid && (pending.size() != 0) && !pending[0].factor) begin
        both_busy++;
      end
    end
  end

  // SCALE STAND-IN
  // Results come back in order, each combined with the factor of its place in the order
  typedef struct {
    word_t            data;
    ksv_ntt_ld_meta_t meta;
    longint unsigned  due;
  } scale_job_t;

  scale_job_t  sc_pipe[$];
  int unsigned sc_index = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_ready <= 1'b0;
      sc_result_valid <= 1'b0;
      sc_pipe.delete();
      sc_index = 0;
    end else begin
      if (sc_valid && sc_ready) begin
        scale_job_t j;
        expect_true(!abandon, "element sent to the scale unit under abandon");
        expect_true(exp_sc.size() != 0, "unexpected element to the scale unit");
        if (exp_sc.size() != 0) begin
          exp_sc_t s;
          s = exp_sc.pop_front();
          if (!check(sc_elem == s.elem)) begin
            report($sformatf("scale element %h, expected %h", sc_elem,
                             s.elem));
          end
          if (!check(sc_meta.buffer == s.buffer && int'(sc_meta.addr) == s.pos
                      && sc_meta.tile_last == s.last)) begin
            report($sformatf("scale meta buffer %0d addr %0d last %0d, expected %0d %0d %0d",
                             sc_meta.buffer, sc_meta.addr, sc_meta.tile_last, s.buffer, s.pos,
                             s.last));
          end
          check_beat(s.beat_key, "element sent to the scale unit");
        end
        j.data = word_t'(scaled(elem_t'(sc_elem), sc_index, Salt, W));
        j.meta = sc_meta;
        j.due  = cycle + 64'($urandom_range(sc_latency_max, sc_latency_min));
        sc_pipe.push_back(j);
        sc_index++;
      end
      if (sc_result_valid && sc_result_ready) begin
        void'(sc_pipe.pop_front());
      end
      // The scale unit drops its results under abandon
      if (abandon) begin
        sc_pipe.delete();
      end
      if ((sc_pipe.size() != 0) && (sc_pipe[0].due <= cycle)
          && ($urandom_range(99) >= sc_result_hold_pct)) begin
        sc_result <= sc_pipe[0].data;
        sc_result_meta <= sc_pipe[0].meta;
        sc_result_valid <= 1'b1;
      end else if (!(sc_result_valid && !sc_result_ready) || abandon) begin
        sc_result_valid <= 1'b0;
      end
      sc_ready <= ($urandom_range(99) < sc_ready_pct);
    end
  end

  // TILE BUFFER
  always @(posedge clk) begin
    if (rst_n) begin
      bit finished;
      finished = 1'b0;
      if (abandon) begin
        expect_true(wr_en == '0, "buffer write under abandon");
        expect_true(!done, "done under abandon");
      end
      if (wr_en == 2'b11) begin
        expect_true(wr_addr[0] != wr_addr[1], "two writes to one address");
      end
      for (int p = 0; p < 2; p++) begin
        if (wr_en[p]) begin
          int unsigned a;
          a = int'(wr_addr[p]);
          if (!check(buf_busy[wr_buffer])) begin
            report($sformatf("write to idle buffer %0d", wr_buffer));
          end
          if (!check(exp_tile[wr_buffer].exists(a))) begin
            report($sformatf("write to buffer %0d address %0d not expected or twice",
                             wr_buffer, a));
          end
          if (exp_tile[wr_buffer].exists(a)) begin
            if (!check(wr_data[p] == exp_tile[wr_buffer][a].value)) begin
              report($sformatf("buffer %0d address %0d data %h, expected %h", wr_buffer, a,
                               wr_data[p], exp_tile[wr_buffer][a].value));
            end
            check_beat(exp_tile[wr_buffer][a].beat_key, "buffer write");
            exp_tile[wr_buffer].delete(a);
            if (buf_busy[wr_buffer] && exp_tile[wr_buffer].size() == 0) begin
              finished = 1'b1;
            end
          end
        end
      end

      // done comes with the write of the tile's last element
      if (finished) begin
        if (!check(done && done_buffer == wr_buffer)) begin
          report($sformatf("done not with the last write of buffer %0d", wr_buffer));
        end
      end else begin
        if (!check(!done)) begin
          report($sformatf("done for buffer %0d without its last write", done_buffer));
        end
      end
      if (done) begin
        buf_busy[done_buffer] = 1'b0;
        tiles_done++;
      end
    end
  end

  // EVENTS
  // The first event of the job is the earliest, and a response error of a raised burst ranks
  // before the address error of the next one in its cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if (event_out.valid) begin
        expect_true(!event_seen, "second event of a job");
        if (!event_seen) begin
          if (resp_err_set && resp_err_cycle < cycle) begin
            if (!check(event_out == resp_err_event)) begin
              report($sformatf("event %0d pass %0d vector %0d resp %0d, expected %0d %0d %0d %0d",
                               event_out.code, event_out.pass, event_out.vector, event_out.resp,
                               resp_err_event.code, resp_err_event.pass, resp_err_event.vector,
                               resp_err_event.resp));
            end
            expect_true(cycle == resp_err_cycle + 1, "read error event late");
          end else if (exp_ar.size() != 0 && exp_ar[0].burst.over) begin
            ksv_ntt_event_t e;
            e = '0;
            e.valid = 1'b1;
            e.pass = pass_t'(exp_ar[0].burst.pass);
            e.vector = vector_t'(exp_ar[0].burst.vector);
            e.code = NttStatusAddressRange;
            if (!check(event_out == e)) begin
              report($sformatf("event %0d pass %0d vector %0d, expected address range %0d %0d",
                               event_out.code, event_out.pass, event_out.vector, e.pass,
                               e.vector));
            end
            expect_true(cycle > last_ar_hs, "address range event before the last AR handshake");
          end else begin
            if (!check(1'b0)) begin
              report($sformatf("unexpected event code %0d", event_out.code));
            end
          end
        end
        event_seen  = 1'b1;
        event_cycle = cycle;
      end else if (resp_err_set && !event_seen && cycle == resp_err_cycle + 1) begin
        expect_true(1'b0, "no event one cycle after the error beat");
      end
    end
  end

  // IDLE
  // Idle is low from the cycle after a command is taken while any of its work remains. After
  // an event or under abandon the only work left is the reads in flight.
  function automatic bit has_work();
    bit tiles_open;
    tiles_open = buf_busy[0] || buf_busy[1] || buf_busy[2];
    if (pending.size() != 0) begin
      return 1'b1;
    end
    if (event_seen || abandon) begin
      return 1'b0;
    end
    return tiles_open || (exp_ar.size() != 0) || (sc_pipe.size() != 0);
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      if (has_work()) begin
        expect_true(!idle, "idle while work remains");
      end
    end
  end

  // SEQUENCER STAND-IN
  bit          withdrawn = 1'b0;
  int unsigned withdrawals = 0;

  function automatic void clear_job();
    exp_ar.delete();
    exp_sc.delete();
    for (int b = 0; b < NumBuffers; b++) begin
      exp_tile[b].delete();
      buf_busy[b] = 1'b0;
    end
    beat_cycle.delete();
    next_factor = 0;
    resp_err_set = 1'b0;
    event_seen = 1'b0;
  endfunction

  // Abandon rises and holds until the unit has been idle for two cycles. The sequencer
  // withdraws an offered command in the cycle abandon rises, or lets it go, and with
  // force_withdraw it always withdraws it.
  task automatic run_abandon(input bit force_withdraw = 1'b0);
    int unsigned idle_cycles = 0;
    @(negedge clk);
    abandon = 1'b1;
    if (cmd_valid && (force_withdraw || $urandom_range(1) == 0)) begin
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
    clear_job();
    sc_index = 0;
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
      if (pending.size() != 0) begin
        cmds_while_reading++;
      end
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

  task automatic wait_event(input int unsigned limit);
    int unsigned n = 0;
    while (!event_seen && n < limit) begin
      @(negedge clk);
      n++;
    end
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
    clear_job();
    inject_serial = -1;
    next_serial = 0;
    rst_n = 1'b1;
    @(negedge clk);
    expect_true(!axi_req.ar_valid && wr_en == '0 && !done && !event_out.valid && !sc_valid,
                "outputs out of reset");
    expect_true(idle && axi_req.r_ready, "idle and RREADY out of reset");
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

  // Serial of burst n of the command sent next
  function automatic int unsigned serial_after(int unsigned n);
    return next_serial + n;
  endfunction

  // MODES
  string mode;
  int unsigned seed;

  task automatic busy_memory();
    ar_ready_pct = 70;
    r_gap_pct = 20;
    latency_min = 50;
    latency_max = 300;
    sc_ready_pct = 60;
    sc_latency_min = 8;
    sc_latency_max = 40;
    sc_result_hold_pct = 20;
  endtask

  task automatic mode_random(input int unsigned factor_pct);
    busy_memory();
    random_traffic(30, factor_pct, 8);
    wait_quiet(2000000);
  endtask

  task automatic mode_rate_ar();
    longint unsigned span;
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
    latency_min = 60;
    latency_max = 60;
    first_r = 0;
    r_beats = 0;
    for (int n = 0; n < NumBuffers; n++) begin
      send(random_cmd(T, take_buffer(), 1'b0, 2));
    end
    wait_quiet(200000);
    span = last_r - first_r + 1;
    $display("rate_r: %0d beats in %0d cycles, RREADY low %0d", r_beats, span, rready_low);
    expect_true(rready_low == 0, "RREADY low without factor");
    expect_true(r_beats * 100 >= span * 95, "R beats below one per cycle");
  endtask

  task automatic mode_rate_factor();
    longint unsigned span;
    latency_min = 60;
    latency_max = 60;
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

  // Single-beat bursts at a latency far above ReadBursts fill the window, across tiles
  task automatic mode_in_flight();
    latency_min = 400;
    latency_max = 400;
    for (int n = 0; n < 2 * NumBuffers; n++) begin
      send(single_beat_cmd(take_buffer()));
    end
    wait_quiet(400000);
    $display("in_flight: at most %0d bursts in flight, %0d commands taken with reads out",
             max_in_flight, cmds_while_reading);
    expect_true(max_in_flight == Cfg.ReadBursts, "ReadBursts never reached");
    expect_true(cmds_while_reading != 0, "no command taken while reads were in flight");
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
    expect_true(exp_ar.size() == 1 && exp_ar[0].burst.over,
                "bursts below 2^64 not raised before the event");
    run_abandon();
    // The unit runs again after the job
    random_traffic(4, 50, 4);
    wait_quiet(400000);
  endtask

  // Read error on a random beat of a random burst of the second tile. With hold set, ARs are
  // slow and abandon comes long after the event, so the unit's own halt is what keeps further
  // bursts from being raised.
  task automatic mode_read_error(input bit hold);
    xfer_t             x0;
    xfer_t             x1;
    ksv_ntt_xfer_cmd_t c0;
    ksv_ntt_xfer_cmd_t c1;
    int unsigned       pick;
    ar_ready_pct = hold ? 10 : 80;
    r_gap_pct = 10;
    latency_min = hold ? 5 : 50;
    latency_max = hold ? 10 : 200;
    sc_ready_pct = 70;
    c0 = random_cmd(T, take_buffer(), $urandom_range(1), 4);
    c1 = random_cmd(T, take_buffer(), $urandom_range(1), 4);
    build_xfer(c0, 1'b0, x0);
    build_xfer(c1, 1'b0, x1);
    pick = $urandom_range(x1.bursts.size() - 1);
    inject_serial = serial_after(x0.bursts.size() + pick);
    inject_beat = $urandom_range(x1.bursts[pick].beats - 1);
    inject_resp = $urandom_range(1) ? AxiRespSlverr : AxiRespDecerr;
    if (hold) begin
      inject_serial = serial_after(0);
      inject_beat = 0;
    end
    // A halted unit may stop taking commands, so the sends run beside the event wait
    fork
      begin
        send(c0);
        send(c1);
        send(random_cmd(T, take_buffer(), $urandom_range(1), 4));
      end
      begin
        wait_event(400000);
        expect_true(event_seen, "no read error event");
        if (hold) begin
          repeat (300) @(negedge clk);
          expect_true(exp_ar.size() != 0, "no burst left to raise after the event");
        end
        run_abandon();
      end
    join
    inject_serial = -1;
    random_traffic(4, 50, 4);
    wait_quiet(400000);
  endtask

  // Scaled results of a tile meet the direct beats of the next, and only one buffer is written
  // in a cycle
  task automatic mode_overlap();
    latency_min = 20;
    latency_max = 20;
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

  // An R error and the handshake of the AR before a burst past 2^64 in one cycle. The last good
  // AR and the read data are held, then released together.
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
    latency_min = 10;
    latency_max = 10;
    c0 = two_burst_cmd(take_buffer());
    c1 = random_cmd(T, take_buffer(), 1'b0, 2);
    c1.addr_carry = 1'b1;
    inject_serial = serial_after(0);
    inject_beat = 0;
    inject_resp = AxiRespSlverr;
    hold_r = 1'b1;
    hold_last_ar = 1'b1;
    send(c0);
    send(c1);
    repeat (30) @(negedge clk);
    expect_true(axi_req.ar_valid && raisable() == 1, "second AR not waiting");
    hold_last_ar = 1'b0;
    hold_r = 1'b0;
    wait_event(2000);
    expect_true(event_seen, "no event");
    expect_true(last_ar_hs == last_r_error, "AR handshake and error beat not in one cycle");
    expect_true(resp_err_set, "error beat not seen");
    run_abandon();
    inject_serial = -1;
    random_traffic(3, 50, 2);
    wait_quiet(400000);
  endtask

  // A command offered while the unit is busy with the one before, then withdrawn as abandon
  // rises. The unit must forget it, so the next job's commands run as the model expects.
  task automatic mode_withdraw();
    int unsigned taken = 0;
    ar_ready_pct = 5;
    latency_min = 50;
    latency_max = 100;
    for (int round = 0; round < 8 && withdrawals < 4; round++) begin
      ksv_ntt_xfer_cmd_t c;
      send(random_cmd(T, take_buffer(), $urandom_range(1), 4));
      send(random_cmd(T, take_buffer(), $urandom_range(1), 4));
      repeat ($urandom_range(20, 2)) @(negedge clk);
      c = random_cmd(T, take_buffer(), $urandom_range(1), 4);
      while (buf_busy[c.buffer]) begin
        @(negedge clk);
      end
      cmd = c;
      cmd_valid = 1'b1;
      @(posedge clk);
      if (cmd_ready) begin
        expect_cmd(c);
        taken++;
        @(negedge clk);
        cmd_valid = 1'b0;
        run_abandon();
      end else begin
        run_abandon(1'b1);
      end
      cmd = '0;
      wait_quiet(400000);
    end
    $display("withdraw: %0d commands withdrawn, %0d taken at once", withdrawals, taken);
    expect_true(withdrawals != 0, "no command withdrawn");
    random_traffic(4, 50, 4);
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
    busy_memory();
    // Abandon rises while commands are still being sent and bursts wait to be raised
    for (int round = 0; round < 4; round++) begin
      stop = 1'b0;
      fork
        random_traffic(8, 50, 4);
        begin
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
    random_traffic(4, 50, 4);
    wait_quiet(400000);
    $display("abandon: %0d offered commands withdrawn", withdrawals);
  endtask

  task automatic mode_reset();
    busy_memory();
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
      "random":          mode_random(0);
      "factor":          mode_random(100);
      "mixed":           mode_random(50);
      "rate_ar":         mode_rate_ar();
      "rate_r":          mode_rate_r();
      "rate_factor":     mode_rate_factor();
      "in_flight":       mode_in_flight();
      "range":           mode_range(1'b0);
      "range_carry":     mode_range(1'b1);
      "read_error":      mode_read_error(1'b0);
      "read_error_hold": mode_read_error(1'b1);
      "withdraw":        mode_withdraw();
      "abandon":         mode_abandon();
      "reset":           mode_reset();
      "overlap":         mode_overlap();
      "rank":            mode_rank();
      default: expect_true(1'b0, {"unknown mode ", mode});
    endcase
    $display("%0d checks, %0d errors, %0d tiles taken, %0d done, %0d bursts, at most %0d in flight",
             checks, errors, tiles_taken, tiles_done, ar_count, max_in_flight);
    $display("%0d commands withdrawn, latest AR %0d cycles after an event cycle", withdrawals,
             rise_after_event);
    $display("%0d beats after an event", beats_after_event);
    if (errors == 0 && checks > 100 && tiles_done > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
