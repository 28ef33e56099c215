// Unit testbench of ksv_gather with an AXI memory, an accumulator credit model and a scoreboard.
module ksv_gather_tb;
  import ksv_pkg::*;

  // GATHER_LAYOUT places the layout wrapper, and Cfg and BeatBits repeat what it
  // reduces. GATHER_WIDE runs 64 tags, 512 elements and 33 bits on the 512-bit beat,
  // alone or with GATHER_LITE.
  function automatic ksv_cfg_t tb_cfg(ksv_cfg_t build_cfg);
    ksv_cfg_t cfg = build_cfg;
`ifdef GATHER_LAYOUT
    cfg.NumTags = 32;
    cfg.WitnessCacheLines = 128;
    cfg.ElemWidth = 33;
`elsif GATHER_WIDE
    cfg.NumTags = 64;
    cfg.WitnessCacheLines = 512;
    cfg.ElemWidth = 33;
`endif
    return cfg;
  endfunction

`ifdef GATHER_LITE
  localparam ksv_cfg_t Cfg = tb_cfg(KsvLiteCfg);
`else
  localparam ksv_cfg_t Cfg = tb_cfg(KsvFullCfg);
`endif
`ifdef GATHER_LAYOUT
  localparam int unsigned BeatBits = 128;
`else
  localparam int unsigned BeatBits = AxiDataBits;
`endif
  localparam int unsigned NumTags = Cfg.NumTags;
  localparam int unsigned NumLines = Cfg.WitnessCacheLines / 2;
  localparam longint Watchdog = 2000000;

  // An element takes ElemWidth/8 bytes rounded up to a power of two
  localparam int unsigned ElemWidth = Cfg.ElemWidth;
  localparam int unsigned ElemOffBits = $clog2((ElemWidth + 7) / 8);
  localparam int unsigned ElemBytes = 1 << ElemOffBits;
  localparam int unsigned SlotWidth = 8 * ElemBytes;
  localparam int unsigned BeatOffBits = $clog2(BeatBits / 8);
  localparam int unsigned BeatSlots = BeatBits / SlotWidth;
  localparam logic [2:0] SizeElem = 3'(ElemOffBits);
  localparam logic [2:0] SizeLine = 3'(ElemOffBits + 1);

  typedef struct {
    ksv_centry_t entry;
    longint      not_before;
    int          alloc;         // fill allocation of a pending entry, or -1
    bit          keep_pending;  // still pending when it leaves after its result
    bit          hold;          // holds its number until it leaves, as inside ksv_coef
  } item_t;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  initial forever #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // DUT
  ksv_job_t      job;
  logic          job_start;
  row_t          kill_row;
  ksv_centry_t   centry;
  logic          centry_valid;
  logic          centry_ready;
  axi_rd_req_t   axi_req;
  axi_rd_rsp_t   axi_rsp;
  logic          small_valid;
  small_coef_t   small_coef;
  elem_t         small_elem;
  ksv_mul_meta_t small_meta;
  logic          mont_valid;
  elem_t         mont_coef;
  elem_t         mont_elem;
  ksv_mul_meta_t mont_meta;
  logic          small_credit;
  logic          mont_credit;
  ksv_err_t      err;
  logic          idle;
  logic          perf_wit_read;
  logic          perf_cache_lookup;
  logic          perf_cache_hit;
  logic          perf_cache_merge;
  ksv_fill_result_t fill_result;
  logic             fill_result_valid;
  logic      [1:0]  fill_release;
  fill_idx_t [1:0]  fill_release_id;

`ifdef GATHER_LAYOUT
  `define GATHER_DUT u_dut.u_unit
  ksv_gather_pnr #(
    .Lite(1'b0)
  ) u_dut (
`else
  `define GATHER_DUT u_dut
  ksv_gather #(
    .Cfg      (Cfg),
    .axi_req_t(axi_rd_req_t),
    .axi_rsp_t(axi_rd_rsp_t)
  ) u_dut (
`endif
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .job_i              (job),
    .job_start_i        (job_start),
    .kill_row_i         (kill_row),
    .centry_i           (centry),
    .centry_valid_i     (centry_valid),
    .centry_ready_o     (centry_ready),
    .fill_result_i      (fill_result),
    .fill_result_valid_i(fill_result_valid),
    .fill_release_o     (fill_release),
    .fill_release_id_o  (fill_release_id),
    .axi_req_o          (axi_req),
    .axi_rsp_i          (axi_rsp),
    .small_valid_o      (small_valid),
    .small_coef_o       (small_coef),
    .small_elem_o       (small_elem),
    .small_meta_o       (small_meta),
    .mont_valid_o       (mont_valid),
    .mont_coef_o        (mont_coef),
    .mont_elem_o        (mont_elem),
    .mont_meta_o        (mont_meta),
    .small_credit_i     (small_credit),
    .mont_credit_i      (mont_credit),
    .err_o              (err),
    .idle_o             (idle),
    .perf_wit_read_o    (perf_wit_read),
    .perf_cache_lookup_o(perf_cache_lookup),
    .perf_cache_hit_o   (perf_cache_hit),
    .perf_cache_merge_o (perf_cache_merge)
  );

  // KNOBS
  string       mode;
  int unsigned num_entries;
  int unsigned num_jobs;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned err_permille;
  int unsigned range_permille;
  int unsigned table_permille;
  int unsigned stall_permille;
  int unsigned ar_stall_permille;
  int unsigned credit_max;
  int unsigned window;
  int unsigned min_rate;
  int unsigned min_lookup_rate;
  int unsigned pend_permille;
  int unsigned fill_err_permille;
  int unsigned fill_lat_min;
  int unsigned fill_lat_max;
  int unsigned fill_report;
  bit          in_order;

  int          failures = 0;

  function automatic void fail(string what);
    $display("ERROR at cycle %0d: %s", cycle, what);
    failures++;
    if (failures > 10) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  // MEMORY IMAGE
  // Each element slot is a hash of its address and the job salt, and an
  // element is the low ElemWidth bits of its slot.
  logic [63:0] salt;

  function automatic logic [63:0] mix(logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic elem_t image(addr_t addr);
    elem_t value;
    for (int w = 0; w < 4; w++) begin
      value[64*w+:64] = mix((addr >> ElemOffBits) * 4 + 64'(w) ^ salt);
    end
    return value & ((elem_t'(1) << SlotWidth) - 1);
  endfunction

  // The low ElemWidth bits of a field element, which are all a reduced build carries
  function automatic elem_t field(elem_t value);
    return (ElemWidth >= ElemBits) ? value : value & ((elem_t'(1) << ElemWidth) - 1);
  endfunction

  function automatic addr_t elem_addr(col_t column);
    return job.desc.witness_base + 64'(column) * ElemBytes;
  endfunction

  function automatic elem_t element(col_t column);
    return field(image(elem_addr(column)));
  endfunction

  // SCOREBOARD
  int   expected        [string];
  bit   range_rows      [row_t];
  bit   errored_beat    [longint];
  bit   beat_rows       [string];
  int   sent_in_range;
  int   sent_total;
  row_t kill_hist;
  int   reports_range;
  int   reports_witness;
  bit   witness_rows    [row_t];

  function automatic string pair_key(row_t row, matrix_e matrix, logic is_table, elem_t coef,
                                     elem_t elem);
    return $sformatf("%0d/%0d/%0d/%h/%h", row, matrix, is_table, coef, elem);
  endfunction

  function automatic longint beat_of(col_t column);
    return longint'(elem_addr(column) >> BeatOffBits);
  endfunction

  // RATE
  longint first_accept;
  longint last_dispatch;
  longint first_lookup;
  longint last_lookup;
  int     both_ports;  // cycles with an allocation and a return on the line state

  // Reads, merges and hits a directed job must produce, or -1
  int     expect_reads = -1;
  int     expect_merges = -1;
  int     expect_hits = -1;

  // COEFFICIENT FILL MODEL
  // The testbench plays the fill side of ksv_coef. An allocation binds to
  // the lowest free fill number, which toggles that number's generation,
  // and sends one result. The number is free again once the result is sent
  // and every entry that carried it has been released.
  typedef struct {
    elem_t      value;
    bit         failed;
    logic [1:0] resp;
    longint     bind_at;   // relative to the job, -1 to bind with the first entry
    longint     due;       // result time relative to the job, -1 for a delay after binding
    int         delay;
    bit         bound;
    bit         sent;
    bit         freed;
    fill_idx_t  fill;
    logic       gen;
    longint     bound_cycle;
    int         carried;   // pending entries sent and not yet released
    int         held;      // holding entries not yet sent
    row_t       min_row;
  } alloc_t;

  typedef struct {
    longint due;
    row_t   row;
  } coef_report_t;

  alloc_t       allocs      [$];
  int           holder      [NumCoefFills];
  logic         last_gen    [NumCoefFills];
  coef_report_t coef_reports[$];
  int           pending_sent;
  int           releases;
  int           centry_alloc;
  int           fills_failed;
  int           bind_stalls;   // cycles the source waited for a free fill number

  function automatic int new_alloc(bit failed, longint bind_at, longint due);
    alloc_t a;
    a.value       = {$urandom(), $urandom(), $urandom(), $urandom(),
                     $urandom(), $urandom(), $urandom(), $urandom()};
    a.failed      = failed;
    a.resp        = $urandom_range(1) ? AxiRespSlverr : AxiRespDecerr;
    a.bind_at     = bind_at;
    a.due         = due;
    a.delay       = int'($urandom_range(fill_lat_max, fill_lat_min));
    a.bound       = 1'b0;
    a.sent        = 1'b0;
    a.freed       = 1'b0;
    a.fill        = '0;
    a.gen         = 1'b0;
    a.bound_cycle = 0;
    a.carried     = 0;
    a.held        = 0;
    a.min_row     = '1;
    allocs.push_back(a);
    return allocs.size() - 1;
  endfunction

  function automatic bit try_bind(int a);
    for (int f = 0; f < int'(NumCoefFills); f++) begin
      if (holder[f] < 0) begin
        holder[f]            = a;
        last_gen[f]          = !last_gen[f];
        allocs[a].bound      = 1'b1;
        allocs[a].fill       = fill_idx_t'(f);
        allocs[a].gen        = last_gen[f];
        allocs[a].bound_cycle = cycle;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit fills_quiet();
    foreach (allocs[a]) begin
      if (!allocs[a].freed) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_result_valid <= 1'b0;
      fill_result       <= '0;
      for (int f = 0; f < int'(NumCoefFills); f++) begin
        holder[f]   = -1;
        last_gen[f] = 1'($urandom_range(1));
      end
    end else begin
      int pick;

      // Releases, one per entry that carried a number
      for (int k = 0; k < 2; k++) begin
        if (fill_release[k]) begin
          int h;
          h = holder[fill_release_id[k]];
          if (h < 0 || allocs[h].carried == 0) begin
            fail($sformatf("release of fill %0d that no entry carries", fill_release_id[k]));
          end else begin
            allocs[h].carried--;
            releases++;
          end
        end
      end

      // Free numbers
      for (int f = 0; f < int'(NumCoefFills); f++) begin
        if (holder[f] >= 0 && allocs[holder[f]].sent && allocs[holder[f]].carried == 0 &&
            allocs[holder[f]].held == 0) begin
          allocs[holder[f]].freed = 1'b1;
          holder[f] = -1;
        end
      end

      // Bind by time, or with the first entry at the head of the source
      foreach (allocs[a]) begin
        if (!allocs[a].bound && allocs[a].bind_at >= 0 && cycle >= script_start + allocs[a].bind_at) begin
          void'(try_bind(a));
        end
      end
      if (source_q.size() != 0 && source_q[0].alloc >= 0 && !allocs[source_q[0].alloc].bound &&
          cycle >= script_start + source_q[0].not_before) begin
        if (!try_bind(source_q[0].alloc)) bind_stalls++;
      end

      // One result per cycle, no backpressure
      fill_result_valid <= 1'b0;
      pick = -1;
      foreach (allocs[a]) begin
        if (pick < 0 && allocs[a].bound && !allocs[a].sent) begin
          longint due;
          due = allocs[a].due >= 0 ? script_start + allocs[a].due :
                                     allocs[a].bound_cycle + longint'(allocs[a].delay);
          if (cycle >= due) pick = a;
        end
      end
      if (pick >= 0) begin
        ksv_fill_result_t result;
        result.fill   = allocs[pick].fill;
        result.gen    = allocs[pick].gen;
        result.failed = allocs[pick].failed;
        result.value  = allocs[pick].failed ? {8{$urandom()}} : allocs[pick].value;
        fill_result       <= result;
        fill_result_valid <= 1'b1;
        allocs[pick].sent = 1'b1;
        if (allocs[pick].failed) begin
          coef_report_t report;
          report.due = cycle + longint'(fill_report);
          report.row = allocs[pick].min_row;
          coef_reports.push_back(report);
          fills_failed++;
        end
      end
    end
  end

  // ENTRY SOURCE
  item_t source_q[$];
  longint script_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      centry_valid <= 1'b0;
      centry       <= '0;
    end else begin
      if (!centry_valid || centry_ready) begin
        bit offer;
        offer = $urandom_range(999) >= stall_permille;
        centry_valid <= 1'b0;
        if (offer && source_q.size() != 0 && cycle >= script_start + source_q[0].not_before) begin
          item_t item;
          int    a;
          item = source_q[0];
          a    = item.alloc;
          if (a < 0) begin
            void'(source_q.pop_front());
            centry       <= item.entry;
            centry_valid <= 1'b1;
            centry_alloc <= -1;
          end else if (allocs[a].bound) begin
            // Entries behind a returned fill hit in ksv_coef, and entries
            // behind a failed fill are dropped there
            void'(source_q.pop_front());
            if (item.hold) allocs[a].held--;
            if (allocs[a].sent && (allocs[a].failed || !item.keep_pending || allocs[a].freed)) begin
              if (!allocs[a].failed) begin
                item.entry.coef = allocs[a].value;
                centry       <= item.entry;
                centry_valid <= 1'b1;
                centry_alloc <= -1;
              end
            end else begin
              item.entry.pending  = 1'b1;
              item.entry.fill     = allocs[a].fill;
              item.entry.fill_gen = allocs[a].gen;
              allocs[a].carried++;
              pending_sent++;
              centry       <= item.entry;
              centry_valid <= 1'b1;
              centry_alloc <= a;
            end
          end
        end
      end
    end
  end

  // AXI MEMORY
  bit           out_valid       [NumTags];
  addr_t        out_addr        [NumTags];
  logic   [2:0] out_size        [NumTags];
  longint       out_due         [NumTags];
  longint       out_issued      [NumTags];
  logic   [1:0] out_resp        [NumTags];
  int           lat_override_q  [      $];
  logic   [1:0] resp_override_q [      $];
  int           ar_count;
  int           ar_wide;
  int           perf_read_count;
  int           outstanding;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_rsp.ar_ready <= 1'b0;
      axi_rsp.r_valid  <= 1'b0;
      axi_rsp.r        <= '0;
      for (int i = 0; i < NumTags; i++) begin
        out_valid[i] = 1'b0;
      end
      outstanding = 0;
    end else begin
      int unsigned id;
      addr_t       end_addr;
      int          due_ids  [$];

      due_ids.delete();
      // Request channel
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        id = int'(axi_req.ar.id);
        end_addr = elem_addr(col_t'(0)) + 64'(job.desc.witness_len) * ElemBytes;
        ar_count++;
        if (axi_req.ar.size == SizeLine) ar_wide++;
        if (id >= NumTags) fail($sformatf("ARID %0d out of range", id));
        else if (out_valid[id]) fail($sformatf("ARID %0d reused while in flight", id));
        if (axi_req.ar.len != 8'd0) fail("ARLEN not 0");
        if (axi_req.ar.burst != AxiBurstIncr) fail("ARBURST not INCR");
        if (axi_req.ar.size != SizeElem && axi_req.ar.size != SizeLine) begin
          fail($sformatf("ARSIZE %0d, not %0d or %0d", axi_req.ar.size, SizeElem, SizeLine));
        end
        if (!Cfg.WitnessCache && axi_req.ar.size != SizeElem) fail("line read without cache");
        if ((axi_req.ar.addr & ((64'd1 << axi_req.ar.size) - 1)) != 0) fail("ARADDR unaligned");
        if (axi_req.ar.addr < job.desc.witness_base ||
            axi_req.ar.addr + (64'd1 << axi_req.ar.size) > end_addr) begin
          fail($sformatf("read at %h outside the witness", axi_req.ar.addr));
        end
        if (id < NumTags) begin
          int lat;
          lat = int'($urandom_range(lat_max, lat_min));
          if (lat_override_q.size() != 0) lat = lat_override_q.pop_front();
          out_valid[id]  = 1'b1;
          out_addr[id]   = axi_req.ar.addr;
          out_size[id]   = axi_req.ar.size;
          out_due[id]    = cycle + longint'(lat);
          out_issued[id] = cycle;
          out_resp[id]   = AxiRespOkay;
          if (resp_override_q.size() != 0) begin
            out_resp[id] = resp_override_q.pop_front();
          end else if ($urandom_range(999) < err_permille) begin
            out_resp[id] = $urandom_range(1) ? AxiRespSlverr : AxiRespDecerr;
          end
          outstanding++;
        end
      end
      axi_rsp.ar_ready <= ($urandom_range(999) >= ar_stall_permille);

      // Return channel, any order among the due reads
      if (!axi_req.r_ready) fail("RREADY low");
      axi_rsp.r_valid <= 1'b0;
      for (int i = 0; i < NumTags; i++) begin
        if (out_valid[i] && out_due[i] <= cycle) due_ids.push_back(i);
      end
      if (due_ids.size() != 0) begin
        int pick;
        addr_t beat;
        axi_r_t r;
        pick = 0;
        if (in_order) begin
          for (int k = 1; k < due_ids.size(); k++) begin
            if (out_issued[due_ids[k]] < out_issued[due_ids[pick]]) pick = k;
          end
        end else begin
          pick = int'($urandom_range(due_ids.size() - 1));
        end
        id = due_ids[pick];
        beat = out_addr[id] >> BeatOffBits << BeatOffBits;
        r.id = AxiIdBits'(id);
        r.last = 1'b1;
        r.resp = out_resp[id];
        // Lanes outside the transfer, and above the beat, carry no data
        r.data = {16{$urandom()}};
        for (int k = 0; k < int'(BeatSlots); k++) begin
          addr_t slot;
          slot = beat + addr_t'(k * ElemBytes);
          if (slot >= out_addr[id] && slot < out_addr[id] + (64'd1 << out_size[id])) begin
            r.data[k*SlotWidth+:SlotWidth] = SlotWidth'(image(slot));
          end
        end
        if (out_resp[id][1]) begin
          r.data = {16{$urandom()}};
          errored_beat[longint'(beat>>BeatOffBits)] = 1'b1;
        end
        axi_rsp.r       <= r;
        axi_rsp.r_valid <= 1'b1;
        out_valid[id] = 1'b0;
        outstanding--;
      end
    end
  end

  // ACCUMULATOR CREDITS
  longint small_due_q[$];
  longint mont_due_q [$];
  int     small_held;
  int     mont_held;
  longint last_mont;
  int     dispatched;

  function automatic longint credit_due(ref longint due_q[$]);
    longint due;
    due = cycle + longint'($urandom_range(credit_max, 1));
    if (due_q.size() != 0 && due <= due_q[$]) due = due_q[$] + 1;
    return due;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      small_credit <= 1'b0;
      mont_credit  <= 1'b0;
      small_held = 0;
      mont_held  = 0;
      last_mont  = -10;
    end else begin
      small_credit <= 1'b0;
      mont_credit  <= 1'b0;
      if (small_valid) begin
        small_held++;
        small_due_q.push_back(credit_due(small_due_q));
      end
      if (mont_valid) begin
        mont_held++;
        if (cycle - last_mont < 2) fail("ksv_mont fed in consecutive cycles");
        last_mont = cycle;
        mont_due_q.push_back(credit_due(mont_due_q));
      end
      if (small_held > int'(SmallIntakeDepth)) fail("ksv_small intake overrun");
      if (mont_held > int'(MontIntakeDepth)) fail("ksv_mont intake overrun");
      if (small_due_q.size() != 0 && small_due_q[0] <= cycle) begin
        void'(small_due_q.pop_front());
        small_credit <= 1'b1;
        small_held--;
      end
      if (mont_due_q.size() != 0 && mont_due_q[0] <= cycle) begin
        void'(mont_due_q.pop_front());
        mont_credit <= 1'b1;
        mont_held--;
      end
    end
  end

  // DISPATCH MONITOR
  function automatic void check_pair(string path, logic is_table, ksv_mul_meta_t meta, elem_t coef,
                                     elem_t elem);
    string key;
    key = pair_key(meta.row, meta.matrix, is_table, coef, elem);
    dispatched++;
    last_dispatch = cycle;
    if (meta.row >= kill_hist) begin
      fail($sformatf("%s dispatched row %0d at or above kill row %0d", path, meta.row, kill_hist));
    end
    if (!expected.exists(key) || expected[key] == 0) begin
      fail($sformatf(
           "%s pair row %0d matrix %0d elem %h matches no entry", path, meta.row, meta.matrix, elem
           ));
    end else begin
      expected[key]--;
    end
  endfunction

  int lookups;
  int hits;
  int merges;

  always @(posedge clk) begin
    if (rst_n) begin
      if (small_valid) begin
        check_pair("ksv_small", 1'b0, small_meta, ElemBits'(signed'(small_coef)), small_elem);
      end
      if (mont_valid) begin
        check_pair("ksv_mont", 1'b1, mont_meta, mont_coef, mont_elem);
      end
      if (perf_wit_read) perf_read_count++;
      if (perf_cache_lookup) begin
        if (lookups == 0) first_lookup = cycle;
        last_lookup = cycle;
        lookups++;
      end
      if (`GATHER_DUT.alloc && `GATHER_DUT.alloc_primary && `GATHER_DUT.line_ret) both_ports++;
      if (perf_cache_hit) hits++;
      if (perf_cache_merge) merges++;
      if (Cfg.WitnessCache == 1'b0 && (perf_cache_lookup || perf_cache_hit || perf_cache_merge)) begin
        fail("cache event without the cache");
      end
    end
  end

  // FILL CASES REACHED
  // Read from the design only to show that a directed test reached the
  // cases it is written for, never to decide a pass.
  int fill_buffered;
  int fill_bypassed;
  int fill_waited;

  always @(posedge clk) begin
    if (rst_n && `GATHER_DUT.u_fill.ret_i) begin
      if (`GATHER_DUT.u_fill.buffered) fill_buffered++;
      else if (`GATHER_DUT.u_fill.arriving) fill_bypassed++;
      else fill_waited++;
    end
  end

  // JOB CONTROL MODEL
  // Reports lower the kill row two cycles later, the slowest the job control may be.
  logic report_q1;
  row_t report_row_q1;
  logic report_q2;
  row_t report_row_q2;

  always @(posedge clk) begin
    if (!rst_n) begin
      report_q1 <= 1'b0;
      report_q2 <= 1'b0;
      kill_row  <= '0;
    end else if (job_start) begin
      kill_row  <= job.desc.num_rows;
      kill_hist <= job.desc.num_rows;
      report_q1 <= 1'b0;
      report_q2 <= 1'b0;
      coef_reports.delete();
    end else begin
      row_t next_kill;
      kill_hist     <= kill_row;
      report_q1     <= err.valid;
      report_row_q1 <= err.row;
      report_q2     <= report_q1;
      report_row_q2 <= report_row_q1;
      // ksv_coef reports a failed fill with the lowest row that carried it
      next_kill = kill_row;
      if (report_q2 && report_row_q2 < next_kill) next_kill = report_row_q2;
      while (coef_reports.size() != 0 && coef_reports[0].due <= cycle) begin
        if (coef_reports[0].row < next_kill) next_kill = coef_reports[0].row;
        void'(coef_reports.pop_front());
      end
      kill_row <= next_kill;
      if (err.valid) begin
        case (err.code)
          StatusColumnRange: begin
            reports_range++;
            if (!range_rows.exists(err.row)) begin
              fail($sformatf("column range report for row %0d without such an entry", err.row));
            end
          end
          StatusWitnessSlverr, StatusWitnessDecerr: begin
            reports_witness++;
            witness_rows[err.row] = 1'b1;
          end
          default: fail($sformatf("unexpected status %0d", err.code));
        endcase
      end
    end
  end

  // STIMULUS
  function automatic elem_t small_value();
    logic signed [SmallBits-1:0] value;
    value = SmallBits'($urandom());
    return ElemBits'(value);
  endfunction

  function automatic elem_t table_value();
    return {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
  endfunction

  function automatic void add_entry(row_t row, col_t column, logic is_table, longint not_before);
    item_t item;
    item.entry.row      = row;
    item.entry.matrix   = matrix_e'($urandom_range(2));
    item.entry.column   = column;
    item.entry.is_table = is_table;
    item.entry.coef     = is_table ? table_value() : small_value();
    item.not_before     = not_before;
    item.alloc          = -1;
    item.keep_pending   = 1'b0;
    item.hold           = 1'b0;
    source_q.push_back(item);
  endfunction

  // A table entry whose coefficient comes from fill allocation a. Its value
  // field carries noise, which ksv_gather must not use.
  function automatic void add_pending(row_t row, col_t column, int a, bit keep, longint not_before,
                                      bit hold = 1'b0);
    add_entry(row, column, 1'b1, not_before);
    source_q[$].alloc        = a;
    source_q[$].keep_pending = keep;
    source_q[$].hold         = hold;
    if (hold) allocs[a].held++;
    if (row < allocs[a].min_row) allocs[a].min_row = row;
  endfunction

  // The expected multiset is filled when an entry is accepted, so the
  // memory image of the running job is the one used.
  always @(posedge clk) begin
    if (rst_n && centry_valid && centry_ready) begin
      if (sent_total == 0) first_accept = cycle;
      sent_total++;
      if (64'(centry.column) >= 64'(job.desc.witness_len)) begin
        range_rows[centry.row] = 1'b1;
      end else begin
        string key;
        sent_in_range++;
        if (centry.pending) begin
          if (centry_alloc < 0 || !centry.is_table) fail("pending entry without an allocation");
          else if (!allocs[centry_alloc].failed) begin
            key = pair_key(centry.row, centry.matrix, 1'b1, field(allocs[centry_alloc].value),
                           element(centry.column));
            if (expected.exists(key)) expected[key]++;
            else expected[key] = 1;
          end
        end else begin
          key = pair_key(centry.row, centry.matrix, centry.is_table,
                         centry.is_table ? field(centry.coef) : centry.coef,
                         element(centry.column));
          if (expected.exists(key)) expected[key]++;
          else expected[key] = 1;
        end
        beat_rows[$sformatf("%0d/%0d", beat_of(centry.column), centry.row)] = 1'b1;
      end
    end
  end

  function automatic col_t pick_column(col_t base_column);
    int unsigned len;
    int unsigned choice;
    len = int'(job.desc.witness_len);
    choice = $urandom_range(99);
    if ($urandom_range(999) < range_permille) return col_t'(len + $urandom_range(3));
    if (choice < 55) return col_t'((base_column + $urandom_range(window - 1)) % len);
    if (choice < 75) begin
      // Same cache line index, another line tag
      int unsigned offset;
      int unsigned alias_count;
      offset      = $urandom_range(window - 1);
      alias_count = $urandom_range(3);
      return col_t'((base_column + offset + 2 * NumLines * alias_count) % len);
    end
    if (choice < 85) return col_t'(len - 1 - $urandom_range(2));
    return col_t'($urandom_range(len - 1));
  endfunction

  // Entries leave the coefficient stage out of order, so neighbours are
  // swapped at random and a lower row can follow a higher one.
  task automatic shuffle_recent(int span);
    int n;
    n = source_q.size();
    for (int i = n - span; i < n - 1; i++) begin
      if (i >= 0 && $urandom_range(3) == 0) begin
        item_t tmp;
        int j;
        j = i + 1 + int'($urandom_range(n - i - 2 < 3 ? n - i - 2 : 3));
        tmp = source_q[i];
        source_q[i] = source_q[j];
        source_q[j] = tmp;
      end
    end
  endtask

  task automatic build_random(int count);
    row_t row;
    col_t base_column;
    row = 0;
    base_column = 0;
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(3) == 0) row++;
      if ($urandom_range(15) == 0) base_column = col_t'($urandom_range(job.desc.witness_len - 1));
      begin
        col_t column;
        bit   is_table;
        column   = pick_column(base_column);
        is_table = $urandom_range(999) < table_permille;
        if (pend_permille != 0 && is_table && $urandom_range(999) < pend_permille) begin
          add_pending(row, column, pick_alloc(), 1'($urandom_range(1)), 0);
        end else begin
          add_entry(row, column, is_table, 0);
        end
      end
    end
    shuffle_recent(count);
  endtask

  // Pending entries share one of the last few allocations, so each number
  // is bound a short while and then reused
  int live_allocs[$];

  function automatic int pick_alloc();
    if (live_allocs.size() == 0 || $urandom_range(2) == 0) begin
      live_allocs.push_back(new_alloc($urandom_range(999) < fill_err_permille, -1, -1));
      if (live_allocs.size() > 6) void'(live_allocs.pop_front());
      return live_allocs[$];
    end
    return live_allocs[$urandom_range(live_allocs.size() - 1)];
  endfunction

  // The result of a pending entry's fill arrives in each cycle from before
  // the entry reaches ksv_gather to after its witness read has returned.
  // Every third round a second entry leaves ksv_coef still pending after the
  // result, as from its output register.
  task automatic build_fill_window(int offsets);
    int base_time;
    base_time = int'(cycle - script_start) + 10;
    for (int k = 0; k < offsets; k++) begin
      int start;
      int due;
      int a;
      start = base_time + k * 80;
      due   = start + k - 8;
      a     = new_alloc(1'b0, longint'((due < start ? due : start) - 1), longint'(due));
      add_pending(row_t'(k), col_t'(4 * k + 1), a, 1'b0, longint'(start));
      if (k % 3 == 0) begin
        add_pending(row_t'(k + 1), col_t'(4 * k + 2), a, 1'b1, longint'(due + 1), 1'b1);
      end
    end
  endtask

  // A number is reused while the previous allocation's result is still in
  // the buffer. The second entry returns long before its own result and
  // must wait for it, then a third takes a result that came before it.
  int reuse_pairs[$];

  task automatic build_fill_reuse(int rounds);
    int base_time;
    base_time = int'(cycle - script_start) + 10;
    for (int k = 0; k < rounds; k++) begin
      int start;
      int a;
      int b;
      int c;
      start = base_time + k * 600;
      a = new_alloc(1'b0, longint'(start - 1), longint'(start + 5));
      add_pending(row_t'(3 * k), col_t'(16 * k + 3), a, 1'b0, longint'(start));
      b = new_alloc(1'b0, longint'(start + 149), longint'(start + 350));
      add_pending(row_t'(3 * k + 1), col_t'(16 * k + 5), b, 1'b0, longint'(start + 150));
      add_pending(row_t'(3 * k + 1), col_t'(16 * k + 6), b, 1'b1, longint'(start + 360), 1'b1);
      c = new_alloc(1'b0, longint'(start + 399), longint'(start + 400));
      add_pending(row_t'(3 * k + 2), col_t'(16 * k + 8), c, 1'b1, longint'(start + 420), 1'b1);
      reuse_pairs.push_back(a);
      reuse_pairs.push_back(b);
      reuse_pairs.push_back(b);
      reuse_pairs.push_back(c);
    end
  endtask

  // A fill fails while three of its entries have returned and three are
  // still being read. ksv_coef's report lands a varying number of cycles
  // later, so the kill meets the discard of the woken tags at each point.
  // Rows below the reported row must still leave.
  task automatic build_fill_fail(int index);
    int base_time;
    int bad;
    int good;
    base_time   = int'(cycle - script_start) + 10;
    fill_report = 2 * index;
    bad  = new_alloc(1'b1, -1, longint'(base_time + 150));
    good = new_alloc(1'b0, -1, longint'(base_time + 100));
    for (int i = 0; i < 6; i++) begin
      lat_override_q.push_back(i % 2 == 0 ? 30 : 400);
      add_pending(row_t'(10 + i), col_t'(40 + 4 * i), bad, 1'b0, longint'(base_time + i));
    end
    lat_override_q.push_back(300);
    add_entry(5, 64, 1'b0, longint'(base_time + 6));
    lat_override_q.push_back(30);
    add_pending(6, 68, good, 1'b0, longint'(base_time + 7));
    lat_override_q.push_back(30);
    add_pending(20, 72, good, 1'b0, longint'(base_time + 8));
    // A pending entry with its column out of range takes no tag and is
    // released from the lookup
    add_pending(30, col_t'(job.desc.witness_len + 3), good, 1'b0, longint'(base_time + 9));
    add_pending(16, 76, bad, 1'b1, longint'(base_time + 200), 1'b1);
  endtask

  // Pending entries on a valid line, and on a line pending on a slow
  // primary, must read their own element with 32 bytes and neither hit
  // nor link, while plain entries on the same lines hit and merge.
  int expect_wide = -1;

  task automatic build_fill_cache();
    int early;
    int late;
    early = new_alloc(1'b0, 70, 150);
    late  = new_alloc(1'b0, 110, 450);
    lat_override_q.push_back(20);
    add_entry(0, 100, 1'b0, 10);
    lat_override_q.push_back(20);
    add_pending(1, 100, early, 1'b0, 80);
    lat_override_q.push_back(20);
    add_pending(2, 101, early, 1'b0, 81);
    add_entry(3, 101, 1'b0, 82);
    lat_override_q.push_back(300);
    add_entry(4, 300, 1'b0, 100);
    lat_override_q.push_back(20);
    add_pending(5, 301, late, 1'b0, 120);
    add_entry(6, 301, 1'b0, 121);
    expect_reads  = 5;
    expect_merges = 1;
    expect_hits   = 1;
    expect_wide   = 2;
  endtask

  task automatic build_long_row(int count);
    // One row far longer than the tag pool, every column distinct
    for (int i = 0; i < count; i++) begin
      add_entry(0, col_t'(i * 3 % int'(job.desc.witness_len)), $urandom_range(3) == 0, 0);
    end
    for (int i = 0; i < 20; i++) begin
      add_entry(1, col_t'(i), 1'b0, 0);
    end
  endtask

  task automatic build_duplicates(int count);
    row_t row;
    row = 0;
    for (int i = 0; i < count; i++) begin
      col_t column;
      int   copies;
      column = col_t'($urandom_range(job.desc.witness_len - 1));
      copies = int'($urandom_range(4, 2));
      for (int k = 0; k < copies; k++) begin
        add_entry(row, column, $urandom_range(1), 0);
      end
      if ($urandom_range(1) == 0) add_entry(row, column ^ 1, $urandom_range(1), 0);
      row++;
    end
  endtask

  // The primary of row 55 waits for its data while row 45 links to it and
  // row 52 reports an out-of-range column. Row 45 must still be dispatched.
  task automatic build_dr2(bit fail_primary, col_t column);
    int base_time;
    base_time = int'(cycle - script_start) + 10;
    lat_override_q.push_back(300);
    resp_override_q.push_back(fail_primary ? AxiRespSlverr : AxiRespOkay);
    add_entry(55, column, 1'b0, longint'(base_time));
    add_entry(45, column, 1'b1, longint'(base_time + 20));
    add_entry(45, column ^ 1, 1'b0, longint'(base_time + 21));
    add_entry(52, col_t'(job.desc.witness_len + 7), 1'b0, longint'(base_time + 40));
    add_entry(60, column, 1'b0, longint'(base_time + 60));
    add_entry(44, column + 2 * NumLines, 1'b0, longint'(base_time + 61));
  endtask

  // A second access to the line of a primary arrives in each cycle around
  // the return of the primary's read, which has a fixed latency.
  task automatic build_window(int offsets);
    int base_time;
    base_time = int'(cycle - script_start) + 10;
    for (int k = 0; k < offsets; k++) begin
      col_t column;
      int   start;
      column = col_t'(2 * (k * 7 + 3));
      start  = base_time + k * 80;
      add_entry(row_t'(k), column, 1'b0, longint'(start));
      add_entry(row_t'(k), column ^ 1, k % 2 == 1, longint'(start + 20 + k % 20));
      add_entry(row_t'(k + 1), column, 1'b1, longint'(start + 21 + k % 20));
      add_entry(row_t'(k + 2), column + 2 * NumLines, 1'b0, longint'(start + 22 + k % 20));
    end
  endtask

  // Every tag is held by a slow read when a second access to a pending line
  // arrives, so the lookup waits for a tag while the primary returns and is
  // dispatched. The link counted at the lookup keeps the primary allocated.
  task automatic build_starve();
    int base_time;
    base_time = int'(cycle - script_start) + 10;
    lat_override_q.push_back(400);
    add_entry(0, 0, 1'b0, longint'(base_time));
    for (int i = 1; i < int'(NumTags); i++) begin
      lat_override_q.push_back(600);
      add_entry(row_t'(i), col_t'(2 * i), $urandom_range(1), longint'(base_time + 1));
    end
    add_entry(300, 1, 1'b0, longint'(base_time + 2));
    add_entry(301, 0, 1'b1, longint'(base_time + 2));
  endtask

  // Back-to-back entries on a small set of columns, one path only
  task automatic build_rate(int count);
    for (int i = 0; i < count; i++) begin
      bit is_table;
      is_table = $urandom_range(999) < table_permille;
      if (pend_permille != 0 && is_table && $urandom_range(999) < pend_permille) begin
        add_pending(row_t'(i / 4), col_t'($urandom_range(window - 1)), pick_alloc(), 1'b0, 0);
      end else begin
        add_entry(row_t'(i / 4), col_t'($urandom_range(window - 1)), is_table, 0);
      end
    end
  endtask

  // Waiters on the other half of a pending beat, on both paths and in both
  // orders, waiters on a 32-byte read at the witness end, and a waiter held
  // in its merge queue while its primary's line is replaced. Each waiter must
  // get its own half of the primary's beat, never the line's later contents.
  task automatic build_merge_half();
    col_t last;
    col_t slow;
    col_t held;
    col_t other;
    last  = col_t'(job.desc.witness_len - 1);
    slow  = 40;
    held  = 18;
    other = held + 2 * NumLines;

    // Column 0 of a beat is primary, column 1 waits
    lat_override_q.push_back(60);
    add_entry(0, 6, 1'b0, 10);
    add_entry(1, 7, 1'b0, 20);
    add_entry(2, 7, 1'b1, 21);

    // Column 1 is primary, column 0 waits
    lat_override_q.push_back(60);
    add_entry(3, 11, 1'b1, 30);
    add_entry(4, 10, 1'b0, 40);
    add_entry(5, 10, 1'b1, 41);

    // The last column alone is read, with 32 bytes, then hits
    lat_override_q.push_back(60);
    add_entry(6, last, 1'b0, 50);
    add_entry(7, last, 1'b0, 60);
    add_entry(8, last, 1'b1, 61);

    // A slow primary holds its waiters at the head of both merge queues
    lat_override_q.push_back(400);
    add_entry(9, slow, 1'b0, 100);
    add_entry(10, slow + 1, 1'b0, 105);
    add_entry(11, slow + 1, 1'b1, 106);

    // Waiters behind them on both paths, whose primary returns early
    lat_override_q.push_back(40);
    add_entry(12, held, 1'b0, 110);
    add_entry(13, held + 1, 1'b0, 115);
    add_entry(14, held + 1, 1'b1, 116);

    // The line is replaced by another line tag before the waiters leave
    lat_override_q.push_back(40);
    add_entry(15, other, 1'b0, 200);
    add_entry(16, last, 1'b1, 300);
    add_entry(17, other + 1, 1'b0, 320);
    add_entry(18, other, 1'b1, 321);

    expect_reads  = 6;
    expect_merges = 10;
    expect_hits   = 3;
  endtask

  // Uniform columns over a large witness, so nearly every lookup misses and
  // allocates while a return updates another line in the same cycle
  task automatic build_miss_stream(int count);
    for (int i = 0; i < count; i++) begin
      add_entry(row_t'(i / 4), col_t'($urandom_range(job.desc.witness_len - 1)), 1'b0, 0);
    end
  endtask

  // JOB SEQUENCE
  task automatic start_job(int index);
    job = '0;
    job.desc.witness_base = {16'd0, 32'($urandom()), 10'($urandom()), 6'd0};
    job.desc.witness_len = wit_len_t'(mode == "long_row" ? 4096 : 3000 + $urandom_range(2000));
    if (index % 2 == 1) job.desc.witness_len[0] = 1'b1;
    if (mode == "miss_stream") job.desc.witness_len = wit_len_t'(1) << 20;
    // The last line must stay clear of the lines the directed waiters use
    if (mode == "merge_half") job.desc.witness_len = wit_len_t'(3001 + 2 * $urandom_range(400));
    job.desc.num_rows = 32'd1 << 20;
    salt              = {$urandom(), $urandom()};
    @(posedge clk);
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    script_start = cycle;
  endtask

  task automatic drain_and_check(int index);
    int   quiet;
    row_t lowest_range;
    longint drain_start;
    quiet = 0;
    drain_start = cycle;
    while (quiet < 4) begin
      @(posedge clk);
      if (idle && source_q.size() == 0 && !centry_valid && outstanding == 0 &&
          small_due_q.size() == 0 && mont_due_q.size() == 0 && fills_quiet()) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (cycle - drain_start > 400000) begin
        fail($sformatf("job %0d did not drain: %0d entries left, idle %0d, fills quiet %0d",
                       index, source_q.size(), idle, fills_quiet()));
        $display("TEST FAILED");
        $fatal(1, "no drain");
      end
    end
    repeat (4) @(posedge clk);

    // Every entry that carried a fill number was released once
    if (releases != pending_sent) begin
      fail($sformatf("%0d releases for %0d pending entries", releases, pending_sent));
    end
    if (expect_wide >= 0 && ar_wide != expect_wide) begin
      fail($sformatf("%0d line reads, expected %0d", ar_wide, expect_wide));
    end
    for (int k = 0; k + 1 < reuse_pairs.size(); k += 2) begin
      int a;
      int b;
      a = reuse_pairs[k];
      b = reuse_pairs[k+1];
      if (allocs[a].fill != allocs[b].fill || allocs[a].gen == allocs[b].gen) begin
        fail($sformatf("allocations %0d and %0d did not reuse one number", a, b));
      end
    end
    if (mode == "fill_window" || mode == "fill_reuse") begin
      if ((mode == "fill_window" && fill_bypassed == 0) || fill_waited == 0 || fill_buffered == 0) begin
        fail($sformatf("fill cases not reached: %0d bypassed, %0d waited, %0d buffered",
                       fill_bypassed, fill_waited, fill_buffered));
      end
    end
    if (pend_permille != 0 || mode.substr(0, 3) == "fill") begin
      $display("fills: %0d allocations, %0d failed, %0d pending entries, %0d releases",
               allocs.size(), fills_failed, pending_sent, releases);
      $display("pending returns: %0d found the result, %0d met it arriving, %0d waited",
               fill_buffered, fill_bypassed, fill_waited);
    end

    // Entries per cycle from the first entry taken to the last pair sent
    if (min_rate != 0) begin
      longint span;
      span = last_dispatch - first_accept + 1;
      if (longint'(dispatched) * 1000 < longint'(min_rate) * span) begin
        fail($sformatf("%0d pairs in %0d cycles, below %0d per thousand", dispatched, span, min_rate
             ));
      end
      $display("rate: %0d pairs in %0d cycles", dispatched, span);
      if (pend_permille != 0) begin
        $display("source waited %0d cycles for a free fill number", bind_stalls);
      end
    end

    // Lookups per cycle from the first lookup to the last, against one per cycle
    if (min_lookup_rate != 0) begin
      longint span;
      span = last_lookup - first_lookup + 1;
      if (longint'(lookups) * 1000 < longint'(min_lookup_rate) * span) begin
        fail($sformatf("%0d lookups in %0d cycles, below %0d per thousand", lookups, span,
                       min_lookup_rate));
      end
      if (longint'(ar_count) * 100 < longint'(lookups) * 99) begin
        fail($sformatf("only %0d of %0d lookups missed", ar_count, lookups));
      end
      if (both_ports == 0) fail("no allocation met a return");
      $display("lookup rate: %0d lookups in %0d cycles (%0.3f per cycle, unit rate 1.000)",
               lookups, span, real'(lookups) / real'(span));
      $display("misses: %0d reads for %0d lookups, %0d cycles with an allocation and a return",
               ar_count, lookups, both_ports);
    end

    if (expect_reads >= 0 && ar_count != expect_reads) begin
      fail($sformatf("%0d reads, expected %0d", ar_count, expect_reads));
    end
    if (expect_merges >= 0 && merges != expect_merges) begin
      fail($sformatf("%0d merges, expected %0d", merges, expect_merges));
    end
    if (expect_hits >= 0 && hits != expect_hits) begin
      fail($sformatf("%0d hits, expected %0d", hits, expect_hits));
    end

    // Every entry below the final kill row left exactly once
    foreach (expected[key]) begin
      row_t row;
      if (expected[key] != 0) begin
        void'($sscanf(key, "%d/", row));
        if (row < kill_row) fail($sformatf("entry of row %0d never dispatched (%s)", row, key));
      end
    end

    // Reports name rows that really failed
    lowest_range = job.desc.num_rows;
    foreach (range_rows[row]) if (row < lowest_range) lowest_range = row;
    if (kill_row > lowest_range) fail("out-of-range column not reported");
    foreach (witness_rows[row]) begin
      bit found;
      found = 1'b0;
      foreach (errored_beat[beat]) begin
        if (beat_rows.exists($sformatf("%0d/%0d", beat, row))) found = 1'b1;
      end
      if (!found)
        fail($sformatf("witness error reported for row %0d that read no failed beat", row));
    end
    if (errored_beat.size() == 0 && reports_witness != 0) fail("witness error without an error");
    if (perf_read_count != ar_count) fail("perf_wit_read does not count AR handshakes");
    if (kill_row == job.desc.num_rows) begin
      if (Cfg.WitnessCache) begin
        if (lookups != sent_in_range)
          fail($sformatf("%0d lookups for %0d entries", lookups, sent_in_range));
        if (hits + merges + ar_count != lookups) fail("hits, merges and reads do not add up");
      end else if (ar_count != sent_in_range) begin
        fail($sformatf("%0d reads for %0d entries", ar_count, sent_in_range));
      end
    end
    $display(
        "job %0d: %0d entries, %0d dispatched, %0d reads, %0d hits, %0d merges, kill row %0d, %0d cycles",
        index, sent_total, dispatched, ar_count, hits, merges, kill_row, cycle - script_start);

    expected.delete();
    range_rows.delete();
    errored_beat.delete();
    beat_rows.delete();
    witness_rows.delete();
    sent_in_range   = 0;
    sent_total      = 0;
    dispatched      = 0;
    ar_count        = 0;
    perf_read_count = 0;
    lookups         = 0;
    hits            = 0;
    merges          = 0;
    reports_range   = 0;
    reports_witness = 0;
    both_ports      = 0;
    ar_wide         = 0;
    pending_sent    = 0;
    releases        = 0;
    fills_failed    = 0;
    bind_stalls     = 0;
    fill_buffered   = 0;
    fill_bypassed   = 0;
    fill_waited     = 0;
    allocs.delete();
    live_allocs.delete();
    reuse_pairs.delete();
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("entries=%d", num_entries)) num_entries = 2000;
    if (!$value$plusargs("jobs=%d", num_jobs)) num_jobs = 2;
    if (!$value$plusargs("lat_min=%d", lat_min)) lat_min = 1;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 60;
    if (!$value$plusargs("err=%d", err_permille)) err_permille = 0;
    if (!$value$plusargs("range=%d", range_permille)) range_permille = 0;
    if (!$value$plusargs("table=%d", table_permille)) table_permille = 300;
    if (!$value$plusargs("stall=%d", stall_permille)) stall_permille = 100;
    if (!$value$plusargs("ar_stall=%d", ar_stall_permille)) ar_stall_permille = 100;
    if (!$value$plusargs("credit_max=%d", credit_max)) credit_max = 30;
    if (!$value$plusargs("window=%d", window)) window = 64;
    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 0;
    if (!$value$plusargs("min_lookup_rate=%d", min_lookup_rate)) min_lookup_rate = 0;
    if (!$value$plusargs("pend=%d", pend_permille)) pend_permille = 0;
    if (!$value$plusargs("fill_err=%d", fill_err_permille)) fill_err_permille = 0;
    if (!$value$plusargs("fill_lat_min=%d", fill_lat_min)) fill_lat_min = 20;
    if (!$value$plusargs("fill_lat_max=%d", fill_lat_max)) fill_lat_max = 300;
    if (!$value$plusargs("fill_report=%d", fill_report)) fill_report = 2;
    in_order     = $test$plusargs("in_order");

    job          = '0;
    job_start    = 1'b0;
    // The reset falls after time 0, so the asynchronous reset sees an edge
    #1 rst_n = 1'b0;
    script_start = 0;
`ifdef GATHER_LAYOUT
    if (u_dut.Cfg != Cfg || u_dut.BeatBits != BeatBits) begin
      fail("the layout wrapper binds another configuration than the testbench");
    end
`endif
    $display("NumTags %0d, WitnessCacheLines %0d, ElemWidth %0d, beat %0d bits", NumTags,
             Cfg.WitnessCacheLines, ElemWidth, BeatBits);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    for (int index = 0; index < int'(num_jobs); index++) begin
      start_job(index);
      case (mode)
        "random":    build_random(int'(num_entries));
        "long_row":  build_long_row(int'(num_entries));
        "duplicate": build_duplicates(int'(num_entries));
        "dr2":       build_dr2(index % 2 == 1, col_t'(2 * (index * 13 + 5)));
        "window":    build_window(int'(num_entries));
        "starve":    build_starve();
        "rate":      build_rate(int'(num_entries));
        "merge_half": begin
          if (Cfg.WitnessCache) build_merge_half();
          else fail("merge_half needs the witness cache");
        end
        "miss_stream": build_miss_stream(int'(num_entries));
        "fill_window": build_fill_window(int'(num_entries));
        "fill_reuse":  build_fill_reuse(int'(num_entries));
        "fill_fail":   build_fill_fail(index);
        "fill_cache": begin
          if (Cfg.WitnessCache) build_fill_cache();
          else fail("fill_cache needs the witness cache");
        end
        default:     fail($sformatf("unknown mode %s", mode));
      endcase
      drain_and_check(index);
      if (mode == "fill_fail" && kill_row != 10) begin
        fail($sformatf("failed fill gave kill row %0d, not 10", kill_row));
      end
      if (mode == "dr2") begin
        if (index % 2 == 0 && kill_row != 52) fail($sformatf("kill row %0d, not 52", kill_row));
        if (index % 2 == 1 && kill_row != (Cfg.WitnessCache ? 45 : 52)) begin
          fail($sformatf("failed primary gave kill row %0d", kill_row));
        end
      end
    end

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", failures);
    end
    $finish;
  end

endmodule
