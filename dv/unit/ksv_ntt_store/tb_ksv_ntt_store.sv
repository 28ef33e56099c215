// Unit testbench of ksv_ntt_store with a tile buffer, a scale stand-in and an AXI4 write memory.
module tb_ksv_ntt_store;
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
  localparam logic [63:0] Salt = 64'hfeed_5eed_0bad_cafe;

  typedef logic [W-1:0] word_t;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  ksv_ntt_xfer_cmd_t cmd;
  logic              cmd_valid = 1'b0;
  logic              cmd_ready;
  buf_idx_t          rd_buffer;
  logic [1:0]        rd_en;
  logic [1:0][T-1:0] rd_addr;
  logic [1:0][W-1:0] rd_data;
  word_t             sc_elem;
  ksv_ntt_st_meta_t  sc_meta;
  logic              sc_valid;
  logic              sc_ready;
  word_t             sc_result;
  ksv_ntt_st_meta_t  sc_result_meta;
  logic              sc_result_valid;
  logic              sc_result_ready;
  axi_wr_req_t       axi_req;
  axi_wr_rsp_t       axi_rsp;
  logic              read_done;
  buf_idx_t          read_done_buffer;
  logic              aw_done;
  logic              acked;
  ksv_ntt_event_t    event_out;
  logic              abandon = 1'b0;
  logic              idle;

  ksv_ntt_store #(
      .Cfg      (Cfg),
      .axi_req_t(axi_wr_req_t),
      .axi_rsp_t(axi_wr_rsp_t)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cmd_i             (cmd),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .rd_buffer_o       (rd_buffer),
      .rd_en_o           (rd_en),
      .rd_addr_o         (rd_addr),
      .rd_data_i         (rd_data),
      .sc_elem_o         (sc_elem),
      .sc_meta_o         (sc_meta),
      .sc_valid_o        (sc_valid),
      .sc_ready_i        (sc_ready),
      .sc_result_i       (sc_result),
      .sc_result_meta_i  (sc_result_meta),
      .sc_result_valid_i (sc_result_valid),
      .sc_result_ready_o (sc_result_ready),
      .axi_req_o         (axi_req),
      .axi_rsp_i         (axi_rsp),
      .read_done_o       (read_done),
      .read_done_buffer_o(read_done_buffer),
      .aw_done_o         (aw_done),
      .acked_o           (acked),
      .event_o           (event_out),
      .abandon_i         (abandon),
      .idle_o            (idle)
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
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned latency_min = 50;
  int unsigned latency_max = 50;
  int unsigned sc_ready_pct = 100;
  int unsigned sc_latency_min = 12;
  int unsigned sc_latency_max = 12;

  // TILE CONTENTS
  // Each command gives its buffer a new generation, so a read of a stale tile shows
  int unsigned generation[NumBuffers];

  function automatic word_t tile_value(buf_idx_t buffer, int unsigned addr);
    elem_t value = mem_elem({16'(generation[buffer]), 8'(buffer), 40'(addr)}, Salt);
    return value[W-1:0];
  endfunction

  // EXPECTATIONS
  typedef struct {
    burst_t burst;
    pass_t  pass;
  } exp_aw_t;

  typedef struct {
    logic [AxiDataBits-1:0] data;
  } exp_w_t;

  typedef struct {
    word_t data;
    bit    upper;
    bit    last;
  } exp_sc_t;

  exp_aw_t        exp_aw[$];
  exp_w_t         exp_w[$];
  exp_sc_t        exp_sc[$];
  bit             to_read[NumBuffers][int unsigned];  // elements of the tile not yet read
  bit             buf_busy[NumBuffers];
  shape_t         buf_log_cols[NumBuffers];
  int unsigned    tiles_read = 0;
  int unsigned    tiles_acked = 0;
  bit             expect_event = 1'b0;
  ksv_ntt_event_t exp_event;
  longint unsigned exp_event_cycle = 0;
  bit             event_seen = 1'b0;
  longint unsigned event_cycle;

  // Error injection on the B of a burst number since reset
  int             inject_burst = -1;
  logic [1:0]     inject_resp = 2'b10;

  function automatic void expect_cmd(ksv_ntt_xfer_cmd_t c);
    burst_t list[$];
    bit     over_seen;
    generation[c.buffer]++;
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
        exp_aw_t x;
        x.burst = list[n];
        x.pass  = c.pass;
        exp_aw.push_back(x);
      end
    end
    for (int unsigned i = 0; i < c.num_segs; i++) begin
      for (int unsigned e = 0; e < (1 << c.seg_log); e += 2) begin
        exp_w_t      beat;
        word_t       value[2];
        for (int unsigned h = 0; h < 2; h++) begin
          int unsigned a = store_addr(c, i, e + h);
          value[h] = tile_value(c.buffer, a);
          to_read[c.buffer][a] = 1'b1;
          if (c.factor) begin
            exp_sc_t s;
            s.data  = value[h];
            s.upper = h[0];
            s.last  = (i == c.num_segs - 1) && (e + h == (1 << c.seg_log) - 1);
            exp_sc.push_back(s);
            value[h] = word_t'(scale_of(elem_t'(value[h]), W));
          end
        end
        beat.data = '0;
        beat.data[W-1:0] = value[0];
        beat.data[ElemBits+:W] = value[1];
        exp_w.push_back(beat);
      end
    end
    buf_busy[c.buffer] = 1'b1;
    buf_log_cols[c.buffer] = c.log_cols;
  endfunction

  // TILE BUFFER
  // Data follows TileReadLatency cycles after the address
  logic     [1:0]          rd_en_d1;
  logic     [1:0][T-1:0]   rd_addr_d1;
  buf_idx_t                rd_buffer_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_d1 <= '0;
    end else begin
      rd_en_d1     <= rd_en;
      rd_addr_d1   <= rd_addr;
      rd_buffer_d1 <= rd_buffer;
      for (int p = 0; p < 2; p++) begin
        rd_data[p] <= rd_en_d1[p] ? tile_value(rd_buffer_d1, int'(rd_addr_d1[p])) : 'x;
      end
      if (rd_en != '0) begin
        expect_true(buf_busy[rd_buffer], $sformatf("read of idle buffer %0d", rd_buffer));
      end
      if (rd_en == 2'b11) begin
        expect_true(tile_bank(MaxTileLog'(rd_addr[0]), buf_log_cols[rd_buffer], T)
                    != tile_bank(MaxTileLog'(rd_addr[1]), buf_log_cols[rd_buffer], T),
                    "two reads in one bank");
      end
      for (int p = 0; p < 2; p++) begin
        if (rd_en[p]) begin
          to_read[rd_buffer].delete(int'(rd_addr[p]));
        end
      end
      if (read_done) begin
        expect_true(buf_busy[read_done_buffer] && to_read[read_done_buffer].size() == 0,
                    $sformatf("read_done of buffer %0d with %0d elements unread",
                              read_done_buffer, to_read[read_done_buffer].size()));
        buf_busy[read_done_buffer] = 1'b0;
        tiles_read++;
      end
    end
  end

  // SCALE STAND-IN
  typedef struct {
    word_t            data;
    ksv_ntt_st_meta_t meta;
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
        exp_sc_t    s;
        expect_true(!abandon, "element sent to the scale unit under abandon");
        expect_true(exp_sc.size() != 0, "unexpected element to the scale unit");
        if (exp_sc.size() != 0) begin
          s = exp_sc.pop_front();
          expect_true(sc_elem == s.data && sc_meta.upper == s.upper && sc_meta.tile_last == s.last,
                      $sformatf("scale element %h upper %0d last %0d, expected %h %0d %0d",
                                sc_elem, sc_meta.upper, sc_meta.tile_last, s.data, s.upper,
                                s.last));
        end
        j.data = word_t'(scale_of(elem_t'(sc_elem), W));
        j.meta = sc_meta;
        j.due  = cycle + 64'($urandom_range(sc_latency_max, sc_latency_min));
        sc_pipe.push_back(j);
      end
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

  // AXI4 WRITE MEMORY
  typedef struct {
    int unsigned     beats;
    int unsigned     sent;
    int              number;
    bit              tile_last;
    longint unsigned taken;     // cycle of the AW handshake
  } open_t;

  typedef struct {
    logic [1:0]      resp;
    bit              tile_last;
    longint unsigned due;
  } b_job_t;

  open_t           open_bursts[$];  // AWs taken, beats still to come
  b_job_t          b_pipe[$];
  int unsigned     aw_count = 0;
  int unsigned     awaiting_b = 0;
  int unsigned     max_awaiting = 0;
  bit              aw_wait = 1'b0;
  axi_aw_t         aw_last;
  bit              w_wait = 1'b0;
  axi_w_t          w_last;
  bit              aw_prev_valid = 1'b0;
  bit              aw_prev_ready = 1'b0;
  bit              abandon_prev = 1'b0;
  int unsigned     aw_new_in_abandon = 0;
  longint unsigned aw_done_due[$];  // cycles in which aw_done and acked must pulse
  longint unsigned acked_due[$];
  int unsigned     w_beats = 0;
  bit              hold_last_aw = 1'b0;  // AWREADY low while at most one AW is expected
  bit              hold_b = 1'b0;        // no new B
  longint unsigned last_aw_fire = 0;
  longint unsigned last_b_error = 0;
  int unsigned     w_gaps = 0;
  longint unsigned first_w = 0;
  longint unsigned last_w = 0;
  longint unsigned first_aw = 0;
  longint unsigned last_aw = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      open_bursts.delete();
      b_pipe.delete();
      aw_count = 0;
      awaiting_b = 0;
      aw_wait = 1'b0;
      w_wait = 1'b0;
      aw_prev_valid = 1'b0;
      aw_prev_ready = 1'b0;
    end else begin
      expect_true(axi_req.b_ready, "BREADY low");
      expect_true(aw_done == (aw_done_due.size() != 0 && aw_done_due[0] == cycle),
                  "aw_done not one cycle after the last AW");
      if (aw_done_due.size() != 0 && aw_done_due[0] == cycle) begin
        void'(aw_done_due.pop_front());
      end
      expect_true(acked == (acked_due.size() != 0 && acked_due[0] == cycle),
                  "acked not one cycle after the last B");
      if (acked_due.size() != 0 && acked_due[0] == cycle) begin
        void'(acked_due.pop_front());
      end
      if (acked) begin
        tiles_acked++;
      end

      // AW channel
      if (aw_wait) begin
        expect_true(axi_req.aw_valid && (axi_req.aw == aw_last), "AW changed before AWREADY");
      end
      if (axi_req.aw_valid && (!aw_prev_valid || aw_prev_ready) && abandon_prev) begin
        aw_new_in_abandon++;
      end
      if (event_seen && axi_req.aw_valid && (!aw_prev_valid || aw_prev_ready)
          && (cycle >= event_cycle + 2)) begin
        expect_true(1'b0, "AW raised from the third cycle after the event cycle");
      end
      aw_wait = axi_req.aw_valid && !axi_rsp.aw_ready;
      aw_last = axi_req.aw;
      aw_prev_valid = axi_req.aw_valid;
      aw_prev_ready = axi_rsp.aw_ready;
      abandon_prev = abandon;

      // W channel. A beat never leads its AW, and the beats of a taken AW have no gap.
      if (w_wait) begin
        expect_true(axi_req.w_valid && (axi_req.w == w_last), "W changed before WREADY");
      end
      w_wait = axi_req.w_valid && !axi_rsp.w_ready;
      w_last = axi_req.w;
      if ((open_bursts.size() != 0) && (open_bursts[0].taken < cycle) && !axi_req.w_valid) begin
        w_gaps++;
      end
      if (axi_req.w_valid) begin
        expect_true((open_bursts.size() != 0) && (open_bursts[0].taken < cycle),
                    "W beat before its AW");
      end
      if (axi_req.w_valid && axi_rsp.w_ready && (open_bursts.size() != 0)) begin
        exp_w_t x;
        w_beats++;
        if (first_w == 0) begin
          first_w = cycle;
        end
        last_w = cycle;
        expect_true(exp_w.size() != 0, "unexpected W beat");
        if (exp_w.size() != 0) begin
          x = exp_w.pop_front();
          expect_true(axi_req.w.data == x.data,
                      $sformatf("WDATA %h, expected %h", axi_req.w.data, x.data));
        end
        expect_true(axi_req.w.strb == '1, "WSTRB not all ones");
        expect_true(axi_req.w.last == (open_bursts[0].sent + 1 == open_bursts[0].beats),
                    "WLAST misplaced");
        open_bursts[0].sent++;
        if (open_bursts[0].sent == open_bursts[0].beats) begin
          b_job_t b;
          b.resp = ($urandom_range(7) == 0) ? 2'b01 : 2'b00;
          if (open_bursts[0].number == inject_burst) begin
            b.resp = inject_resp;
          end
          b.tile_last = open_bursts[0].tile_last;
          b.due = cycle + 64'($urandom_range(latency_max, latency_min));
          b_pipe.push_back(b);
          void'(open_bursts.pop_front());
        end
      end

      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        open_t o;
        expect_true(exp_aw.size() != 0, $sformatf("unexpected AW at %h", axi_req.aw.addr));
        o.tile_last = 1'b0;
        if (exp_aw.size() != 0) begin
          exp_aw_t x;
          x = exp_aw.pop_front();
          expect_true(axi_req.aw.addr == x.burst.addr[63:0],
                      $sformatf("AWADDR %h, expected %h", axi_req.aw.addr, x.burst.addr[63:0]));
          expect_true(int'(axi_req.aw.len) == x.burst.beats - 1,
                      $sformatf("AWLEN %0d, expected %0d", axi_req.aw.len, x.burst.beats - 1));
          o.tile_last = x.burst.last;
        end
        expect_true(axi_req.aw.size == 3'd6 && axi_req.aw.burst == 2'b01 && axi_req.aw.id == '0
                    && axi_req.aw.cache == '0 && axi_req.aw.prot == '0, "AW attributes");
        expect_true(int'(axi_req.aw.addr[9:6]) + int'(axi_req.aw.len) < 16,
                    "AW crosses a 1 KiB boundary");
        o.beats = int'(axi_req.aw.len) + 1;
        o.sent = 0;
        o.number = int'(aw_count);
        o.taken = cycle;
        open_bursts.push_back(o);
        if (o.tile_last) begin
          aw_done_due.push_back(cycle + 1);
        end
        aw_count++;
        awaiting_b++;
        if (awaiting_b > max_awaiting) begin
          max_awaiting = awaiting_b;
        end
        expect_true(awaiting_b <= Cfg.WriteBursts, "more bursts awaiting B than WriteBursts");
        if (first_aw == 0) begin
          first_aw = cycle;
        end
        last_aw = cycle;
        last_aw_fire = cycle;
      end

      // B channel, in order
      if (axi_rsp.b_valid) begin
        awaiting_b--;
        if (axi_rsp.b.resp[1] && !event_seen && !abandon) begin
          expect_event = 1'b1;
          exp_event = '0;
          exp_event.valid = 1'b1;
          exp_event.code = NttStatusWriteError;
          exp_event.resp = axi_rsp.b.resp;
          exp_event_cycle = cycle + 1;
          last_b_error = cycle;
        end
      end
      if (!hold_b && (b_pipe.size() != 0) && (b_pipe[0].due <= cycle)) begin
        b_job_t b;
        b = b_pipe.pop_front();
        axi_rsp.b.resp <= b.resp;
        axi_rsp.b.id <= '0;
        axi_rsp.b_valid <= 1'b1;
        if (b.tile_last) begin
          acked_due.push_back(cycle + 2);
        end
      end else begin
        axi_rsp.b_valid <= 1'b0;
      end
      axi_rsp.aw_ready <= !(hold_last_aw && exp_aw.size() <= 1)
                          && ($urandom_range(99) < aw_ready_pct);
      axi_rsp.w_ready  <= ($urandom_range(99) < w_ready_pct);
    end
  end

  // EVENTS AND THE SEQUENCER
  int unsigned err_pass;
  int unsigned err_vector;

  always @(posedge clk) begin
    if (rst_n && event_out.valid) begin
      expect_true(!event_seen, "second event of a job");
      expect_true(expect_event, $sformatf("unexpected event code %0d", event_out.code));
      if (expect_event && !event_seen) begin
        if (exp_event.code == NttStatusWriteError) begin
          exp_event.pass = pass_t'(err_pass);
          exp_event.vector = vector_t'(err_vector);
          expect_true(cycle == exp_event_cycle, "write error event not one cycle after the B");
        end
        expect_true(event_out == exp_event,
                    $sformatf("event pass %0d vector %0d code %0d resp %0d, expected %0d %0d %0d %0d",
                              event_out.pass, event_out.vector, event_out.code, event_out.resp,
                              exp_event.pass, exp_event.vector, exp_event.code, exp_event.resp));
      end
      event_seen  = 1'b1;
      event_cycle = cycle;
    end
  end

  task automatic clear_expectations();
    exp_aw.delete();
    exp_w.delete();
    exp_sc.delete();
    for (int b = 0; b < NumBuffers; b++) begin
      to_read[b].delete();
      buf_busy[b] = 1'b0;
    end
    expect_event = 1'b0;
    event_seen = 1'b0;
  endtask

  // Every raised AW sends its beats and gets its B before the unit is idle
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
    expect_true(open_bursts.size() == 0, "idle with W beats owed");
    expect_true(awaiting_b == 0 && b_pipe.size() == 0, "idle with responses outstanding");
    abandon = 1'b0;
    withdrawn = 1'b0;
    clear_expectations();
    @(negedge clk);
  endtask

  // COMMANDS
  buf_idx_t next_buffer = '0;
  bit       stop = 1'b0;
  int unsigned sent_count = 0;  // commands started by random_traffic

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
  endtask

  function automatic buf_idx_t take_buffer();
    buf_idx_t b = next_buffer;
    next_buffer = (next_buffer == buf_idx_t'(NumBuffers - 1)) ? '0 : next_buffer + 1'b1;
    return b;
  endfunction

  task automatic wait_quiet(input int unsigned limit);
    int unsigned n = 0;
    while (!(idle && exp_aw.size() == 0 && open_bursts.size() == 0 && b_pipe.size() == 0
             && awaiting_b == 0 && !buf_busy[0] && !buf_busy[1] && !buf_busy[2]) && n < limit) begin
      @(negedge clk);
      n++;
    end
    expect_true(n < limit, "unit did not finish its commands");
    expect_true(exp_w.size() == 0 && exp_sc.size() == 0, "beats or elements never sent");
    repeat (3) @(negedge clk);
    expect_true(idle, "idle low at the end");
  endtask

  task automatic random_traffic(input int unsigned count, input int unsigned factor_pct,
                                input int unsigned max_stride_kib);
    for (int unsigned n = 0; n < count && !stop; n++) begin
      send(random_cmd(T, take_buffer(), $urandom_range(99) < factor_pct, max_stride_kib));
      sent_count++;
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    abandon = 1'b0;
    cmd_valid = 1'b0;
    repeat (3) @(negedge clk);
    clear_expectations();
    inject_burst = -1;
    aw_done_due.delete();
    acked_due.delete();
    rst_n = 1'b1;
    @(negedge clk);
    expect_true(!axi_req.aw_valid && !axi_req.w_valid && rd_en == '0 && !sc_valid
                && !event_out.valid && !read_done && !aw_done && !acked, "outputs out of reset");
    expect_true(idle && cmd_ready && axi_req.b_ready, "idle out of reset");
  endtask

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

  task automatic busy_memory();
    aw_ready_pct = 70;
    w_ready_pct = 70;
    latency_min = 50;
    latency_max = 300;
    sc_ready_pct = 60;
    sc_latency_min = 8;
    sc_latency_max = 40;
  endtask

  task automatic mode_random(input int unsigned factor_pct);
    busy_memory();
    random_traffic(30, factor_pct, 8);
    wait_quiet(2000000);
  endtask

  task automatic mode_rate_aw();
    longint unsigned span;
    latency_min = 40;
    latency_max = 40;
    for (int n = 0; n < NumBuffers; n++) begin
      send(single_beat_cmd(take_buffer()));
    end
    wait_quiet(200000);
    span = last_aw - first_aw + 1;
    $display("rate_aw: %0d AWs in %0d cycles", aw_count, span);
    expect_true(span == longint'(aw_count), "single-beat bursts not raised one per cycle");
  endtask

  task automatic mode_rate_w(input bit factor);
    longint unsigned span;
    // Single-beat bursts at one per cycle need a response latency below WriteBursts
    latency_min = 40;
    latency_max = 40;
    sc_latency_min = mont_latency(W) + 4;
    sc_latency_max = mont_latency(W) + 4;
    // Bursts longer than the one before wait for their beats, which a long run absorbs
    for (int n = 0; n < 4 * NumBuffers; n++) begin
      send(random_cmd(T, take_buffer(), factor, 2));
    end
    wait_quiet(400000);
    span = last_w - first_w + 1;
    $display("rate_w: %0d beats in %0d cycles, factor %0d", w_beats, span, factor);
    expect_true(w_beats * (factor ? 200 : 100) >= span * 95, "W beats below the rate");
  endtask

  task automatic mode_range(input bit carry_in);
    ksv_ntt_xfer_cmd_t c;
    busy_memory();
    send(random_cmd(T, take_buffer(), 1'b0, 4));
    c = random_cmd(T, take_buffer(), $urandom_range(1), 4);
    if (carry_in) begin
      c.addr_carry = 1'b1;
    end else begin
      int unsigned j = $urandom_range(c.num_segs - 1);
      addr_t offset = addr_t'($urandom_range((1 << c.seg_log) / 2 - 1)) << 6;
      c.seg_addr = addr_t'(0) - c.seg_stride * addr_t'(j) - offset;
    end
    send(c);
    wait_event(400000);
    expect_true(event_seen, "no address range event");
    expect_true(exp_aw.size() == 0, "bursts below 2^64 not raised before the event");
    run_abandon();
    random_traffic(4, 50, 4);
    wait_quiet(400000);
  endtask

  task automatic mode_write_error();
    burst_t list0[$];
    burst_t list1[$];
    ksv_ntt_xfer_cmd_t c0;
    ksv_ntt_xfer_cmd_t c1;
    int unsigned pick;
    busy_memory();
    c0 = random_cmd(T, take_buffer(), $urandom_range(1), 4);
    c1 = random_cmd(T, take_buffer(), $urandom_range(1), 4);
    bursts_of(c0, list0);
    bursts_of(c1, list1);
    pick = $urandom_range(list1.size() - 1);
    inject_burst = list0.size() + pick;
    inject_resp = $urandom_range(1) ? 2'b10 : 2'b11;
    err_pass = c1.pass;
    err_vector = list1[pick].vector;
    send(c0);
    send(c1);
    send(random_cmd(T, take_buffer(), $urandom_range(1), 4));
    wait_event(400000);
    expect_true(event_seen, "no write error event");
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

  // A B error and the address error of the next burst in one cycle: the raised burst ranks
  // first. The last good AW and the responses are held, then released together.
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
    inject_burst = 0;
    inject_resp = 2'b11;
    err_pass = c0.pass;
    err_vector = c0.vector;
    hold_b = 1'b1;
    hold_last_aw = 1'b1;
    send(c0);
    send(c1);
    repeat (60) @(negedge clk);
    expect_true(axi_req.aw_valid && exp_aw.size() == 1 && b_pipe.size() == 1,
                "second AW not waiting with the first response held");
    hold_last_aw = 1'b0;
    hold_b = 1'b0;
    wait_event(2000);
    expect_true(event_seen, "no event");
    expect_true(last_aw_fire == last_b_error, "AW handshake and error response not in one cycle");
    run_abandon();
    inject_burst = -1;
    random_traffic(3, 50, 2);
    wait_quiet(400000);
  endtask

  // Abandon with a burst half in the beat FIFO and elements still in the scale unit. The
  // raised bursts finish and the rest is dropped.
  task automatic mode_abandon_partial();
    ksv_ntt_xfer_cmd_t c;
    int unsigned       total;
    latency_min = 30;
    latency_max = 30;
    sc_latency_min = mont_latency(W) + 4;
    sc_latency_max = mont_latency(W) + 4;
    c = random_cmd(T, take_buffer(), 1'b1, 1);
    c.column_layout = 1'b0;
    c.log_rows = 1;
    c.log_cols = shape_t'(T - 1);
    c.seg_log = shape_t'(T - 1);
    c.num_segs = 2;
    c.seg_addr[9:0] = '0;
    c.seg_stride = 64'd1 << (T + 4);
    total = 1 << (T - 1);
    send(c);
    while (aw_count == 0) begin
      @(negedge clk);
    end
    repeat ($urandom_range(14, 4)) @(negedge clk);
    expect_true(w_beats < total && sc_pipe.size() != 0,
                "abandon not inside the tile with elements in the scale unit");
    run_abandon();
    random_traffic(4, 50, 4);
    wait_quiet(400000);
  endtask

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
    aw_new_in_abandon = 0;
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
    expect_true(aw_new_in_abandon == 0, "AW raised under abandon");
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
    for (int b = 0; b < NumBuffers; b++) begin
      generation[b] = 0;
    end
    reset_dut();
    case (mode)
      "smoke": begin
        random_traffic(6, 0, 2);
        wait_quiet(400000);
      end
      "random":      mode_random(0);
      "factor":      mode_random(100);
      "mixed":       mode_random(50);
      "rate_aw":     mode_rate_aw();
      "rate_w":      mode_rate_w(1'b0);
      "rate_factor": mode_rate_w(1'b1);
      "range":       mode_range(1'b0);
      "range_carry": mode_range(1'b1);
      "write_error": mode_write_error();
      "abandon":     mode_abandon();
      "reset":       mode_reset();
      "rank":        mode_rank();
      "abandon_partial": mode_abandon_partial();
      default: expect_true(1'b0, {"unknown mode ", mode});
    endcase
    expect_true(w_gaps == 0, $sformatf("%0d cycles without W inside a taken burst", w_gaps));
    $display("%0d checks, %0d errors, %0d tiles read, %0d acked, %0d bursts, at most %0d awaiting B",
             checks, errors, tiles_read, tiles_acked, aw_count, max_awaiting);
    if (errors == 0 && checks > 100 && tiles_read > 0 && tiles_acked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
