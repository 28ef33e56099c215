// Unit testbench of ksv_ntt_store against a transfer model, with an AXI4 write memory.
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
  typedef logic [AxiDataBits-1:0] beat_t;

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
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned latency_min = 50;
  int unsigned latency_max = 50;
  int unsigned sc_ready_pct = 100;
  int unsigned sc_latency_min = 12;
  int unsigned sc_latency_max = 12;
  int unsigned sc_result_hold_pct = 0;  // chance that a scale result waits a cycle more

  // TILE CONTENTS
  // Each command gives its buffer a new generation, so a read of a stale tile shows
  int unsigned generation[NumBuffers];

  function automatic word_t tile_value(buf_idx_t buffer, int unsigned pos);
    elem_t value = mem_elem({16'(generation[buffer]), 8'(buffer), 40'(pos)}, Salt);
    return value[W-1:0];
  endfunction

  // MODEL STATE
  typedef struct {
    xfer_burst_t burst;
    int unsigned serial;
  } exp_aw_t;

  typedef struct {
    word_t data;
    bit    upper;
    bit    last;
  } exp_sc_t;

  exp_aw_t         exp_aw[$];     // bursts still to be raised, the one past 2^64 last
  beat_t           exp_w[$];      // W data in order
  exp_sc_t         exp_sc[$];     // elements still to reach the scale unit
  bit              tile_pos[NumBuffers][int unsigned];  // elements of the tile
  bit              to_read[NumBuffers][int unsigned];   // elements not yet read
  bit              buf_busy[NumBuffers];
  shape_t          buf_log_cols[NumBuffers];
  longint unsigned read_done_due[NumBuffers];
  bit              read_done_owed[NumBuffers];
  int unsigned     next_serial = 0;
  int unsigned     next_factor = 0;
  int unsigned     tiles_taken = 0;
  int unsigned     tiles_read = 0;
  int unsigned     tiles_acked = 0;
  int unsigned     tiles_open = 0;  // taken and not yet acked

  // First event of the job
  bit              resp_err_set = 1'b0;
  longint unsigned resp_err_cycle = 0;
  ksv_ntt_event_t  resp_err_event;
  bit              event_seen = 1'b0;
  int              rise_after_event = -1;  // latest burst raised, in cycles after an event cycle
  longint unsigned event_cycle = 0;
  longint unsigned last_aw_hs = 0;

  // Error injection on the B of a burst serial
  int              inject_serial = -1;
  logic [1:0]      inject_resp = AxiRespSlverr;

  function automatic int unsigned raisable();
    int unsigned n = 0;
    foreach (exp_aw[k]) begin
      if (!exp_aw[k].burst.over) begin
        n++;
      end
    end
    return n;
  endfunction

  // A command the DUT has taken
  function automatic void expect_cmd(ksv_ntt_xfer_cmd_t c);
    xfer_t       x;
    int unsigned serial0;
    bit          cut;
    word_t       half[2];
    generation[c.buffer]++;
    build_xfer(c, 1'b1, x);
    serial0 = next_serial;
    next_serial += x.bursts.size();

    cut = 1'b0;
    foreach (x.bursts[n]) begin
      if (!cut) begin
        exp_aw_t a;
        a.burst = x.bursts[n];
        a.serial = serial0 + n;
        exp_aw.push_back(a);
        cut = x.bursts[n].over;
      end
    end

    // Elements in segment order, two to a beat, element 2i in the low half
    tile_pos[c.buffer].delete();
    foreach (x.elems[n]) begin
      word_t value;
      value = tile_value(c.buffer, x.elems[n].tile_pos);
      tile_pos[c.buffer][x.elems[n].tile_pos] = 1'b1;
      to_read[c.buffer][x.elems[n].tile_pos] = 1'b1;
      if (c.factor) begin
        exp_sc_t s;
        s.data = value;
        s.upper = x.elems[n].upper;
        s.last = (n == x.elems.size() - 1);
        exp_sc.push_back(s);
        value = low_word(scaled(elem_t'(value), next_factor, Salt, W));
        next_factor++;
      end
      half[x.elems[n].upper] = value;
      if (x.elems[n].upper) begin
        beat_t b;
        b = '0;
        b[0+:W] = half[0];
        b[ElemBits+:W] = half[1];
        exp_w.push_back(b);
      end
    end
    buf_busy[c.buffer] = 1'b1;
    buf_log_cols[c.buffer] = c.log_cols;
    read_done_owed[c.buffer] = 1'b0;
    tiles_taken++;
    tiles_open++;
  endfunction

  function automatic word_t low_word(elem_t value);
    return value[W-1:0];
  endfunction

  // TILE BUFFER
  // Data follows TileReadLatency cycles after the address
  logic     [1:0]        rd_en_d1;
  logic     [1:0][T-1:0] rd_addr_d1;
  buf_idx_t              rd_buffer_d1;
  int unsigned           abandon_age = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_d1 <= '0;
    end else begin
      bit due_now;
      rd_en_d1     <= rd_en;
      rd_addr_d1   <= rd_addr;
      rd_buffer_d1 <= rd_buffer;
      for (int p = 0; p < 2; p++) begin
        rd_data[p] <= rd_en_d1[p] ? tile_value(rd_buffer_d1, int'(rd_addr_d1[p])) : 'x;
      end

      abandon_age = abandon ? abandon_age + 1 : 0;
      if (abandon) begin
        if (abandon_age > 1) begin
          expect_true(rd_en == '0, "buffer read after the first cycle of abandon");
        end
      end
      if (rd_en != '0) begin
        if (!check(buf_busy[rd_buffer])) begin
          report($sformatf("read of idle buffer %0d", rd_buffer));
        end
      end
      if (rd_en == 2'b11) begin
        expect_true(tile_bank(MaxTileLog'(rd_addr[0]), buf_log_cols[rd_buffer], T)
                    != tile_bank(MaxTileLog'(rd_addr[1]), buf_log_cols[rd_buffer], T),
                    "two reads in one bank");
      end
      for (int p = 0; p < 2; p++) begin
        if (rd_en[p] && buf_busy[rd_buffer]) begin
          if (!check(tile_pos[rd_buffer].exists(int'(rd_addr[p])))) begin
            report($sformatf("read of buffer %0d address %0d outside the tile", rd_buffer,
                             rd_addr[p]));
          end
          if (to_read[rd_buffer].exists(int'(rd_addr[p]))) begin
            to_read[rd_buffer].delete(int'(rd_addr[p]));
            if (to_read[rd_buffer].size() == 0) begin
              read_done_owed[rd_buffer] = 1'b1;
              read_done_due[rd_buffer] = cycle + TileReadLatency;
            end
          end
        end
      end

      // read_done comes with the data of the tile's last element. Under abandon it may be left out.
      due_now = 1'b0;
      for (int b = 0; b < NumBuffers; b++) begin
        if (read_done_owed[b] && read_done_due[b] == cycle) begin
          due_now = 1'b1;
          if (!check((read_done && read_done_buffer == buf_idx_t'(b)) || abandon)) begin
            report($sformatf("read_done of buffer %0d not with its last data", b));
          end
          read_done_owed[b] = 1'b0;
        end
      end
      if (read_done) begin
        if (!check(due_now)) begin
          report($sformatf("read_done of buffer %0d before its last data",
                           read_done_buffer));
        end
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
          if (!check(sc_elem == s.data && sc_meta.upper == s.upper
                     && sc_meta.tile_last == s.last)) begin
            report($sformatf("scale element %h upper %0d last %0d, expected %h %0d %0d",
                             sc_elem, sc_meta.upper, sc_meta.tile_last, s.data, s.upper,
                             s.last));
          end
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

  // AXI4 WRITE MEMORY
  typedef struct {
    xfer_burst_t burst;
    int unsigned serial;
    int unsigned sent;
    bit          taken;      // AW handshake done
    bit          w_offered;  // WVALID seen for this burst
    longint unsigned raised;
  } open_t;

  typedef struct {
    logic [1:0]      resp;
    open_t           burst;
    longint unsigned due;
  } b_job_t;

  open_t           open_bursts[$];  // AWs raised, handshake or beats still to come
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
  longint unsigned aw_done_due[$];
  longint unsigned acked_due[$];
  int unsigned     w_beats = 0;
  bit              hold_last_aw = 1'b0;  // AWREADY low while at most one AW is expected
  bit              hold_b = 1'b0;        // no new B
  longint unsigned last_b_error = 0;
  int unsigned     w_gaps = 0;           // cycles without W inside a started burst
  int unsigned     w_late_first = 0;     // AW raised without its first beat offered
  int unsigned     w_late_next = 0;      // first beat of a raised burst held back after that
  bit              check_w_first = 1'b0;  // the first beat must come in the AW's own cycle
  longint unsigned first_w = 0;
  longint unsigned last_w = 0;
  longint unsigned first_aw = 0;
  longint unsigned last_aw = 0;
  int unsigned     cmds_while_waiting = 0;

  // AWREADY only after WVALID of its burst, or held low for long stretches
  bit              aw_waits_w = 1'b0;
  bit              aw_stalls = 1'b0;
  int unsigned     aw_stall_left = 0;
  int unsigned     w_before_aw = 0;       // W beats sent before their AW handshake
  int unsigned     bursts_before_aw = 0;  // bursts whose every beat went before the handshake

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      open_bursts.delete();
      b_pipe.delete();
      awaiting_b = 0;
      aw_wait = 1'b0;
      w_wait = 1'b0;
      aw_prev_valid = 1'b0;
      aw_prev_ready = 1'b0;
    end else begin
      expect_true(axi_req.b_ready, "BREADY low");
      expect_true(aw_done == (aw_done_due.size() != 0 && aw_done_due[0] == cycle),
                  "aw_done not one cycle after the tile's last AW handshake");
      if (aw_done_due.size() != 0 && aw_done_due[0] == cycle) begin
        void'(aw_done_due.pop_front());
      end
      expect_true(acked == (acked_due.size() != 0 && acked_due[0] == cycle),
                  "acked not one cycle after the tile's last B");
      if (acked_due.size() != 0 && acked_due[0] == cycle) begin
        void'(acked_due.pop_front());
      end
      if (acked) begin
        tiles_acked++;
        if (tiles_open != 0) begin
          tiles_open--;
        end
      end

      // AW channel. A burst is raised in the cycle its AWVALID rises.
      if (aw_wait) begin
        expect_true(axi_req.aw_valid && (axi_req.aw == aw_last), "AW changed before AWREADY");
      end
      if (axi_req.aw_valid && (!aw_prev_valid || aw_prev_ready)) begin
        open_t       o;
        byte_addr_t  a;
        int unsigned beats;
        a = byte_addr_t'(axi_req.aw.addr);
        beats = int'(axi_req.aw.len) + 1;
        expect_true(!abandon_prev, "AW raised under abandon");
        if (event_seen) begin
          expect_true(cycle < event_cycle + 2, "AW raised from the third cycle after the event");
          if (int'(cycle - event_cycle) + 1 > rise_after_event) begin
            rise_after_event = int'(cycle - event_cycle) + 1;
          end
        end
        expect_true(axi_req.aw.size == AxiSizeBeat && axi_req.aw.burst == AxiBurstIncr
                    && axi_req.aw.id == '0 && axi_req.aw.cache == '0 && axi_req.aw.prot == '0,
                    "AW attributes");
        expect_true((a % BeatBytes) == 0, "AWADDR not beat aligned");
        expect_true((a / SplitBytes) == ((a + beats * BeatBytes - 1) / SplitBytes),
                    "AW crosses a 1 KiB boundary");
        expect_true((a / PageBytes) == ((a + beats * BeatBytes - 1) / PageBytes),
                    "AW crosses a 4 KiB boundary");
        if (!check(exp_aw.size() != 0 && !exp_aw[0].burst.over)) begin
          report($sformatf("unexpected AW at %h", axi_req.aw.addr));
        end
        o.burst = '{addr: a, beats: beats, seg: 0, first_elem: 0, pass: 0, vector: 0, over: 0,
                    tile_last: 0};
        o.serial = 0;
        if (exp_aw.size() != 0 && !exp_aw[0].burst.over) begin
          exp_aw_t x;
          x = exp_aw.pop_front();
          if (!check(axi_req.aw.addr == x.burst.addr[63:0])) begin
            report($sformatf("AWADDR %h, expected %h", axi_req.aw.addr, x.burst.addr[63:0]));
          end
          if (!check(beats == x.burst.beats)) begin
            report($sformatf("AWLEN %0d, expected %0d", axi_req.aw.len, x.burst.beats - 1));
          end
          o.burst = x.burst;
          o.serial = x.serial;
        end
        o.sent = 0;
        o.raised = cycle;
        o.taken = 1'b0;
        o.w_offered = 1'b0;
        open_bursts.push_back(o);
      end
      aw_wait = axi_req.aw_valid && !axi_rsp.aw_ready;
      aw_last = axi_req.aw;
      aw_prev_valid = axi_req.aw_valid;
      aw_prev_ready = axi_rsp.aw_ready;
      abandon_prev = abandon;

      // W channel. Beats are offered from the cycle the AW is raised and never before it, and
      // a raised burst's beats follow each other without a gap.
      if (w_wait) begin
        expect_true(axi_req.w_valid && (axi_req.w == w_last), "W changed before WREADY");
      end
      w_wait = axi_req.w_valid && !axi_rsp.w_ready;
      w_last = axi_req.w;
      begin
        int at;
        at = -1;
        foreach (open_bursts[k]) begin
          if (at < 0 && open_bursts[k].sent < open_bursts[k].burst.beats) begin
            at = k;
          end
        end
        if (at >= 0 && !axi_req.w_valid) begin
          if (open_bursts[at].sent != 0) begin
            w_gaps++;
            expect_true(1'b0, "W gap inside a burst");
          end else if (open_bursts[at].raised == cycle) begin
            w_late_first++;
            expect_true(!check_w_first, "AW raised without its first W beat");
          end else begin
            w_late_next++;
            expect_true(1'b0, "first W beat of a raised burst held back");
          end
        end
        if (axi_req.w_valid) begin
          expect_true(at >= 0, "W beat before its AW");
        end
        if (axi_req.w_valid && at >= 0) begin
          open_bursts[at].w_offered = 1'b1;
        end
        if (axi_req.w_valid && axi_rsp.w_ready && at >= 0) begin
          w_beats++;
          if (first_w == 0) begin
            first_w = cycle;
          end
          last_w = cycle;
          if (!open_bursts[at].taken) begin
            w_before_aw++;
          end
          expect_true(exp_w.size() != 0, "unexpected W beat");
          if (exp_w.size() != 0) begin
            beat_t x;
            x = exp_w.pop_front();
            if (!check(axi_req.w.data == x)) begin
              report($sformatf("WDATA %h, expected %h", axi_req.w.data, x));
            end
          end
          expect_true(axi_req.w.strb == '1, "WSTRB not all ones");
          expect_true(axi_req.w.last == (open_bursts[at].sent + 1 == open_bursts[at].burst.beats),
                      "WLAST misplaced");
          open_bursts[at].sent++;
          if (open_bursts[at].sent == open_bursts[at].burst.beats && !open_bursts[at].taken) begin
            bursts_before_aw++;
          end
        end
      end

      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        int at;
        at = -1;
        foreach (open_bursts[k]) begin
          if (at < 0 && !open_bursts[k].taken) begin
            at = k;
          end
        end
        expect_true(at >= 0, "AW handshake of no raised AW");
        if (at >= 0) begin
          open_bursts[at].taken = 1'b1;
          if (open_bursts[at].burst.tile_last) begin
            aw_done_due.push_back(cycle + 1);
          end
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
        last_aw_hs = cycle;
      end

      // A burst gets its B once its AW is taken and its last beat has gone
      while (open_bursts.size() != 0 && open_bursts[0].taken
             && open_bursts[0].sent == open_bursts[0].burst.beats) begin
        b_job_t b;
        b.resp = ($urandom_range(7) == 0) ? 2'b01 : AxiRespOkay;
        if (int'(open_bursts[0].serial) == inject_serial) begin
          b.resp = inject_resp;
        end
        b.burst = open_bursts[0];
        b.due = cycle + 64'($urandom_range(latency_max, latency_min));
        b_pipe.push_back(b);
        void'(open_bursts.pop_front());
      end

      // B channel, in order
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        b_job_t b;
        b = b_pipe.pop_front();
        awaiting_b--;
        if (b.burst.burst.tile_last) begin
          acked_due.push_back(cycle + 1);
        end
        if (axi_rsp.b.resp[1] && !event_seen && !resp_err_set && !abandon) begin
          resp_err_set = 1'b1;
          resp_err_cycle = cycle;
          resp_err_event = '0;
          resp_err_event.valid = 1'b1;
          resp_err_event.pass = pass_t'(b.burst.burst.pass);
          resp_err_event.vector = vector_t'(b.burst.burst.vector);
          resp_err_event.code = NttStatusWriteError;
          resp_err_event.resp = axi_rsp.b.resp;
          last_b_error = cycle;
        end
      end
      if (!hold_b && (b_pipe.size() != 0) && (b_pipe[0].due <= cycle)) begin
        axi_rsp.b.resp <= b_pipe[0].resp;
        axi_rsp.b.id <= '0;
        axi_rsp.b_valid <= 1'b1;
      end else begin
        axi_rsp.b_valid <= 1'b0;
      end

      begin
        bit allow;
        allow = ($urandom_range(99) < aw_ready_pct);
        if (hold_last_aw && raisable() <= 1) begin
          allow = 1'b0;
        end
        if (aw_waits_w) begin
          bit seen;
          bit found;
          seen = 1'b0;
          found = 1'b0;
          foreach (open_bursts[k]) begin
            if (!found && !open_bursts[k].taken) begin
              seen = open_bursts[k].w_offered;
              found = 1'b1;
            end
          end
          allow = allow && seen;
        end
        if (aw_stalls) begin
          if (aw_stall_left == 0) begin
            aw_stall_left = $urandom_range(200, 20);
          end
          aw_stall_left--;
          allow = allow && (aw_stall_left < 2);
        end
        axi_rsp.aw_ready <= allow;
      end
      axi_rsp.w_ready <= ($urandom_range(99) < w_ready_pct);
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
            expect_true(cycle == resp_err_cycle + 1, "write error event not one cycle after the B");
          end else if (exp_aw.size() != 0 && exp_aw[0].burst.over) begin
            ksv_ntt_event_t e;
            e = '0;
            e.valid = 1'b1;
            e.pass = pass_t'(exp_aw[0].burst.pass);
            e.vector = vector_t'(exp_aw[0].burst.vector);
            e.code = NttStatusAddressRange;
            if (!check(event_out == e)) begin
              report($sformatf("event %0d pass %0d vector %0d, expected address range %0d %0d",
                               event_out.code, event_out.pass, event_out.vector, e.pass,
                               e.vector));
            end
            expect_true(cycle > last_aw_hs, "address range event before the last AW handshake");
          end else begin
            if (!check(1'b0)) begin
              report($sformatf("unexpected event code %0d", event_out.code));
            end
          end
        end
        event_seen  = 1'b1;
        event_cycle = cycle;
      end else if (resp_err_set && !event_seen && cycle == resp_err_cycle + 1) begin
        expect_true(1'b0, "no event one cycle after the error response");
      end
    end
  end

  // IDLE
  // Idle is low from the cycle after a command is taken while any of its work remains. After
  // an event or under abandon the work left is the raised bursts and their responses.
  function automatic bit has_work();
    if (open_bursts.size() != 0 || b_pipe.size() != 0 || awaiting_b != 0) begin
      return 1'b1;
    end
    if (event_seen || abandon) begin
      return 1'b0;
    end
    // A tile whose every B has arrived owes only its acked pulse, which is not work
    return (tiles_open > acked_due.size()) || (exp_aw.size() != 0) || (exp_w.size() != 0)
        || (sc_pipe.size() != 0);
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
    exp_aw.delete();
    exp_w.delete();
    exp_sc.delete();
    for (int b = 0; b < NumBuffers; b++) begin
      to_read[b].delete();
      tile_pos[b].delete();
      buf_busy[b] = 1'b0;
      read_done_owed[b] = 1'b0;
    end
    next_factor = 0;
    tiles_open = 0;
    resp_err_set = 1'b0;
    event_seen = 1'b0;
  endfunction

  // Abandon rises and holds until the unit has been idle for two cycles. Every raised AW sends
  // its beats and gets its B before then. With force_withdraw an offered command is always
  // withdrawn.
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
    expect_true(open_bursts.size() == 0, "idle with W beats owed");
    expect_true(awaiting_b == 0 && b_pipe.size() == 0, "idle with responses outstanding");
    expect_true(aw_done_due.size() == 0 && acked_due.size() == 0, "idle with a pulse owed");
    abandon = 1'b0;
    withdrawn = 1'b0;
    clear_job();
    sc_index = 0;
    @(negedge clk);
  endtask

  // COMMANDS
  buf_idx_t    next_buffer = '0;
  bit          stop = 1'b0;
  int unsigned sent_count = 0;  // commands started by random_traffic
  bit          offering = 1'b0;

  task automatic send(input ksv_ntt_xfer_cmd_t c);
    while (buf_busy[c.buffer]) begin
      @(negedge clk);
    end
    cmd = c;
    cmd_valid = 1'b1;
    offering = 1'b1;
    @(posedge clk);
    while (!cmd_ready && !withdrawn) begin
      @(posedge clk);
    end
    offering = 1'b0;
    if (!withdrawn) begin
      if (awaiting_b != 0) begin
        cmds_while_waiting++;
      end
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
             && awaiting_b == 0 && tiles_open == 0 && !buf_busy[0] && !buf_busy[1]
             && !buf_busy[2]) && n < limit) begin
      @(negedge clk);
      n++;
    end
    expect_true(n < limit, "unit did not finish its commands");
    expect_true(exp_w.size() == 0 && exp_sc.size() == 0, "beats or elements never sent");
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
    clear_job();
    inject_serial = -1;
    aw_done_due.delete();
    acked_due.delete();
    rst_n = 1'b1;
    @(negedge clk);
    expect_true(!axi_req.aw_valid && !axi_req.w_valid && rd_en == '0 && !sc_valid
                && !event_out.valid && !read_done && !aw_done && !acked, "outputs out of reset");
    expect_true(idle && axi_req.b_ready, "idle and BREADY out of reset");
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

  function automatic int unsigned serial_after(int unsigned n);
    return next_serial + n;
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
    sc_result_hold_pct = 20;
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
    for (int n = 0; n < 4 * NumBuffers; n++) begin
      send(random_cmd(T, take_buffer(), factor, 2));
    end
    wait_quiet(400000);
    span = last_w - first_w + 1;
    $display("rate_w: %0d beats in %0d cycles, factor %0d", w_beats, span, factor);
    expect_true(w_beats * (factor ? 200 : 100) >= span * 95, "W beats below the rate");
  endtask

  // Single-beat bursts at a response latency far above WriteBursts fill the window
  task automatic mode_in_flight();
    latency_min = 400;
    latency_max = 400;
    for (int n = 0; n < 2 * NumBuffers; n++) begin
      send(single_beat_cmd(take_buffer()));
    end
    wait_quiet(400000);
    $display("in_flight: at most %0d bursts awaiting B, %0d commands taken with B outstanding",
             max_awaiting, cmds_while_waiting);
    expect_true(max_awaiting == Cfg.WriteBursts, "WriteBursts never reached");
    expect_true(cmds_while_waiting != 0, "no command taken while responses were outstanding");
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
    expect_true(exp_aw.size() == 1 && exp_aw[0].burst.over,
                "bursts below 2^64 not raised before the event");
    run_abandon();
    random_traffic(4, 50, 4);
    wait_quiet(400000);
  endtask

  // With hold set, AWs are slow and abandon comes long after the event, so the unit's own
  // halt is what keeps further bursts from being raised
  task automatic mode_write_error(input bit hold);
    xfer_t             x0;
    xfer_t             x1;
    ksv_ntt_xfer_cmd_t c0;
    ksv_ntt_xfer_cmd_t c1;
    int unsigned       pick;
    busy_memory();
    sc_result_hold_pct = 0;
    if (hold) begin
      aw_ready_pct = 10;
      latency_min = 5;
      latency_max = 10;
    end
    c0 = random_cmd(T, take_buffer(), $urandom_range(1), 4);
    c1 = random_cmd(T, take_buffer(), $urandom_range(1), 4);
    build_xfer(c0, 1'b1, x0);
    build_xfer(c1, 1'b1, x1);
    pick = $urandom_range(x1.bursts.size() - 1);
    inject_serial = serial_after(x0.bursts.size() + pick);
    inject_resp = $urandom_range(1) ? AxiRespSlverr : AxiRespDecerr;
    if (hold) begin
      inject_serial = serial_after(0);
    end
    fork
      begin
        send(c0);
        send(c1);
        send(random_cmd(T, take_buffer(), $urandom_range(1), 4));
      end
      begin
        wait_event(400000);
        expect_true(event_seen, "no write error event");
        if (hold) begin
          repeat (300) @(negedge clk);
          expect_true(exp_aw.size() != 0, "no burst left to raise after the event");
        end
        run_abandon();
      end
    join
    inject_serial = -1;
    random_traffic(4, 50, 4);
    wait_quiet(400000);
  endtask

  // A B error and the handshake of the AW before a burst past 2^64 in one cycle. The last
  // good AW and the responses are held, then released together.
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
    inject_resp = AxiRespDecerr;
    hold_b = 1'b1;
    hold_last_aw = 1'b1;
    send(c0);
    send(c1);
    repeat (60) @(negedge clk);
    expect_true(axi_req.aw_valid && raisable() == 0 && b_pipe.size() == 1,
                "second AW not waiting with the first response held");
    hold_last_aw = 1'b0;
    hold_b = 1'b0;
    wait_event(2000);
    expect_true(event_seen, "no event");
    expect_true(last_aw_hs == last_b_error, "AW handshake and error response not in one cycle");
    expect_true(resp_err_set, "error response not seen");
    run_abandon();
    inject_serial = -1;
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

  // A command offered while the unit is busy with the one before, then withdrawn as abandon
  // rises. The unit must forget it, so the next job's commands run as the model expects.
  task automatic mode_withdraw();
    int unsigned taken = 0;
    aw_ready_pct = 5;
    w_ready_pct = 5;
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

  // A subordinate that takes AW only after WVALID, and one that holds AWREADY low for long
  // stretches. W must flow without the AW handshake in both.
  task automatic mode_aw_after_w();
    busy_memory();
    aw_waits_w = 1'b1;
    random_traffic(12, 50, 4);
    wait_quiet(2000000);
    $display("aw_after_w: %0d of %0d beats before their AW handshake", w_before_aw, w_beats);
    expect_true(w_before_aw != 0, "no W beat before its AW handshake");
  endtask

  task automatic mode_aw_stall();
    busy_memory();
    aw_ready_pct = 100;
    aw_stalls = 1'b1;
    random_traffic(6, 50, 4);
    wait_quiet(2000000);
    $display("aw_stall: %0d of %0d beats and %0d of %0d bursts before their AW handshake",
             w_before_aw, w_beats, bursts_before_aw, aw_count);
    expect_true(bursts_before_aw != 0, "W held back while AWREADY was low");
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
    check_w_first = $test$plusargs("check_w_first");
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
      "random":           mode_random(0);
      "factor":           mode_random(100);
      "mixed":            mode_random(50);
      "rate_aw":          mode_rate_aw();
      "rate_w":           mode_rate_w(1'b0);
      "rate_factor":      mode_rate_w(1'b1);
      "in_flight":        mode_in_flight();
      "range":            mode_range(1'b0);
      "range_carry":      mode_range(1'b1);
      "write_error":      mode_write_error(1'b0);
      "write_error_hold": mode_write_error(1'b1);
      "withdraw":         mode_withdraw();
      "abandon":          mode_abandon();
      "reset":            mode_reset();
      "rank":             mode_rank();
      "abandon_partial":  mode_abandon_partial();
      "aw_after_w":       mode_aw_after_w();
      "aw_stall":         mode_aw_stall();
      default: expect_true(1'b0, {"unknown mode ", mode});
    endcase
    $display("W timing: %0d AWs without their first beat, %0d first beats held, %0d gaps",
             w_late_first, w_late_next, w_gaps);
    $display("%0d checks, %0d errors, %0d tiles taken, %0d read, %0d acked, %0d bursts",
             checks, errors, tiles_taken, tiles_read, tiles_acked, aw_count);
    $display("at most %0d bursts awaiting B, %0d commands withdrawn", max_awaiting, withdrawals);
    $display("latest AW %0d cycles after an event cycle", rise_after_event);
    if (errors == 0 && checks > 100 && tiles_read > 0 && tiles_acked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
