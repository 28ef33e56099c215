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
      if (Port == 1 && WitnessCache && ar.size == 5 && have == 2'b11 && !line_busy_elsewhere(line)) begin
        tb_rule_error({name, "rule13"}, $sformatf("%s: 32-byte witness read at %0h where both elements lie inside the witness (last read of its cache line: %s)",
                                                   name, addr, last_use(line)));
      end
    end
  endfunction

  // BEAT SELECTION
  function automatic int pick();
    bit   seen[logic [7:0]];
    int   candidates[$];
    if (active && !interleave) begin
      foreach (bursts[i]) if (bursts[i].seq == active_seq) return i;
    end
    foreach (bursts[i]) begin
      if (!seen.exists(bursts[i].id)) begin
        seen[bursts[i].id] = 1'b1;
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
      rsp_o <= '0;
    end else begin
      axi_rd_rsp_t next;
      int          pick_index;
      next = rsp_o;
      ready_cycles++;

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
