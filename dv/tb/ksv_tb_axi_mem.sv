module ksv_tb_axi_mem
  import ksv_pkg::*;
  import ksv_tb_pkg::*;
#(
  parameter int unsigned Port         = 0,
  parameter bit          WitnessCache = 1'b1
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  axi_rd_req_t req_i,
  output axi_rd_rsp_t rsp_o
);

  typedef struct {
    longint unsigned seq;
    logic [7:0]      id;
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     size;
    longint unsigned due;
    int unsigned     sent;
  } burst_t;

  burst_t          bursts[$];
  longint unsigned next_seq;
  longint unsigned active_seq;     // burst being sent when beats do not interleave
  bit              active;
  longint unsigned sending_seq;    // burst of the beat on the R channel
  int unsigned     struct_beats;   // structure beats returned, for beat-count injection
  int unsigned     ready_cycles;   // cycles out of reset
  logic            ar_waiting;
  axi_ar_t         ar_seen;
  logic [7:0]      port1_ids[logic [7:0]];

  string name = $sformatf("axi%0d", Port);

  // CACHE LINE OCCUPANCY
  // A 32-byte read of an element whose partner is inside the witness is allowed
  // when its cache line is busy with a read of other columns. Lines 64 KiB apart
  // share a cache line. The engine decides at its lookup, and an entry can then
  // wait for a free tag for as long as a read takes, so a line counts as busy
  // until 1,024 cycles (over three times the longest latency) after its read
  // returns.
  localparam longint unsigned BusyGrace = 1024;

  longint unsigned index_line[int unsigned];
  longint unsigned index_cycle[int unsigned];

  function automatic int unsigned cache_index(longint unsigned line);
    return int'((line >> 6) & 1023);
  endfunction

  function automatic bit line_busy_elsewhere(longint unsigned line);
    int unsigned     key;
    longint unsigned other;
    key = cache_index(line);
    foreach (bursts[i]) begin
      other = bursts[i].addr & ~64'd63;
      if (other != line && cache_index(other) == key) return 1'b1;
    end
    if (index_line.exists(key) && index_line[key] != line && cycle - index_cycle[key] <= BusyGrace) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  longint unsigned index_issue_line[int unsigned];
  longint unsigned index_issue_cycle[int unsigned];

  function automatic string last_use(longint unsigned line);
    int unsigned key = cache_index(line);
    string       text = "none returned";
    if (index_line.exists(key)) text = $sformatf("%0h returned at cycle %0d", index_line[key], index_cycle[key]);
    if (index_issue_line.exists(key)) begin
      text = {text, $sformatf(", last issued %0h at cycle %0d", index_issue_line[key], index_issue_cycle[key])};
    end
    return text;
  endfunction

  // TABLE-COEFFICIENT ENTRIES OF EACH JOB
  // A 32-byte witness read is also allowed for a column that an entry with a table coefficient
  // names, because an entry whose coefficient missed reads its own element without the cache.
  // The ports do not show which lookups missed, so any table entry of the job allows it.
  // Each job's entries are walked from the image once, at its first such read, and the walk
  // also keeps the first entry in lookup order that names each table index.
  localparam longint unsigned WalkRowLimit = 64'd1 << 24;

  bit              walked[int];
  bit              table_column[longint unsigned];    // job << 33 | column
  longint unsigned first_user_row[longint unsigned];  // job << 33 | table index
  longint unsigned first_user_col[longint unsigned];
  bit              witness_read[longint unsigned];    // element addresses read on port 1

  function automatic longint unsigned job_key(int k, longint unsigned value);
    return (longint'(k) << 33) | value;
  endfunction

  function automatic void walk_job(int k);
    ksv_desc_t desc = jobs[k];
    walked[k] = 1'b1;
    for (longint unsigned r = 0; r < desc.num_rows && r < WalkRowLimit; r++) begin
      for (int m = 0; m < NumMatrices; m++) begin
        longint unsigned ptr_base = desc.matrix[m].ptr_base & ~64'd7;
        longint unsigned entry_base = desc.matrix[m].entry_base & ~64'd7;
        longint unsigned lo;
        longint unsigned hi;
        // rows whose pointers are not stored (jobs of 2^32 - 1 rows) end the walk
        if (!mem_halves.exists((ptr_base + 8 * (r + 1)) & ~64'd63)) return;
        lo = read64(ptr_base + 8 * r);
        hi = read64(ptr_base + 8 * (r + 1));
        for (longint unsigned i = lo; i < hi; i++) begin
          logic [63:0]     word = read64(entry_base + 8 * i);
          longint unsigned index = word[62:32];
          if (!mem_halves.exists((entry_base + 8 * i) & ~64'd63)) break;
          if (!word[63] || index >= desc.table_len) continue;
          table_column[job_key(k, word[31:0])] = 1'b1;
          if (!first_user_row.exists(job_key(k, index))) begin
            first_user_row[job_key(k, index)] = r;
            first_user_col[job_key(k, index)] = word[31:0];
          end
        end
      end
    end
  endfunction

  // jobs whose witness holds the address, and the column there
  function automatic bit table_entry_column(longint unsigned addr);
    foreach (jobs[k]) begin
      longint unsigned base = jobs[k].witness_base & ~64'd63;
      if (addr >= base && addr - base < 32 * longint'(jobs[k].witness_len)) begin
        if (!walked.exists(k)) walk_job(k);
        if (table_column.exists(job_key(k, (addr - base) >> 5))) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // AR CHECKS
  function automatic void check_ar(axi_ar_t ar);
    int unsigned     bytes = 1 << ar.size;
    int unsigned     beats = int'(ar.len) + 1;
    longint unsigned first = ar.addr;

    if (ar.burst != AxiBurstIncr) tb_rule_error({name, "burst"}, $sformatf("%s: ARBURST %0d", name, ar.burst));
    if (ar.cache != 0 || ar.prot != 0) tb_rule_error({name, "cache"}, $sformatf("%s: ARCACHE %0h ARPROT %0h on ID %0d", name, ar.cache, ar.prot, ar.id));
    if (ar.size != 5 && ar.size != 6) tb_rule_error({name, "rule1"}, $sformatf("%s: ARSIZE %0d", name, ar.size));
    if ((first & (bytes - 1)) != 0) tb_rule_error({name, "rule2"}, $sformatf("%s: ARADDR %0h not aligned to ARSIZE %0d", name, first, ar.size));
    if ((first & 1023) + beats * bytes > 1024) tb_rule_error({name, "rule3"}, $sformatf("%s: burst at %0h of %0d beats crosses 1 KiB", name, first, beats));

    if (Port == 0) begin
      if (ar.id < 16) begin
        int unsigned inflight = 0;
        if (ar.size != 6) tb_rule_error({name, "rule4"}, $sformatf("%s: structure read ARSIZE %0d", name, ar.size));
        if (beats > 16) tb_rule_error({name, "rule5"}, $sformatf("%s: structure burst of %0d beats", name, beats));
        foreach (bursts[i]) if (bursts[i].id < 16) inflight++;
        if (inflight >= 16) tb_rule_error({name, "rule6"}, $sformatf("%s: more than 16 structure bursts in flight", name));
      end else if (ar.id < 32) begin
        if (ar.size != 5 || ar.len != 0) tb_rule_error({name, "rule7"}, $sformatf("%s: table read ARSIZE %0d ARLEN %0d", name, ar.size, ar.len));
      end else begin
        tb_rule_error({name, "rule8"}, $sformatf("%s: ARID %0d above 31", name, ar.id));
      end
    end else begin
      if (ar.len != 0) tb_rule_error({name, "rule9"}, $sformatf("%s: witness read ARLEN %0d", name, ar.len));
      if (!WitnessCache && ar.size != 5) tb_rule_error({name, "rule10"}, $sformatf("%s: witness read ARSIZE %0d without the cache", name, ar.size));
      if (port1_ids.exists(ar.id)) tb_rule_error({name, "rule11"}, $sformatf("%s: ARID %0d issued while a read of it is outstanding", name, ar.id));
    end

    // The image holds exactly the data the job may read, so a missing line or half is a read
    // beyond the structures.
    for (int unsigned k = 0; k < beats; k++) begin
      longint unsigned addr = first + k * bytes;
      longint unsigned line = addr & ~64'd63;
      logic [1:0]      need = ar.size == 6 ? 2'b11 : (addr[5] ? 2'b10 : 2'b01);
      logic [1:0]      have = mem_halves.exists(line) ? mem_halves[line] : 2'b00;
      if (Port == 0 && ar.id < 16) need = 2'b00;
      if (!mem_halves.exists(line) || (have & need) != need) begin
        tb_rule_error({name, "rule12"}, $sformatf("%s: read of %0h (ID %0d, ARSIZE %0d) outside the data the job needs",
                           name, addr, ar.id, ar.size));
      end
      if (Port == 1 && WitnessCache && ar.size == 5 && have == 2'b11 && !line_busy_elsewhere(line) &&
          !table_entry_column(addr)) begin
        tb_rule_error({name, "rule13"}, $sformatf("%s: 32-byte witness read at %0h where both elements lie inside the witness and no table entry names the column (last read of its cache line: %s)",
                                                   name, addr, last_use(line)));
      end
      if (Port == 1) begin
        if (ar.size == 6) begin
          witness_read[line] = 1'b1;
          witness_read[line + 32] = 1'b1;
        end else begin
          witness_read[addr] = 1'b1;
        end
      end
    end
  endfunction

  // FAILED TABLE FILLS
  // Each failed table beat is printed with the witness reads outstanding on port 1 and whether
  // the element of the first entry that names its index has been read. With the knob
  // fill_error_busy at N, port 0 holds back the first failed table read of each job that the
  // bit mask fill_error_jobs selects (all by default) until N witness reads are outstanding,
  // and port 1 returns nothing while it waits with N outstanding.
  // The beat must then find N reads outstanding and that element not yet read, so every tag held
  // the read of another entry while the allocating entry waited. A read held for FillHoldLimit
  // cycles is answered anyway and fails that check.
  localparam longint unsigned FillHoldLimit = 20000;

  bit          fill_error_seen[int];
  int unsigned fill_busy;  // the knobs, read at reset
  int unsigned fill_jobs;

  // job whose table holds the address, or -1
  function automatic int table_job(longint unsigned addr);
    foreach (jobs[k]) begin
      longint unsigned base = jobs[k].table_base & ~64'd31;
      if (addr >= base && addr - base < 32 * longint'(jobs[k].table_len)) return k;
    end
    return -1;
  endfunction

  function automatic bit fill_hold_candidate(int i);
    int k;
    if (Port != 0 || fill_busy == 0 || bursts[i].id < 16) return 1'b0;
    if (!resp_failed(err_at(0, bursts[i].addr)) || bursts[i].due > cycle) return 1'b0;
    if (cycle - bursts[i].due >= FillHoldLimit) return 1'b0;
    k = table_job(bursts[i].addr);
    return k >= 0 && k < 32 && fill_jobs[k] && !fill_error_seen.exists(k);
  endfunction

  function automatic void note_table_error(longint unsigned addr, logic [1:0] resp);
    int              k = table_job(addr);
    longint unsigned index;
    longint unsigned wit_base;
    bit              first;
    bit              known;
    bit              read_done;
    if (k < 0) return;
    index = (addr - (jobs[k].table_base & ~64'd31)) >> 5;
    wit_base = jobs[k].witness_base & ~64'd63;
    first = !fill_error_seen.exists(k);
    if (!walked.exists(k)) walk_job(k);
    known = first_user_row.exists(job_key(k, index));
    read_done = known && witness_read.exists(wit_base + 32 * first_user_col[job_key(k, index)]);
    fill_error_seen[k] = 1'b1;
    $display("%s: cycle %0d: table read of index %0d (job %0d) answers RRESP %0d with %0d witness reads outstanding, first user row %0d column %0d, its element %s",
             name, cycle, index, jobs[k].job_id, resp, outstanding[1], known ? first_user_row[job_key(k, index)] : 0,
             known ? first_user_col[job_key(k, index)] : 0, read_done ? "already read" : "not read");
    if (first && fill_busy != 0 && k < 32 && fill_jobs[k] && (outstanding[1] < fill_busy || read_done || !known)) begin
      tb_error($sformatf("%s: first failed table read of job %0d found %0d witness reads outstanding (need %0d) and the element of its first user %s",
                         name, jobs[k].job_id, outstanding[1], fill_busy, read_done ? "already read" : known ? "not read" : "unknown"));
    end
  endfunction

  // BEAT SELECTION
  function automatic int pick();
    bit   seen[logic [7:0]];
    int   candidates[$];
    if (active && !interleave) begin
      foreach (bursts[i]) if (bursts[i].seq == active_seq) return i;
    end
    if (Port == 1 && fill_holds != 0 && outstanding[1] >= fill_busy) return -1;
    foreach (bursts[i]) begin
      if (!seen.exists(bursts[i].id)) begin
        seen[bursts[i].id] = 1'b1;
        if (fill_hold_candidate(i) && outstanding[1] < fill_busy) continue;
        if (bursts[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    if (!reorder) return candidates[0];
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  function automatic axi_r_t make_beat(int i);
    axi_r_t          r;
    burst_t          b = bursts[i];
    longint unsigned addr = b.addr + longint'(b.sent) * (1 << b.size);
    line_t           data = read_line(addr);
    r.id   = b.id;
    r.last = b.sent + 1 == b.beats;
    r.resp = err_at(Port, addr);
    if (Port == 0 && b.id >= 16 && resp_failed(r.resp)) note_table_error(addr, r.resp);
    if (Port == 0 && b.id < 16) begin
      struct_beats++;
      if (err_beat0 != 0 && struct_beats == err_beat0) begin
        r.resp = err_beat_resp0;
        err_port0[addr & ~64'd63] = err_beat_resp0;
        $display("%s: beat %0d at %0h answers RRESP %0d", name, struct_beats, addr, err_beat_resp0);
      end
    end
    // Fill the lanes a 32-byte read does not select with noise
    if (b.size == 5) begin
      for (int w = 0; w < 8; w++) begin
        if (addr[5]) data[32*w +: 32] = $urandom();
        else data[256 + 32*w +: 32] = $urandom();
      end
    end
    r.data = data;
    return r;
  endfunction

  // CHANNEL PROCESS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts.delete();
      port1_ids.delete();
      index_line.delete();
      index_cycle.delete();
      active = 1'b0;
      ready_cycles = 0;
      ar_waiting = 1'b0;
      outstanding[Port] = 0;
      if (Port == 0) fill_holds = 0;
      fill_busy = knob("fill_error_busy", 0);
      fill_jobs = knob("fill_error_jobs", -1);
      rsp_o <= '0;
    end else begin
      axi_rd_rsp_t next;
      int          pick_index;
      next = rsp_o;
      ready_cycles++;
      if (Port == 0) begin
        int unsigned holds;
        holds = 0;
        foreach (bursts[i]) if (fill_hold_candidate(i)) holds++;
        fill_holds = holds;
      end

      // arvalid must hold with a stable payload until arready
      if (ar_waiting && (!req_i.ar_valid || req_i.ar != ar_seen)) begin
        tb_error($sformatf("%s: AR request changed or dropped before ARREADY", name));
      end
      ar_waiting = req_i.ar_valid && !rsp_o.ar_ready;
      ar_seen = req_i.ar;
      if ($isunknown(req_i.ar_valid) || $isunknown(req_i.r_ready)) begin
        tb_error($sformatf("%s: ARVALID or RREADY unknown", name));
      end
      if (ready_cycles > 4 && !req_i.r_ready) tb_error($sformatf("%s: RREADY low out of reset", name));

      if (req_i.ar_valid && rsp_o.ar_ready) begin
        burst_t b;
        check_ar(req_i.ar);
        b.seq   = next_seq++;
        b.id    = req_i.ar.id;
        b.addr  = req_i.ar.addr;
        b.beats = int'(req_i.ar.len) + 1;
        b.size  = req_i.ar.size;
        b.due   = cycle + lat_min[Port] + $urandom_range(lat_max[Port] - lat_min[Port]);
        b.sent  = 0;
        bursts.push_back(b);
        if (Port == 1) begin
          port1_ids[b.id] = b.id;
          index_issue_line[cache_index(b.addr & ~64'd63)]  = b.addr;
          index_issue_cycle[cache_index(b.addr & ~64'd63)] = cycle;
        end
        outstanding[Port]++;
        activity();
      end

      // beat on the R channel taken
      if (rsp_o.r_valid && req_i.r_ready) begin
        foreach (bursts[i]) begin
          if (bursts[i].seq == sending_seq) begin
            bursts[i].sent++;
            active = !rsp_o.r.last;
            active_seq = bursts[i].seq;
            if (rsp_o.r.last) begin
              if (Port == 1) begin
                longint unsigned done_line;
                done_line = bursts[i].addr & ~64'd63;
                port1_ids.delete(bursts[i].id);
                index_line[cache_index(done_line)]  = done_line;
                index_cycle[cache_index(done_line)] = cycle;
              end
              bursts.delete(i);
              outstanding[Port]--;
            end
            break;
          end
        end
        next.r_valid = 1'b0;
        activity();
      end

      if (!next.r_valid) begin
        pick_index = pick();
        if (pick_index >= 0) begin
          next.r = make_beat(pick_index);
          next.r_valid = 1'b1;
          sending_seq = bursts[pick_index].seq;
        end
      end

      next.ar_ready = ($urandom_range(99) < arready_pct);
      rsp_o <= next;
    end
  end

endmodule
