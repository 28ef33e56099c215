// Unit testbench of ksv_struct behind the port 0 mux, with an AXI memory model.
`timescale 1ns / 1ps

module tb_ksv_struct;
  import ksv_pkg::*;

  localparam int unsigned NumMat = 3;
  localparam int unsigned StructIds = 16;
  localparam int unsigned AllIds = 32;
  localparam longint KillFetchWindow = 6;
  localparam logic [63:0] TableBase = 64'h0000_0070_0000_0000;

  // CONFIGURATION
  // TB_LAYOUT places the layout wrapper, and Cfg and BeatBits repeat what it reduces.
  // TB_BEAT narrows port 0 of the unit alone.
  function automatic ksv_cfg_t tb_cfg();
    ksv_cfg_t cfg = KsvFullCfg;
`ifdef TB_LAYOUT
    cfg.StructBursts = 8;
    cfg.NumOpenRows  = 64;
`endif
    return cfg;
  endfunction

  localparam ksv_cfg_t Cfg = tb_cfg();
`ifdef TB_LAYOUT
  localparam int unsigned BeatBits = 128;
`elsif TB_BEAT
  localparam int unsigned BeatBits = `TB_BEAT;
`else
  localparam int unsigned BeatBits = AxiDataBits;
`endif

  // BEAT AND BLOCK
  localparam int unsigned BeatBytes = BeatBits / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatWords = BeatBits / 64;
  localparam int unsigned BlockBeats = 16;
  localparam int unsigned BlockWords = BlockBeats * BeatWords;  // rows of one pointer block
  localparam logic [63:0] BeatMask = {64{1'b1}} >> BeatShift;  // beat numbers of 64-bit addresses
  localparam logic [63:0] BeatLow = 64'(BeatBytes - 1);
  localparam logic [2:0] FillSize = (BeatShift < 5) ? 3'(BeatShift) : 3'd5;
  // A narrower beat keeps 16 beats a slot, so less data is in flight and jobs run longer
  localparam longint JobTimeout = 400000 * longint'(AxiDataBits / BeatBits);

  // Port 0 at the beat width
  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [BeatBits-1:0]  data;
    logic [1:0]           resp;
    logic                 last;
  } tb_r_t;

  typedef struct packed {
    logic  ar_ready;
    tb_r_t r;
    logic  r_valid;
  } tb_rsp_t;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  ksv_job_t      job;
  logic          job_start;
  row_t          kill_row;
  axi_rd_req_t   struct_req;
  tb_rsp_t       struct_rsp;
  axi_rd_req_t   coef_req;
  tb_rsp_t       coef_rsp;
  axi_rd_req_t   port_req;
  tb_rsp_t       port_rsp;
  ksv_row_open_t row_open;
  logic          row_open_valid;
  logic          row_open_ready;
  ksv_count_t    count;
  logic          count_valid;
  ksv_entry_t    entry;
  logic          entry_valid;
  logic          entry_ready;
  ksv_err_t      err;
  logic          idle;
  logic          perf_nonzero;

`ifdef TB_LAYOUT
  `define TB_UNIT u_dut.u_unit

  ksv_struct_pnr u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_i           (job),
      .job_start_i     (job_start),
      .kill_row_i      (kill_row),
      .axi_req_o       (struct_req),
      .axi_ar_ready_i  (struct_rsp.ar_ready),
      .axi_r_id_i      (struct_rsp.r.id),
      .axi_r_data_i    (struct_rsp.r.data),
      .axi_r_resp_i    (struct_rsp.r.resp),
      .axi_r_last_i    (struct_rsp.r.last),
      .axi_r_valid_i   (struct_rsp.r_valid),
`else
  `define TB_UNIT u_dut

  ksv_struct #(
      .Cfg      (Cfg),
      .axi_rsp_t(tb_rsp_t)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_i           (job),
      .job_start_i     (job_start),
      .kill_row_i      (kill_row),
      .axi_req_o       (struct_req),
      .axi_rsp_i       (struct_rsp),
`endif
      .row_open_o      (row_open),
      .row_open_valid_o(row_open_valid),
      .row_open_ready_i(row_open_ready),
      .count_o         (count),
      .count_valid_o   (count_valid),
      .entry_o         (entry),
      .entry_valid_o   (entry_valid),
      .entry_ready_i   (entry_ready),
      .err_o           (err),
      .idle_o          (idle),
      .perf_nonzero_o  (perf_nonzero)
  );

  ksv_axi_rd_mux #(
      .axi_rsp_t(tb_rsp_t)
  ) u_mux (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .struct_req_i(struct_req),
      .struct_rsp_o(struct_rsp),
      .coef_req_i  (coef_req),
      .coef_rsp_o  (coef_rsp),
      .axi_req_o   (port_req),
      .axi_rsp_i   (port_rsp)
  );

  // SETTINGS
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned ar_ready_pct;
  int unsigned r_idle_pct;
  int unsigned entry_ready_pct;
  int unsigned open_ready_pct;
  int unsigned coef_pct;
  bit          in_order_r;
  int          errors;
  bit          trace;

  task automatic fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endtask

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // MEMORY IMAGE
  logic [63:0] mem     [logic [63:0]];  // 8-byte words by word address
  logic [ 1:0] bad_beat[logic [63:0]];  // response by beat address

  function automatic logic [63:0] read_word(logic [63:0] addr);
    logic [63:0] key;
    key = addr >> 3;
    if (mem.exists(key)) begin
      return mem[key];
    end
    return {addr[31:0] ^ 32'h5a5a_0f0f, ~addr[63:32]};
  endfunction

  task automatic write_word(logic [63:0] addr, logic [63:0] value);
    mem[addr>>3] = value;
  endtask

  // JOB UNDER TEST
  typedef struct {
    logic [31:0] row;
    int          matrix;
    logic [31:0] column;
    logic [31:0] coef;
    bit          last;
    logic [63:0] addr;
  } exp_entry_t;

  typedef struct {
    logic [31:0] row;
    logic [2:0]  empty;
  } exp_open_t;

  longint unsigned        num_rows;
  logic            [63:0] ptr_base                                         [  NumMat];
  logic            [63:0] entry_base                                       [  NumMat];
  logic            [63:0] ptr                                              [  NumMat]          [$];
  exp_entry_t             exp_entries                                      [       $];
  exp_open_t              exp_opens                                        [       $];
  bit                     exp_err_valid;
  logic            [31:0] exp_err_row;
  status_e                exp_err_code;
  int                     exp_err_entry;  // entries before the failing one
  bit                     exp_err_in_entry;
  longint                 forced_kill;  // -1 when unused
  longint                 forced_kill_cycle;
  bit                     kill_at_emitted;  // kill at or below the row being emitted
  int                     kill_need;  // entries of rows below the kill row
  longint                 kill_point_cycle;  // kill applied and every entry below it out

  // Stream regions by beat address, inclusive
  logic            [63:0] region_lo                                        [2*NumMat];
  logic            [63:0] region_hi                                        [2*NumMat];
  bit                     region_used                                      [2*NumMat];
  int unsigned            beat_reads                                       [logic      [63:0]];
  logic            [63:0] max_ptr_seen                                     [  NumMat];
  bit                     ptr_seen_any                                     [  NumMat];

  // OBSERVED
  int                     got_entries;
  int                     got_opens;
  int                     got_errs;
  logic            [31:0] first_err_row;
  status_e                first_err_code;
  longint                 open_cycle                                       [logic      [31:0]];
  int                     late_opens;
  int                     late_entries;
  longint                 first_entry_cycle;
  longint                 job_start_cycle;
  longint                 entry_cycle_mark                                 [       $];
  longint                 open_cycle_mark                                  [       $];
  int                     starve_no_row;  // emitter queue empty
  int                     starve_beat_full;  // waiting on a beat, emitter queue full
  int                     starve_beat;  // waiting on a beat, emitter queue has room

  // ROW OPEN AND ENTRY CHECKERS
  always @(posedge clk) begin
    if (rst_n) begin
      if (row_open_valid && row_open_ready) begin
        if (got_opens >= exp_opens.size()) begin
          fail($sformatf("unexpected open of row %0d", row_open.row));
        end else if (row_open.row != exp_opens[got_opens].row
                     || row_open.empty != exp_opens[got_opens].empty) begin
          fail($sformatf(
               "open %0d: got row %0d empty %b, expected row %0d empty %b",
               got_opens,
               row_open.row,
               row_open.empty,
               exp_opens[got_opens].row,
               exp_opens[got_opens].empty
               ));
        end
        open_cycle[row_open.row] = cycle;
        open_cycle_mark.push_back(cycle);
        if (forced_kill >= 0 && cycle > forced_kill_cycle + 3 && longint'(row_open.row) >= kill_row) begin
          late_opens++;
        end
        got_opens++;
      end

      // EMITTER STARVATION
      if (got_entries > 0 && got_entries < exp_entries.size() && entry_ready
          && !(entry_valid && entry_ready)) begin
        if (!`TB_UNIT.emit_desc_valid) starve_no_row++;
        else if (!`TB_UNIT.open_desc_room) starve_beat_full++;
        else starve_beat++;
      end

      if (count_valid != (entry_valid && entry_ready)) begin
        fail("count_valid differs from the entry handshake");
      end
      if (perf_nonzero != count_valid) begin
        fail("perf_nonzero differs from count_valid");
      end

      if (entry_valid && entry_ready) begin
        if (got_entries == 0) begin
          first_entry_cycle = cycle;
        end
        entry_cycle_mark.push_back(cycle);
        if (got_entries >= exp_entries.size()) begin
          fail($sformatf("unexpected entry row %0d matrix %0d", entry.row, entry.matrix));
        end else begin
          exp_entry_t e;
          e = exp_entries[got_entries];
          if (entry.row != e.row || int'(entry.matrix) != e.matrix || entry.column != e.column
              || entry.coef_word != e.coef) begin
            fail($sformatf(
                 "entry %0d: got r%0d m%0d col %h coef %h, expected r%0d m%0d col %h coef %h",
                 got_entries,
                 entry.row,
                 entry.matrix,
                 entry.column,
                 entry.coef_word,
                 e.row,
                 e.matrix,
                 e.column,
                 e.coef
                 ));
          end
          if (count.row != e.row || int'(count.matrix) != e.matrix || count.last != e.last) begin
            fail($sformatf(
                 "count %0d: got r%0d m%0d last %0b, expected r%0d m%0d last %0b",
                 got_entries,
                 count.row,
                 count.matrix,
                 count.last,
                 e.row,
                 e.matrix,
                 e.last
                 ));
          end
          if (!open_cycle.exists(entry.row) || open_cycle[entry.row] >= cycle) begin
            fail($sformatf("entry of row %0d before its open was accepted", entry.row));
          end
        end
        if (forced_kill >= 0 && cycle > forced_kill_cycle + 3 && longint'(entry.row) >= kill_row) begin
          late_entries++;
        end
        got_entries++;
      end

      if (err.valid) begin
        if (got_errs == 0) begin
          first_err_row  = err.row;
          first_err_code = err.code;
        end else if (err.row < first_err_row) begin
          fail($sformatf("error row %0d reported after row %0d", err.row, first_err_row));
        end
        got_errs++;
      end
    end
  end

  // KILL ROW, AS KEPT BY THE REGISTER UNIT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_row <= '0;
    end else if (job_start) begin
      kill_row <= job.desc.num_rows;
    end else if (err.valid && err.row < kill_row) begin
      kill_row <= err.row;
    end else if (forced_kill >= 0 && cycle == forced_kill_cycle && row_t'(forced_kill) < kill_row) begin
      kill_row <= row_t'(forced_kill);
    end
  end

  // AXI MEMORY MODEL
  typedef struct {
    int unsigned id;
    logic [63:0] addr;
    int unsigned beats;
    int unsigned sent;
    longint      due;
    bit          is_struct;
  } burst_t;

  burst_t      bursts             [     $];
  bit          id_busy            [AllIds];
  int unsigned struct_outstanding;
  bit          ar_ready_q;
  tb_r_t       r_q;
  bit          r_valid_q;

  // Regions are compared as offsets from their first beat, so that a region
  // ending at 2^64 or running across it to address 0 is still one range
  function automatic int region_of(logic [63:0] beat);
    for (int k = 0; k < 2 * NumMat; k++) begin
      if (region_used[k]
          && ((beat - region_lo[k]) & BeatMask) <= ((region_hi[k] - region_lo[k]) & BeatMask)) begin
        return k;
      end
    end
    return -1;
  endfunction

  task automatic check_struct_ar(axi_ar_t ar);
    int          k;
    int          m;
    logic [63:0] beat;
    logic [63:0] last_beat;
    if (ar.size != 3'(BeatShift) || ar.burst != AxiBurstIncr || (ar.addr & BeatLow) != 0
        || ar.cache != 0 || ar.prot != 0) begin
      fail($sformatf(
           "AR shape: size %0d burst %0d addr %h cache %0d prot %0d",
           ar.size,
           ar.burst,
           ar.addr,
           ar.cache,
           ar.prot
           ));
    end
    if (32'((ar.addr >> BeatShift) % BlockBeats) + 32'(ar.len) > BlockBeats - 1) begin
      fail($sformatf("AR crosses a %0d-byte block: addr %h len %0d", BlockBeats * BeatBytes,
                     ar.addr, ar.len));
    end
    beat = ar.addr >> BeatShift;
    last_beat = beat + 64'(ar.len);
    k = region_of(beat);
    if (k < 0 || region_of(last_beat) != k) begin
      fail($sformatf("AR outside the needed data: addr %h len %0d", ar.addr, ar.len));
      return;
    end
    for (logic [63:0] b = beat; b <= last_beat; b++) begin
      if (beat_reads.exists(b)) begin
        fail($sformatf("beat %h read twice", b << BeatShift));
      end
      beat_reads[b] = 1;
    end
    // Once no row below the kill row needs an entry, every entry read must still
    // serve such a row. The window covers the kill_row register, the emitter's
    // kill point register, the grant, the AR slice and the port register.
    if (k >= NumMat && kill_point_cycle >= 0 && cycle > kill_point_cycle + KillFetchWindow) begin
      logic [63:0] first_killed;
      m = k - NumMat;
      first_killed = ptr[m][forced_kill];
      if (first_killed == ptr[m][0] || ((beat - region_lo[k]) & BeatMask)
          > ((((entry_base[m] + ((first_killed - 1) << 3)) >> BeatShift) - region_lo[k]) & BeatMask)) begin
        fail($sformatf(
             "entry read of matrix %0d at %h after the kill serves only rows at or above %0d",
             m,
             ar.addr,
             forced_kill
             ));
      end
    end
    // Entries may be read only up to the largest pointer already returned,
    // measured from the first entry beat
    if (k >= NumMat) begin
      logic [63:0] first_byte;
      m = k - NumMat;
      first_byte = entry_base[m] + (ptr[m][0] << 3);
      if (!ptr_seen_any[m] || (last_beat << BeatShift) - (first_byte & ~BeatLow)
          >= (first_byte & BeatLow) + ((max_ptr_seen[m] - ptr[m][0]) << 3)) begin
        fail($sformatf(
             "entry read of matrix %0d at %h not justified by a returned pointer",
             m,
             last_beat << BeatShift
             ));
      end
    end
  endtask

  task automatic note_ptr_beat(logic [63:0] beat_addr);
    for (int m = 0; m < NumMat; m++) begin
      if (num_rows == 0) continue;
      for (int w = 0; w < BeatWords; w++) begin
        logic   [63:0] a;
        longint        idx;
        a = beat_addr + 64'(8 * w);
        if (a - ptr_base[m] >= 64'(8 * (num_rows + 1))) continue;
        idx = longint'((a - ptr_base[m]) >> 3);
        if (!ptr_seen_any[m] || ptr[m][idx] > max_ptr_seen[m]) begin
          max_ptr_seen[m] = ptr[m][idx];
          ptr_seen_any[m] = 1;
        end
      end
    end
  endtask

  assign port_rsp.ar_ready = ar_ready_q;
  assign port_rsp.r        = r_q;
  assign port_rsp.r_valid  = r_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_ready_q <= 1'b0;
      r_valid_q  <= 1'b0;
      r_q        <= '0;
      bursts.delete();
      struct_outstanding = 0;
      for (int i = 0; i < AllIds; i++) id_busy[i] = 0;
    end else begin
      // AR
      if (port_req.ar_valid && ar_ready_q) begin
        burst_t b;
        b.id        = port_req.ar.id;
        b.addr      = port_req.ar.addr;
        b.beats     = 32'(port_req.ar.len) + 1;
        b.sent      = 0;
        b.due       = cycle + longint'($urandom_range(lat_max, lat_min));
        b.is_struct = (port_req.ar.id < StructIds);
        if (b.id >= AllIds) begin
          fail($sformatf("ARID %0d out of range", b.id));
        end else if (id_busy[b.id]) begin
          fail($sformatf("ARID %0d reused while in flight", b.id));
        end else begin
          id_busy[b.id] = 1;
        end
        if (trace) begin
          $display("AR @%0d id %0d addr %h len %0d due %0d", cycle, b.id, b.addr, port_req.ar.len,
                   b.due);
        end
        if (b.is_struct) begin
          check_struct_ar(port_req.ar);
          struct_outstanding++;
        end
        bursts.push_back(b);
      end
      ar_ready_q <= chance(ar_ready_pct);

      // R
      r_valid_q  <= 1'b0;
      if (!port_req.r_ready && r_valid_q) begin
        fail("RREADY low on port 0");
      end
      if (!chance(r_idle_pct)) begin
        int ready[$];
        ready.delete();
        for (int i = 0; i < bursts.size(); i++) begin
          if (bursts[i].due <= cycle) begin
            ready.push_back(i);
            if (in_order_r) break;
          end
        end
        if (ready.size() > 0) begin
          int            pick;
          logic   [63:0] beat_addr;
          tb_r_t         r;
          pick      = ready[in_order_r?0 : $urandom_range(ready.size()-1)];
          beat_addr = ((bursts[pick].addr >> BeatShift) + 64'(bursts[pick].sent)) << BeatShift;
          r.id      = AxiIdBits'(bursts[pick].id);
          for (int w = 0; w < BeatWords; w++) begin
            r.data[64*w+:64] = read_word(beat_addr + 64'(8 * w));
          end
          r.resp = AxiRespOkay;
          if (bursts[pick].is_struct && bad_beat.exists(beat_addr >> BeatShift)) begin
            r.resp = bad_beat[beat_addr>>BeatShift];
          end
          if (bursts[pick].is_struct && r.resp == AxiRespOkay) begin
            note_ptr_beat(beat_addr);
          end
          bursts[pick].sent++;
          r.last = (bursts[pick].sent == bursts[pick].beats);
          r_q       <= r;
          r_valid_q <= 1'b1;
          if (trace) begin
            $display("R  @%0d id %0d addr %h last %0d resp %0d", cycle, r.id, beat_addr, r.last,
                     r.resp);
          end
          if (r.last) begin
            id_busy[bursts[pick].id] = 0;
            if (bursts[pick].is_struct) begin
              struct_outstanding--;
            end
            bursts.delete(pick);
          end
        end
      end
    end
  end

  // IDLE CHECK
  always @(posedge clk) begin
    if (rst_n && idle && !job_start && struct_outstanding != 0) begin
      fail($sformatf("idle with %0d structure bursts outstanding", struct_outstanding));
    end
  end

  // TABLE FILL TRAFFIC ON IDS 16 TO 31
  typedef struct {
    logic [63:0] addr;
    bit          busy;
  } fill_t;

  fill_t fills     [NumCoefFills];
  int    fill_sent;
  int    fill_done;
  bit    fill_stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_req <= '0;
      coef_req.r_ready <= 1'b1;
      for (int f = 0; f < NumCoefFills; f++) fills[f].busy = 0;
      fill_sent = 0;
      fill_done = 0;
    end else begin
      if (coef_req.ar_valid && coef_rsp.ar_ready) begin
        coef_req.ar_valid <= 1'b0;
        fill_sent++;
      end
      if (coef_rsp.r_valid) begin
        int          f;
        logic [63:0] beat_addr;
        f = int'(coef_rsp.r.id) - CoefIdBase;
        if (f < 0 || f >= NumCoefFills || !fills[f].busy) begin
          fail($sformatf("fill return on unexpected ID %0d", coef_rsp.r.id));
        end else begin
          beat_addr = fills[f].addr & ~BeatLow;
          for (int w = 0; w < BeatWords; w++) begin
            if (coef_rsp.r.data[64*w+:64] != read_word(beat_addr + 64'(8 * w))) begin
              fail($sformatf("fill data on ID %0d is wrong", coef_rsp.r.id));
              break;
            end
          end
          if (!coef_rsp.r.last) begin
            fail("fill return without RLAST");
          end
          fills[f].busy = 0;
          fill_done++;
        end
      end
      if (struct_rsp.r_valid && coef_rsp.r_valid) begin
        fail("R beat routed to both destinations");
      end
      // A new request only once the last one was taken
      if (!fill_stop && !(coef_req.ar_valid && !coef_rsp.ar_ready) && chance(coef_pct)) begin
        int f;
        f = $urandom_range(NumCoefFills - 1);
        if (!fills[f].busy) begin
          fills[f].busy = 1;
          fills[f].addr = TableBase + 64'((1 << FillSize) * $urandom_range(4095));
          coef_req.ar_valid <= 1'b1;
          coef_req.ar       <= '0;
          coef_req.ar.id    <= AxiIdBits'(CoefIdBase + f);
          coef_req.ar.addr  <= fills[f].addr;
          coef_req.ar.len   <= 8'd0;
          coef_req.ar.size  <= FillSize;
          coef_req.ar.burst <= AxiBurstIncr;
        end
      end
    end
  end

  // Checks the port 0 mux rules on its outputs
  always @(posedge clk) begin
    if (rst_n) begin
      if (struct_rsp.r_valid && port_rsp.r.id >= StructIds) begin
        fail("fill beat routed to the structure unit");
      end
    end
  end

  // SINKS
  // With ring_size set, row_open_ready follows a model of the open-row ring:
  // a row is released ring_lag cycles after its last entry, in order. As in
  // ksv_acc, ready is the registered occupancy below ring_size, so all
  // ring_size slots can be taken.
  int unsigned ring_size;
  int unsigned ring_lag;
  longint      ring_done     [logic [31:0]];
  longint      ring_opened;
  longint      ring_released;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_ready    <= 1'b0;
      row_open_ready <= 1'b0;
      ring_opened   = 0;
      ring_released = 0;
      ring_done.delete();
    end else begin
      entry_ready <= chance(entry_ready_pct);
      if (job_start) begin
        ring_opened   = 0;
        ring_released = 0;
        ring_done.delete();
      end
      if (ring_size == 0) begin
        row_open_ready <= chance(open_ready_pct);
      end else begin
        if (row_open_valid && row_open_ready) begin
          ring_opened++;
          if (row_open.empty == 3'b111) ring_done[row_open.row] = cycle;
        end
        if (count_valid && count.last) begin
          int m;
          m = int'(count.matrix);
          if ((m == 2) || (m == 1 && exp_opens[count.row].empty[2])
              || (m == 0 && exp_opens[count.row].empty[2] && exp_opens[count.row].empty[1])) begin
            ring_done[count.row] = cycle;
          end
        end
        if (ring_released < ring_opened && ring_done.exists(
                32'(ring_released)
            ) && cycle >= ring_done[32'(ring_released)] + longint'(ring_lag)) begin
          ring_released++;
        end
        row_open_ready <= (ring_opened - ring_released) < longint'(ring_size);
      end
    end
  end

  // MATRIX GENERATION
  typedef enum int {
    ShapeMixed,
    ShapeEmpty,
    ShapeFixed4,
    ShapeFixed1,
    ShapeLong,
    ShapeSparse
  } shape_e;

  function automatic int row_length(shape_e shape);
    int unsigned p;
    p = $urandom_range(99);
    case (shape)
      ShapeEmpty:  return 0;
      ShapeFixed4: return 4;
      ShapeFixed1: return 1;
      ShapeLong: begin
        if (p < 20) return 0;
        if (p < 60) return $urandom_range(12, 1);
        return $urandom_range(700, 100);
      end
      ShapeSparse: begin
        if (p < 85) return 0;
        return $urandom_range(3, 1);
      end
      default: begin
        if (p < 30) return 0;
        if (p < 88) return $urandom_range(8, 1);
        if (p < 98) return $urandom_range(40, 9);
        return $urandom_range(400, 100);
      end
    endcase
  endfunction

  function automatic logic [63:0] pick_first_ptr();
    int unsigned p;
    p = $urandom_range(99);
    if (p < 35) return 64'd0;
    if (p < 75) return 64'($urandom_range(5000));
    if (p < 90) return 64'h0000_0000_FFFF_FFFF - 64'($urandom_range(300));
    return {32'($urandom_range(7, 1)), 32'hFFFF_FFFF - 32'($urandom_range(300))};
  endfunction

  // Each array gets its own 4 GiB window and ends up near a window boundary
  task automatic build_job(longint unsigned rows, shape_e shapes[NumMat], logic [31:0] window);
    mem.delete();
    bad_beat.delete();
    num_rows = rows;
    for (int m = 0; m < NumMat; m++) begin
      logic [63:0] first;
      logic [63:0] start_addr;
      ptr[m].delete();
      first = pick_first_ptr();
      ptr_base[m] = {window + 32'(4 * m), 32'hFFFF_FC00} - 64'(8 * $urandom_range(300));
      start_addr = {window + 32'(4 * m + 12), 32'hFFFF_F000} - 64'(8 * $urandom_range(600));
      entry_base[m] = start_addr - (first << 3);
      ptr[m].push_back(first);
      for (longint r = 0; r < longint'(rows); r++) begin
        ptr[m].push_back(ptr[m][r] + 64'(row_length(shapes[m])));
      end
      for (longint i = 0; i <= longint'(rows); i++) begin
        write_word(ptr_base[m] + 64'(8 * i), ptr[m][i]);
      end
      for (logic [63:0] j = first; j < ptr[m][rows]; j++) begin
        write_word(entry_base[m] + (j << 3), {$urandom(), $urandom()});
      end
    end
  endtask

  // REFERENCE MODEL
  function automatic bit beat_is_bad(logic [63:0] addr);
    return bad_beat.exists(addr >> BeatShift);
  endfunction

  function automatic status_e beat_code(logic [63:0] addr);
    return (bad_beat[addr>>BeatShift] == AxiRespDecerr) ? StatusStructDecerr : StatusStructSlverr;
  endfunction

  task automatic build_expected();
    longint  ptr_err_row;
    status_e ptr_err_code;
    longint  stop_row;
    exp_entries.delete();
    exp_opens.delete();
    exp_err_valid    = 0;
    exp_err_in_entry = 0;
    exp_err_entry    = -1;

    // Lowest row touched by a failing pointer beat, lowest matrix first
    ptr_err_row = -1;
    for (longint i = 0; i <= longint'(num_rows) && ptr_err_row < 0 && num_rows > 0; i++) begin
      for (int m = 0; m < NumMat; m++) begin
        if (beat_is_bad(ptr_base[m] + 64'(8 * i))) begin
          ptr_err_row  = (i == 0) ? 0 : i - 1;
          ptr_err_code = beat_code(ptr_base[m] + 64'(8 * i));
          break;
        end
      end
    end
    for (longint r = 0; r < longint'(num_rows); r++) begin
      if (ptr_err_row >= 0 && r >= ptr_err_row) break;
      for (int m = 0; m < NumMat; m++) begin
        if (ptr[m][r+1] < ptr[m][r]) begin
          ptr_err_row  = r;
          ptr_err_code = StatusPointerOrder;
          break;
        end
      end
    end

    stop_row = (ptr_err_row >= 0) ? ptr_err_row : longint'(num_rows);
    for (longint r = 0; r < stop_row; r++) begin
      exp_open_t o;
      o.row = 32'(r);
      for (int m = 0; m < NumMat; m++) begin
        o.empty[m] = (ptr[m][r+1] == ptr[m][r]);
      end
      exp_opens.push_back(o);
      for (int m = 0; m < NumMat; m++) begin
        if (ptr[m][r+1] - ptr[m][r] > 64'd10_000_000) begin
          $display("TEST FAILED");
          $fatal(1, "model: row %0d of matrix %0d is too long to enumerate", r, m);
        end
        for (logic [63:0] j = ptr[m][r]; j < ptr[m][r+1]; j++) begin
          exp_entry_t e;
          logic [63:0] word;
          e.addr   = entry_base[m] + (j << 3);
          word     = read_word(e.addr);
          e.row    = 32'(r);
          e.matrix = m;
          e.column = word[31:0];
          e.coef   = word[63:32];
          e.last   = (j == ptr[m][r+1] - 1);
          if (!exp_err_valid && beat_is_bad(e.addr)) begin
            exp_err_valid    = 1;
            exp_err_in_entry = 1;
            exp_err_row      = 32'(r);
            exp_err_code     = beat_code(e.addr);
            exp_err_entry    = exp_entries.size();
          end
          exp_entries.push_back(e);
        end
      end
    end
    if (!exp_err_valid && ptr_err_row >= 0) begin
      exp_err_valid = 1;
      exp_err_row   = 32'(ptr_err_row);
      exp_err_code  = ptr_err_code;
      exp_err_entry = exp_entries.size();
    end

    // Regions of the needed data, for the read checks
    for (int m = 0; m < NumMat; m++) begin
      logic [63:0] top;
      region_used[m] = (num_rows > 0);
      region_lo[m] = ptr_base[m] >> BeatShift;
      region_hi[m] = (ptr_base[m] + 8 * (num_rows + 1) - 1) >> BeatShift;
      top = ptr[m][0];
      for (longint i = 0; i <= longint'(num_rows); i++) begin
        if (ptr[m][i] > top) top = ptr[m][i];
      end
      region_used[NumMat+m] = (num_rows > 0) && (top > ptr[m][0]);
      region_lo[NumMat+m]   = (entry_base[m] + (ptr[m][0] << 3)) >> BeatShift;
      region_hi[NumMat+m]   = (entry_base[m] + (top << 3) - 1) >> BeatShift;
    end
  endtask

  // JOB RUN
  task automatic run_job(string name, longint kill_at_entry, longint reset_after = -1);
    longint start;
    longint needed_opens;
    int     needed_entries;
    build_expected();
    beat_reads.delete();
    for (int m = 0; m < NumMat; m++) begin
      ptr_seen_any[m] = 0;
      max_ptr_seen[m] = 0;
    end
    got_entries       = 0;
    got_opens         = 0;
    got_errs          = 0;
    late_opens        = 0;
    late_entries      = 0;
    forced_kill       = -1;
    forced_kill_cycle = -1;
    kill_point_cycle  = -1;
    open_cycle.delete();
    entry_cycle_mark.delete();
    open_cycle_mark.delete();
    starve_no_row    = 0;
    starve_beat_full = 0;
    starve_beat      = 0;

    job = '0;
    for (int m = 0; m < NumMat; m++) begin
      job.desc.matrix[m].ptr_base   = ptr_base[m];
      job.desc.matrix[m].entry_base = entry_base[m];
    end
    job.desc.num_rows = row_t'(num_rows);
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    start = cycle;
    job_start_cycle = cycle;
    @(posedge clk);
    if (idle) begin
      fail("idle right after job start");
    end

    while (!idle) begin
      @(posedge clk);
      if (kill_at_entry >= 0 && forced_kill < 0 && got_entries >= kill_at_entry) begin
        longint k;
        if (kill_at_emitted) begin
          k = longint'(entry.row) - longint'($urandom_range(3));
        end else begin
          k = longint'(entry.row) - 6 + longint'($urandom_range(30));
        end
        if (k < 0) k = 0;
        if (k > longint'(num_rows)) k = longint'(num_rows);
        forced_kill_cycle = cycle + 1;
        forced_kill       = k;
        kill_need         = 0;
        while (kill_need < exp_entries.size() && longint'(exp_entries[kill_need].row) < k) begin
          kill_need++;
        end
      end
      if (forced_kill >= 0 && kill_point_cycle < 0 && cycle > forced_kill_cycle
          && got_entries >= kill_need) begin
        kill_point_cycle = cycle;
      end
      if (reset_after >= 0 && cycle - start == reset_after) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        repeat (2) @(posedge clk);
        if (!idle) fail($sformatf("%s: not idle after a reset in mid-job", name));
        $display("%s: reset after %0d cycles with %0d entries out", name, reset_after, got_entries);
        return;
      end
      if (cycle - start > JobTimeout) begin
        $display("TEST FAILED");
        $fatal(1, "%s: job did not finish (%0d entries, %0d opens)", name, got_entries, got_opens);
      end
    end

    // Outcome
    needed_opens   = exp_opens.size();
    needed_entries = exp_entries.size();
    if (exp_err_valid) begin
      if (got_errs == 0) begin
        fail($sformatf(
             "%s: expected error row %0d code %s, none reported",
             name,
             exp_err_row,
             exp_err_code.name()
             ));
      end else if (first_err_row != exp_err_row || first_err_code != exp_err_code) begin
        fail($sformatf(
             "%s: error row %0d code %s, expected row %0d code %s",
             name,
             first_err_row,
             first_err_code.name(),
             exp_err_row,
             exp_err_code.name()
             ));
      end
      needed_entries = exp_err_entry;
      needed_opens   = exp_err_in_entry ? longint'(exp_err_row) + 1 : longint'(exp_err_row);
      if (got_entries != exp_err_entry) begin
        fail($sformatf(
             "%s: %0d entries before the error, expected %0d", name, got_entries, exp_err_entry));
      end
      if (!exp_err_in_entry && got_opens != needed_opens) begin
        fail($sformatf(
             "%s: %0d rows opened before a pointer error at row %0d", name, got_opens, exp_err_row
             ));
      end
    end else if (got_errs != 0) begin
      fail($sformatf(
           "%s: unexpected error row %0d code %s", name, first_err_row, first_err_code.name()));
    end
    if (forced_kill >= 0) begin
      needed_entries = 0;
      while (needed_entries < exp_entries.size()
             && longint'(exp_entries[needed_entries].row) < forced_kill) begin
        needed_entries++;
      end
      needed_opens = forced_kill;
      if (late_opens > 1 || late_entries > 2) begin
        fail($sformatf(
             "%s: %0d opens and %0d entries at or above the kill row after it fell",
             name,
             late_opens,
             late_entries
             ));
      end
    end
    if (got_entries < needed_entries) begin
      fail($sformatf("%s: %0d entries, expected at least %0d", name, got_entries, needed_entries));
    end
    if (got_opens < needed_opens) begin
      fail($sformatf("%s: %0d rows opened, expected at least %0d", name, got_opens, needed_opens));
    end
    if (!exp_err_valid && forced_kill < 0) begin
      if (got_entries != exp_entries.size() || got_opens != exp_opens.size()) begin
        fail($sformatf(
             "%s: %0d of %0d entries and %0d of %0d opens",
             name,
             got_entries,
             exp_entries.size(),
             got_opens,
             exp_opens.size()
             ));
      end
      // Every needed beat was read exactly once
      for (int k = 0; k < 2 * NumMat; k++) begin
        if (!region_used[k]) continue;
        for (logic [63:0] n = 0; n <= ((region_hi[k] - region_lo[k]) & BeatMask); n++) begin
          logic [63:0] b;
          b = (region_lo[k] + n) & BeatMask;
          if (!beat_reads.exists(b)) begin
            fail($sformatf("%s: needed beat %h never read", name, b << BeatShift));
            break;
          end
        end
      end
    end
    if (struct_outstanding != 0) begin
      fail($sformatf("%s: idle with reads outstanding", name));
    end
    $display("%s: rows %0d, entries %0d of %0d, opens %0d, errors %0d, %0d cycles", name, num_rows,
             got_entries, exp_entries.size(), got_opens, got_errs, cycle - start);
  endtask

  // ERROR PLACEMENT
  task automatic mark_bad(logic [63:0] addr);
    bad_beat[addr>>BeatShift] = $urandom_range(1) ? AxiRespDecerr : AxiRespSlverr;
  endtask

  // Marks the last beat of a block inside a row whose entries continue past it
  task automatic mark_entry_block_end(int m);
    for (longint r = 0; r < longint'(num_rows); r++) begin
      for (logic [63:0] j = ptr[m][r]; j + 1 < ptr[m][r+1]; j++) begin
        logic [63:0] a;
        a = entry_base[m] + (j << 3);
        if (((a >> 3) % BlockWords) == BlockWords - 1 && j > ptr[m][r]) begin
          mark_bad(a);
          return;
        end
      end
    end
    mark_bad(entry_base[m] + ((ptr[m][0] + (ptr[m][num_rows] - ptr[m][0]) / 2) << 3));
  endtask

  // TOP OF THE ADDRESS SPACE
  // Moves the pointers or the entries of matrix m so that they end gap bytes below 2^64
  task automatic move_ptr_top(int m, logic [63:0] gap);
    ptr_base[m] = 64'(0) - 64'(8 * (num_rows + 1)) - gap;
    for (longint i = 0; i <= longint'(num_rows); i++) begin
      write_word(ptr_base[m] + 64'(8 * i), ptr[m][i]);
    end
  endtask

  task automatic move_entries_top(int m, logic [63:0] gap);
    logic [63:0] count;
    count = ptr[m][num_rows] - ptr[m][0];
    entry_base[m] = 64'(0) - gap - (count << 3) - (ptr[m][0] << 3);
    for (logic [63:0] j = ptr[m][0]; j < ptr[m][num_rows]; j++) begin
      write_word(entry_base[m] + (j << 3), {$urandom(), $urandom()});
    end
  endtask

  // Adds offset to every pointer of matrix m and moves entry_base down to match,
  // so that the entries keep their addresses
  task automatic shift_ptr(int m, logic [63:0] offset);
    for (longint i = 0; i <= longint'(num_rows); i++) begin
      ptr[m][i] = ptr[m][i] + offset;
      write_word(ptr_base[m] + 64'(8 * i), ptr[m][i]);
    end
    entry_base[m] = entry_base[m] - (offset << 3);
  endtask

  // TESTS
  task automatic set_traffic(bit heavy);
    lat_min         = 50;
    lat_max         = 300;
    ar_ready_pct    = heavy ? 60 : 90;
    r_idle_pct      = heavy ? 20 : 5;
    entry_ready_pct = heavy ? 60 : 90;
    open_ready_pct  = heavy ? 70 : 95;
    coef_pct        = heavy ? 6 : 2;
    in_order_r      = 0;
  endtask

  function automatic shape_e random_shape();
    int unsigned p;
    p = $urandom_range(99);
    if (p < 12) return ShapeEmpty;
    if (p < 25) return ShapeLong;
    if (p < 35) return ShapeSparse;
    return ShapeMixed;
  endfunction

  task automatic random_jobs(int jobs, int max_rows, bit heavy);
    shape_e shapes[NumMat];
    for (int n = 0; n < jobs; n++) begin
      set_traffic(heavy || $urandom_range(1));
      for (int m = 0; m < NumMat; m++) shapes[m] = random_shape();
      build_job(longint'($urandom_range(max_rows, 1)), shapes, 32'($urandom_range(64, 1) * 64));
      run_job($sformatf("random job %0d", n), -1);
    end
  endtask

  string mode;
  int    seed;

  initial begin
    shape_e shapes[NumMat];
    if (!$value$plusargs("mode=%s", mode)) mode = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    errors      = 0;
    cycle       = 0;
    job         = '0;
    job_start   = 1'b0;
    forced_kill = -1;
    kill_at_emitted = 0;
    ring_size   = 0;
    ring_lag    = 0;
    set_traffic(0);
    // Reset starts high and falls before the first clock edge, so every
    // asynchronous reset sees a falling edge whatever the initial state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (!idle) fail("not idle out of reset");
`ifdef TB_LAYOUT
    if (u_dut.Cfg != Cfg || $bits(u_dut.axi_r_data_i) != BeatBits) begin
      fail("the layout wrapper binds another configuration than the testbench");
    end
`endif
    $display("StructBursts %0d, NumOpenRows %0d, beat %0d bits", Cfg.StructBursts, Cfg.NumOpenRows,
             BeatBits);

    case (mode)
      "smoke": begin
        for (int m = 0; m < NumMat; m++) shapes[m] = ShapeMixed;
        build_job(40, shapes, 32'h40);
        run_job("smoke mixed", -1);
        shapes[MatB] = ShapeEmpty;
        build_job(25, shapes, 32'h80);
        run_job("smoke empty B", -1);
      end

      "random": random_jobs(10, 600, 0);

      "heavy": random_jobs(8, 400, 1);

      "edges": begin
        for (int m = 0; m < NumMat; m++) shapes[m] = ShapeEmpty;
        build_job(0, shapes, 32'h100);
        run_job("no rows", -1);
        build_job(300, shapes, 32'h140);
        run_job("all rows empty", -1);
        shapes[MatA] = ShapeSparse;
        build_job(500, shapes, 32'h180);
        run_job("A sparse, B and C empty", -1);
        for (int m = 0; m < NumMat; m++) shapes[m] = ShapeLong;
        build_job(60, shapes, 32'h1c0);
        run_job("long rows", -1);
        for (int m = 0; m < NumMat; m++) shapes[m] = ShapeMixed;
        build_job(1, shapes, 32'h200);
        run_job("one row", -1);
      end

      "ptr_order": begin
        for (int n = 0; n < 4; n++) begin
          int            m;
          longint        r;
          logic   [63:0] step;
          for (int k = 0; k < NumMat; k++) shapes[k] = (n == 3) ? ShapeLong : ShapeMixed;
          build_job(200, shapes, 32'(64 + 64 * n));
          m = $urandom_range(NumMat - 1);
          r = (n == 0) ? 0 : longint'($urandom_range(199));
          // Drop ptr[r+1] below ptr[r], raising ptr[r] first so that nothing wraps
          step = 64'($urandom_range(5, 1));
          if (ptr[m][r] < step) begin
            ptr[m][r] = ptr[m][r] + step;
            write_word(ptr_base[m] + 64'(8 * r), ptr[m][r]);
          end
          ptr[m][r+1] = ptr[m][r] - step;
          write_word(ptr_base[m] + 64'(8 * (r + 1)), ptr[m][r+1]);
          run_job($sformatf("decreasing pointer m%0d r%0d", m, r), -1);
        end
        random_jobs(1, 200, 0);
      end

      "ptr_err": begin
        for (int n = 0; n < 5; n++) begin
          int     m;
          longint i;
          for (int k = 0; k < NumMat; k++) shapes[k] = ShapeMixed;
          build_job(300, shapes, 32'(64 + 64 * n));
          m = $urandom_range(NumMat - 1);
          i = (n == 0) ? 0 : (n == 1) ? 300 : longint'($urandom_range(300));
          mark_bad(ptr_base[m] + 64'(8 * i));
          run_job($sformatf("pointer beat error m%0d at pointer %0d", m, i), -1);
        end
        random_jobs(1, 200, 0);
      end

      "entry_err": begin
        for (int n = 0; n < 6; n++) begin
          int m;
          for (int k = 0; k < NumMat; k++) shapes[k] = (n < 4) ? ShapeLong : ShapeMixed;
          build_job(150, shapes, 32'(64 + 64 * n));
          m = n % NumMat;
          if (n < 4) begin
            mark_entry_block_end(m);
          end else begin
            mark_bad(entry_base[m] + ((ptr[m][0] + 64'($urandom_range(
                     32'(ptr[m][num_rows] - ptr[m][0] - 1)))) << 3));
          end
          run_job($sformatf("entry beat error in matrix %0d", m), -1);
        end
        random_jobs(1, 200, 0);
      end

      "kill": begin
        for (int n = 0; n < 5; n++) begin
          set_traffic(n % 2);
          for (int k = 0; k < NumMat; k++) shapes[k] = (n == 2) ? ShapeLong : ShapeMixed;
          build_job(800, shapes, 32'(64 + 64 * n));
          run_job($sformatf("kill %0d", n), longint'($urandom_range(1500, 10)));
        end
        random_jobs(2, 300, 1);
      end

      "rate": begin
        longint a;
        longint b;
        int     lo;
        int     hi;
        real    rate;
        if (!$value$plusargs("latency=%d", lat_min)) lat_min = 200;
        lat_max         = lat_min;
        ar_ready_pct    = 100;
        r_idle_pct      = 0;
        entry_ready_pct = 100;
        open_ready_pct  = 100;
        coef_pct        = 0;
        in_order_r      = 1;
        for (int m = 0; m < NumMat; m++) shapes[m] = ShapeFixed4;
        build_job(4096, shapes, 32'h400);
        run_job("rate", -1);
        lo   = entry_cycle_mark.size() / 10;
        hi   = entry_cycle_mark.size() - 1 - lo;
        a    = entry_cycle_mark[lo];
        b    = entry_cycle_mark[hi];
        rate = real'(hi - lo) / real'(b - a);
        $display("RATE streaming %0.3f entries per cycle (entries %0d to %0d), whole job %0.3f",
                 rate, lo, hi,
                 real'(got_entries) / real'(entry_cycle_mark[$] - first_entry_cycle + 1));
        if (rate < 0.95) begin
          fail($sformatf("streaming rate %0.3f is below 0.95", rate));
        end

        // Rows with no entry open at one per cycle
        for (int m = 0; m < NumMat; m++) shapes[m] = ShapeEmpty;
        build_job(4096, shapes, 32'h480);
        run_job("empty rate", -1);
        lo   = open_cycle_mark.size() / 10;
        hi   = open_cycle_mark.size() - 1 - lo;
        rate = real'(hi - lo) / real'(open_cycle_mark[hi] - open_cycle_mark[lo]);
        $display("RATE empty rows: %0.3f opens per cycle", rate);
        if (rate < 0.95) begin
          fail($sformatf("empty-row open rate %0.3f is below 0.95", rate));
        end

        // One entry per row in A only
        shapes[MatA] = ShapeFixed4;
        build_job(4096, shapes, 32'h4c0);
        run_job("A only rate", -1);
        lo   = entry_cycle_mark.size() / 10;
        hi   = entry_cycle_mark.size() - 1 - lo;
        rate = real'(hi - lo) / real'(entry_cycle_mark[hi] - entry_cycle_mark[lo]);
        $display("RATE A only, 4 per row: %0.3f entries per cycle", rate);
        if (rate < 0.95) begin
          fail($sformatf("A-only rate %0.3f is below 0.95", rate));
        end

      end

      "rate_short": begin
        int  lo;
        int  hi;
        real rate;
        if (!$value$plusargs("latency=%d", lat_min)) lat_min = 200;
        lat_max         = lat_min;
        ar_ready_pct    = 100;
        r_idle_pct      = 0;
        entry_ready_pct = 100;
        open_ready_pct  = 100;
        coef_pct        = 0;
        in_order_r      = 1;
        for (int m = 0; m < NumMat; m++) shapes[m] = ShapeEmpty;
        // One entry per row in A only, so a new row starts in every cycle
        shapes[MatA] = ShapeFixed1;
        build_job(4096, shapes, 32'h580);
        run_job("one-entry rows rate", -1);
        lo   = entry_cycle_mark.size() / 10;
        hi   = entry_cycle_mark.size() - 1 - lo;
        rate = real'(hi - lo) / real'(entry_cycle_mark[hi] - entry_cycle_mark[lo]);
        $display("RATE A only, 1 per row: %0.3f entries per cycle", rate);
        $display("starved cycles: no row %0d, beat with emitter queue full %0d, beat %0d",
                 starve_no_row, starve_beat_full, starve_beat);
        if (rate < 0.95) begin
          fail($sformatf("one-entry-row rate %0.3f is below 0.95", rate));
        end
      end

      "kill_fetch": begin
        // Kills at or below the row being emitted, as the block's own error
        // reports and abort give them, in jobs of short rows
        kill_at_emitted = 1;
        for (int n = 0; n < 16; n++) begin
          set_traffic(n % 2);
          ar_ready_pct = 100;
          for (int k = 0; k < NumMat; k++) begin
            shapes[k] = (k == n % NumMat) ? ShapeFixed1 : ((n % 4 < 2) ? ShapeEmpty : ShapeFixed4);
          end
          build_job(3000, shapes, 32'(64 + 64 * n));
          run_job($sformatf("kill at the emitter %0d", n), longint'($urandom_range(800, 5)));
        end
        kill_at_emitted = 0;
        random_jobs(2, 300, 0);
      end

      "rate_one": begin
        int     matrices;
        int     rows;
        longint span;
        longint startup_bound;
        real    rate;
        real    floor_rate;
        if (!$value$plusargs("latency=%d", lat_min)) lat_min = 200;
        if (!$value$plusargs("matrices=%d", matrices)) matrices = 1;
        if (!$value$plusargs("rows=%d", rows)) rows = 65536;
        if (!$value$plusargs("ring=%d", ring_size)) ring_size = 0;
        if (!$value$plusargs("ring_lag=%d", ring_lag)) ring_lag = 0;
        lat_max         = lat_min;
        ar_ready_pct    = 100;
        r_idle_pct      = 0;
        entry_ready_pct = 100;
        open_ready_pct  = 100;
        coef_pct        = 0;
        in_order_r      = 1;
        for (int m = 0; m < NumMat; m++) shapes[m] = (m < matrices) ? ShapeFixed1 : ShapeEmpty;
        build_job(longint'(rows), shapes, 32'h600);
        run_job($sformatf("one-entry rows in %0d matrices", matrices), -1);
        // The unit's rate is one entry per cycle, so the job may take its
        // entries plus a start-up of startup_bound cycles from job_start to the
        // last entry. Start-up is the pointer read, up to two blocks of rows
        // before the first full entry block of every matrix is justified, one
        // more block while the pointer streams hold their first slots, the
        // entry read, and 64 cycles of pipeline.
        startup_bound = 2 * longint'(lat_min) + 3 * BlockWords + 64;
        span          = entry_cycle_mark[$] - job_start_cycle + 1;
        rate          = real'(got_entries) / real'(span);
        floor_rate    = real'(got_entries) / real'(longint'(got_entries) + startup_bound);
        $display("RATE one-entry rows in %0d of 3 matrices at latency %0d, ring %0d: %0.4f, threshold %0.4f",
                 matrices, lat_min, ring_size, rate, floor_rate);
        $display("%0d entries in %0d cycles, start-up bound %0d, first entry after %0d cycles",
                 got_entries, span, startup_bound, first_entry_cycle - job_start_cycle);
        if (rate < floor_rate) begin
          fail($sformatf("one-entry-row rate %0.4f is below %0.4f", rate, floor_rate));
        end
      end

      "ring_rate": begin
        int  lo;
        int  hi;
        real rate;
        lat_min         = 200;
        lat_max         = 200;
        ar_ready_pct    = 100;
        r_idle_pct      = 0;
        entry_ready_pct = 100;
        coef_pct        = 0;
        in_order_r      = 1;
        ring_size       = Cfg.NumOpenRows;
        ring_lag        = 280;
        for (int m = 0; m < NumMat; m++) shapes[m] = ShapeFixed1;
        build_job(4096, shapes, 32'h500);
        run_job("ring rate", -1);
        lo   = entry_cycle_mark.size() / 10;
        hi   = entry_cycle_mark.size() - 1 - lo;
        rate = real'(hi - lo) / real'(entry_cycle_mark[hi] - entry_cycle_mark[lo]);
        $display("RATE one entry per row per matrix, %0d-row ring released %0d cycles late: %0.3f",
                 ring_size, ring_lag, rate);
        if (rate < 0.75) begin
          fail($sformatf("one-entry-row rate %0.3f is below 0.75", rate));
        end
        for (int m = 0; m < NumMat; m++) shapes[m] = ShapeFixed4;
        build_job(4096, shapes, 32'h540);
        run_job("ring rate 4", -1);
        lo   = entry_cycle_mark.size() / 10;
        hi   = entry_cycle_mark.size() - 1 - lo;
        rate = real'(hi - lo) / real'(entry_cycle_mark[hi] - entry_cycle_mark[lo]);
        $display("RATE four entries per row per matrix, same ring: %0.3f", rate);
        if (rate < 0.95) begin
          fail($sformatf("four-entry-row rate %0.3f with the ring is below 0.95", rate));
        end
      end

      "stall": begin
        for (int n = 0; n < 6; n++) begin
          set_traffic(1);
          open_ready_pct  = 15;
          entry_ready_pct = 25;
          for (int k = 0; k < NumMat; k++) shapes[k] = random_shape();
          build_job(250, shapes, 32'(64 + 64 * n));
          run_job($sformatf("stall %0d", n), (n % 2) ? longint'($urandom_range(400, 5)) : -1);
        end
      end

      "reset": begin
        for (int n = 0; n < 4; n++) begin
          set_traffic(1);
          for (int k = 0; k < NumMat; k++) shapes[k] = random_shape();
          build_job(300, shapes, 32'(64 + 64 * n));
          run_job($sformatf("reset %0d", n), -1, longint'($urandom_range(2000, 5)));
          random_jobs(1, 200, 1);
        end
      end

      "top_end": begin
        logic [63:0] gaps[4] = '{64'd0, 64'd32, 64'd64, 64'd1024};
        for (int g = 0; g < 4; g++) begin
          for (int kind = 0; kind < 2; kind++) begin
            int     m;
            longint rows;
            m = (2 * g + kind) % NumMat;
            rows = (g == 0 && kind == 0) ? 40 : longint'($urandom_range(300, 20));
            set_traffic(kind);
            for (int k = 0; k < NumMat; k++) shapes[k] = random_shape();
            shapes[m] = ShapeMixed;
            do begin
              build_job(rows, shapes, 32'(64 + 64 * (2 * g + kind)));
            end while (ptr[m][num_rows] == ptr[m][0]);
            if (kind == 0) begin
              move_ptr_top(m, gaps[g]);
              run_job($sformatf("pointers of matrix %0d end %0d bytes below 2^64", m, gaps[g]), -1);
            end else begin
              move_entries_top(m, gaps[g]);
              run_job($sformatf("entries of matrix %0d end %0d bytes below 2^64", m, gaps[g]), -1);
            end
          end
        end
      end

      // A negative gap makes an array run across 2^64 to address 0
      "wrap": begin
        for (int n = 0; n < 4; n++) begin
          int     m;
          longint rows;
          m = n % NumMat;
          rows = longint'($urandom_range(300, 40));
          set_traffic(n % 2);
          for (int k = 0; k < NumMat; k++) shapes[k] = random_shape();
          shapes[m] = ShapeMixed;
          do begin
            build_job(rows, shapes, 32'(64 + 64 * n));
          end while (ptr[m][num_rows] - ptr[m][0] < 16);
          case (n)
            0: begin
              move_ptr_top(m, 64'(0) - 64'(8 * $urandom_range(32'(rows), 1)));
              run_job($sformatf("pointers of matrix %0d across 2^64", m), -1);
            end
            1: begin
              move_entries_top(m, 64'(0) - (((ptr[m][num_rows] - ptr[m][0]) >> 1) << 3));
              run_job($sformatf("entries of matrix %0d across 2^64", m), -1);
            end
            2: begin
              shift_ptr(m, 64'h2000_0000_0000_0000 - ptr[m][0] - 64'($urandom_range(
                        32'(ptr[m][num_rows] - ptr[m][0] - 1), 1)));
              run_job($sformatf("entry indices of matrix %0d across 2^61", m), -1);
            end
            default: begin
              shift_ptr(m, 64'h2000_0000_0000_0000 - ptr[m][0] - 64'($urandom_range(
                        32'(ptr[m][num_rows] - ptr[m][0] - 1), 1)));
              move_entries_top(m, 64'(0) - (((ptr[m][num_rows] - ptr[m][0]) >> 1) << 3));
              run_job($sformatf("entries of matrix %0d across 2^61 and 2^64", m), -1);
            end
          endcase
        end
      end

      default: fail($sformatf("unknown mode %s", mode));
    endcase

    fill_stop = 1;
    repeat (400) @(posedge clk);
    if (fill_sent != fill_done) begin
      fail($sformatf("%0d table fills sent, %0d returned", fill_sent, fill_done));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
