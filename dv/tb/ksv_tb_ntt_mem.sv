module ksv_tb_ntt_mem
  import ksv_ntt_pkg::*;
  import ksv_ntt_tb_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 irq_i,
  input  ksv_pkg::axi_rd_req_t rd_req_i,
  output ksv_pkg::axi_rd_rsp_t rd_rsp_o,
  input  axi_wr_req_t          wr_req_i,
  output axi_wr_rsp_t          wr_rsp_o
);
  // Tasks stay out of line, and they read module state
  // verilator lint_off IMPURE
  import ksv_tb_pkg::tb_error;
  import ksv_tb_pkg::tb_rule_error;
  import ksv_tb_pkg::knob;

  typedef struct {
    int              run;
    int              index;  // plan index, -1 outside the plan
    logic [63:0]     addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
    logic [1:0]      resp;
    int              err_beat;
  } read_t;

  typedef struct {
    int              run;
    int              index;
    logic [63:0]     addr;
    int unsigned     beats;
    int unsigned     got;       // W beats taken
    bit              accepted;  // AW handshake done
    longint unsigned aw_cycle;
    longint unsigned w_cycle;   // last W beat
    bit              timed;
    longint unsigned due;
    logic [1:0]      resp;
  } write_t;

  read_t           reads[$];
  write_t          writes[$];      // every raised AW in order, until its B
  int unsigned     rd_lines[longint unsigned];  // lines of reads in flight
  int unsigned     wr_lines[longint unsigned];  // lines of writes awaiting B
  bit              ar_pending;
  ksv_pkg::axi_ar_t ar_seen;
  bit              aw_pending;
  axi_aw_t         aw_seen;
  bit              w_pending;
  axi_w_t          w_seen;
  longint unsigned out_of_reset;
  bit              irq_prev;

  // settings, read at reset
  int unsigned     lat_min;
  int unsigned     lat_max;
  int unsigned     ar_pct;
  int unsigned     r_pct;
  int unsigned     aw_pct;
  int unsigned     w_pct;
  int unsigned     b_pct;
  bit              sync_errors;

  // figures the flows read
  int unsigned     max_reads;
  int unsigned     max_writes;
  longint unsigned bursts_read;

  // Held error beat and response, released together at sync_release
  bit              sync_r_held;
  bit              sync_b_held;
  longint unsigned sync_release;

  function automatic longint unsigned latency();
    return longint'(lat_min) + longint'($urandom_range(lat_max - lat_min));
  endfunction

  function automatic bit chance(int unsigned pct);
    return pct >= 100 || $urandom_range(99) < pct;
  endfunction

  function automatic string burst_text(logic [63:0] addr, int unsigned beats);
    return $sformatf("%0h (%0d beats)", addr, beats);
  endfunction

  // BURST RULES
  function automatic void check_rules(string side, logic [7:0] id, logic [63:0] addr,
                                      logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                      logic [3:0] cache, logic [2:0] prot);
    int unsigned beats = int'(len) + 1;
    if (id != 0) tb_rule_error({side, "id"}, $sformatf("%s: ID %0d", side, id));
    if (size != AxiSizeBeat) tb_rule_error({side, "size"}, $sformatf("%s: SIZE %0d", side, size));
    if (burst != AxiBurstIncr) tb_rule_error({side, "burst"}, $sformatf("%s: BURST %0d", side, burst));
    if (cache != 0 || prot != 0) tb_rule_error({side, "cache"}, $sformatf("%s: CACHE %0h PROT %0h", side, cache, prot));
    if (beats > BurstMaxBeats) tb_rule_error({side, "len"}, $sformatf("%s: burst of %0d beats", side, beats));
    if (addr[5:0] != 0) tb_rule_error({side, "align"}, $sformatf("%s: address %0h not on a beat", side, addr));
    if (64'(addr[9:0]) + 64'(beats * LineBytes) > BurstBoundary) begin
      tb_rule_error({side, "cut"}, $sformatf("%s: burst at %0h of %0d beats crosses 1 KiB", side, addr, beats));
    end
  endfunction

  // PLAN ATTRIBUTION
  function automatic bit read_matches(run_t r, ksv_pkg::axi_ar_t ar);
    burst_t b;
    if (r.rd_next >= r.plan.rd.size()) return 1'b0;
    b = r.plan.rd[r.rd_next];
    return ar.addr == b.addr && int'(ar.len) + 1 == b.beats;
  endfunction

  function automatic bit write_matches(run_t r, axi_aw_t aw);
    burst_t b;
    if (r.wr_next >= r.plan.wr.size()) return 1'b0;
    b = r.plan.wr[r.wr_next];
    return aw.addr == b.addr && int'(aw.len) + 1 == b.beats;
  endfunction

  function automatic void end_run(int i, string why);
    run_t r = runs[i];
    if (r.ended) return;
    if (r.rd_flight != 0 || r.wr_flight != 0) begin
      tb_error($sformatf("job %0d ended (%s) with %0d reads and %0d writes in flight", jobs[r.job].job_id,
                         why, r.rd_flight, r.wr_flight));
    end
    r.ended = 1'b1;
  endfunction

  function automatic void start_run(int i);
    run_t r = runs[i];
    r.started = 1'b1;
    r.first_ar_cycle = ksv_tb_pkg::cycle;
    snapshot(r);
  endfunction

  // A newly raised AR belongs to the running job, or starts a later one
  function automatic int attribute_read(ksv_pkg::axi_ar_t ar);
    run_t r;
    if (cur_run < runs.size()) begin
      r = runs[cur_run];
      if (!r.ended && read_matches(r, ar) &&
          !(r.ending && ksv_tb_pkg::cycle >= r.end_cycle + 3 && later_start(ar) >= 0)) begin
        if (!r.started) start_run(cur_run);
        return cur_run;
      end
    end
    begin
      int later = later_start(ar);
      if (later >= 0) begin
        for (int i = cur_run; i < later; i++) end_run(i, $sformatf("job %0d started", jobs[runs[later].job].job_id));
        cur_run = later;
        start_run(later);
        return later;
      end
    end
    for (int i = 0; i < cur_run && i < runs.size(); i++) begin
      if (read_matches(runs[i], ar)) begin
        tb_error($sformatf("rd: AR at %s is the next read of job %0d, which has ended", burst_text(ar.addr, ar.len + 1),
                           jobs[runs[i].job].job_id));
        return -1;
      end
    end
    if (cur_run < runs.size() && runs[cur_run].rd_next < runs[cur_run].plan.rd.size()) begin
      burst_t b = runs[cur_run].plan.rd[runs[cur_run].rd_next];
      tb_rule_error("rdorder", $sformatf("rd: AR at %s, expected read %0d of job %0d at %s (pass %0d vector %0d)",
                                        burst_text(ar.addr, ar.len + 1), runs[cur_run].rd_next,
                                        jobs[runs[cur_run].job].job_id, burst_text(b.addr, b.beats), b.pass, b.vector));
    end else begin
      tb_rule_error("rdorder", $sformatf("rd: AR at %s with no read left in any job's plan", burst_text(ar.addr, ar.len + 1)));
    end
    return -1;
  endfunction

  function automatic int later_start(ksv_pkg::axi_ar_t ar);
    for (int i = cur_run + 1; i < runs.size(); i++) begin
      if (!runs[i].ended && runs[i].rd_next == 0 && read_matches(runs[i], ar)) return i;
    end
    return -1;
  endfunction

  function automatic int attribute_write(axi_aw_t aw);
    if (cur_run < runs.size() && !runs[cur_run].ended && write_matches(runs[cur_run], aw)) return cur_run;
    for (int i = 0; i < runs.size(); i++) begin
      if (runs[i].ended && write_matches(runs[i], aw)) begin
        tb_error($sformatf("wr: AW at %s to the regions of job %0d after its record", burst_text(aw.addr, aw.len + 1),
                           jobs[runs[i].job].job_id));
        return -1;
      end
    end
    if (cur_run < runs.size() && runs[cur_run].wr_next < runs[cur_run].plan.wr.size()) begin
      burst_t b = runs[cur_run].plan.wr[runs[cur_run].wr_next];
      tb_rule_error("wrorder", $sformatf("wr: AW at %s, expected write %0d of job %0d at %s (pass %0d vector %0d)",
                                        burst_text(aw.addr, aw.len + 1), runs[cur_run].wr_next,
                                        jobs[runs[cur_run].job].job_id, burst_text(b.addr, b.beats), b.pass, b.vector));
    end else begin
      tb_rule_error("wrorder", $sformatf("wr: AW at %s with no write left in the running job's plan", burst_text(aw.addr, aw.len + 1)));
    end
    return -1;
  endfunction

  // No AR or AW rises from the third cycle after the event that ends the job
  function automatic void check_rise(int i, string side, logic [63:0] addr);
    if (i < 0) return;
    if (runs[i].ending && ksv_tb_pkg::cycle >= runs[i].end_cycle + 3) begin
      tb_rule_error({side, "rise"}, $sformatf("%s: burst at %0h of job %0d raised in cycle %0d, %0d cycles after the event that ended it",
                                              side, addr, jobs[runs[i].job].job_id, ksv_tb_pkg::cycle,
                                              ksv_tb_pkg::cycle - runs[i].end_cycle));
    end
  endfunction

  function automatic void add_event(int i, bit write, burst_t b, logic [1:0] resp);
    event_t e;
    if (i < 0) return;
    e.cycle = ksv_tb_pkg::cycle;
    e.pass = b.pass;
    e.vector = b.vector;
    e.kind = write ? 1 : 0;
    e.resp = resp;
    runs[i].events.push_back(e);
    note_end(runs[i], e.cycle);
    $display("mem: cycle %0d: %s error %0d on job %0d, pass %0d vector %0d", e.cycle, write ? string'("B") : string'("R"), resp,
             jobs[runs[i].job].job_id, b.pass, b.vector);
  endfunction

  // READ SIDE
  task automatic read_side(output ksv_pkg::axi_rd_rsp_t next);
    /*verilator no_inline_task*/
    ksv_pkg::axi_ar_t ar = rd_req_i.ar;
    next = rd_rsp_o;

    if (ar_pending && (!rd_req_i.ar_valid || rd_req_i.ar != ar_seen)) begin
      tb_rule_error("arhold", "rd: AR changed or dropped before ARREADY");
    end
    if (rd_req_i.ar_valid && !ar_pending) begin
      int i = attribute_read(ar);
      check_rise(i, "rd", ar.addr);
    end
    if (rd_req_i.ar_valid && rd_rsp_o.ar_ready) begin
      read_t rd;
      int    i = -1;
      check_rules("rd", ar.id, ar.addr, ar.len, ar.size, ar.burst, ar.cache, ar.prot);
      if (cur_run < runs.size() && !runs[cur_run].ended && read_matches(runs[cur_run], ar)) i = cur_run;
      rd.run = i;
      rd.index = i >= 0 ? int'(runs[i].rd_next) : -1;
      rd.addr = ar.addr;
      rd.beats = int'(ar.len) + 1;
      rd.sent = 0;
      rd.due = ksv_tb_pkg::cycle + latency();
      rd.resp = i >= 0 ? runs[i].plan.rd[rd.index].resp : 2'b00;
      rd.err_beat = i >= 0 ? runs[i].plan.rd[rd.index].err_beat : -1;
      if (i >= 0) begin
        runs[i].rd_next++;
        runs[i].rd_flight++;
      end
      for (int unsigned k = 0; k < rd.beats; k++) begin
        longint unsigned line = (ar.addr >> 6) + k;
        if (wr_lines.exists(line)) begin
          tb_rule_error("rdhazard", $sformatf("rd: read of %0h while a write of that line awaits its B", line << 6));
        end
        if (!rd_lines.exists(line)) rd_lines[line] = 0;
        rd_lines[line]++;
      end
      reads.push_back(rd);
      bursts_read++;
      if (reads.size() > Cfg.ReadBursts) begin
        tb_rule_error("rdflight", $sformatf("rd: %0d reads in flight, above %0d", reads.size(), Cfg.ReadBursts));
      end
      if (reads.size() > max_reads) max_reads = reads.size();
      ar_pending = 1'b0;
      ksv_tb_pkg::activity();
    end else begin
      ar_pending = rd_req_i.ar_valid;
    end
    ar_seen = ar;

    // beat taken
    if (rd_rsp_o.r_valid && rd_req_i.r_ready) begin
      read_t rd = reads[0];
      if (rd.run >= 0) begin
        runs[rd.run].r_beats++;
        if (rd_rsp_o.r.resp[1]) add_event(rd.run, 1'b0, runs[rd.run].plan.rd[rd.index], rd_rsp_o.r.resp);
      end
      reads[0].sent++;
      if (rd_rsp_o.r.last) begin
        for (int unsigned k = 0; k < rd.beats; k++) begin
          longint unsigned line = (rd.addr >> 6) + k;
          rd_lines[line]--;
          if (rd_lines[line] == 0) rd_lines.delete(line);
        end
        if (rd.run >= 0) runs[rd.run].rd_flight--;
        void'(reads.pop_front());
      end
      next.r_valid = 1'b0;
      ksv_tb_pkg::activity();
    end

    // next beat
    if (!next.r_valid && reads.size() != 0 && reads[0].due <= ksv_tb_pkg::cycle && chance(r_pct)) begin
      read_t rd = reads[0];
      bit    last = rd.sent + 1 == rd.beats;
      bit    failing = rd.resp[1] && int'(rd.sent) == rd.err_beat;
      bit    hold = 1'b0;
      if (sync_errors && failing) begin
        sync_r_held = 1'b1;
        hold = !(sync_release != 0 && ksv_tb_pkg::cycle + 1 == sync_release);
      end
      if (!hold) begin
        next.r.id = '0;
        next.r.data = read_line(rd.addr + 64'(rd.sent * LineBytes));
        next.r.resp = failing ? rd.resp : 2'b00;
        next.r.last = last;
        next.r_valid = 1'b1;
        if (failing) sync_r_held = 1'b0;
      end
    end
    next.ar_ready = chance(ar_pct);
  endtask

  // WRITE SIDE
  task automatic write_side(output axi_wr_rsp_t next);
    /*verilator no_inline_task*/
    axi_aw_t aw = wr_req_i.aw;
    next = wr_rsp_o;

    if (aw_pending && (!wr_req_i.aw_valid || wr_req_i.aw != aw_seen)) begin
      tb_rule_error("awhold", "wr: AW changed or dropped before AWREADY");
    end
    if (w_pending && (!wr_req_i.w_valid || wr_req_i.w != w_seen)) begin
      tb_rule_error("whold", "wr: W changed or dropped before WREADY");
    end

    // a newly raised AW joins the list, so that its beats may go with it
    if (wr_req_i.aw_valid && !aw_pending) begin
      write_t wr;
      int     i = attribute_write(aw);
      check_rise(i, "wr", aw.addr);
      check_rules("wr", aw.id, aw.addr, aw.len, aw.size, aw.burst, aw.cache, aw.prot);
      wr.run = i;
      wr.index = i >= 0 ? int'(runs[i].wr_next) : -1;
      wr.addr = aw.addr;
      wr.beats = int'(aw.len) + 1;
      wr.got = 0;
      wr.accepted = 1'b0;
      wr.timed = 1'b0;
      wr.resp = i >= 0 ? runs[i].plan.wr[wr.index].resp : 2'b00;
      if (i >= 0) runs[i].wr_next++;
      writes.push_back(wr);
    end
    if (wr_req_i.aw_valid && wr_rsp_o.aw_ready) begin
      int    at = -1;
      foreach (writes[k]) begin
        if (!writes[k].accepted) begin
          at = k;
          break;
        end
      end
      writes[at].accepted = 1'b1;
      writes[at].aw_cycle = ksv_tb_pkg::cycle;
      for (int unsigned k = 0; k < writes[at].beats; k++) begin
        longint unsigned line = (aw.addr >> 6) + k;
        if (rd_lines.exists(line)) begin
          tb_rule_error("wrhazard", $sformatf("wr: write of %0h while a read of that line is in flight", line << 6));
        end
        if (!wr_lines.exists(line)) wr_lines[line] = 0;
        wr_lines[line]++;
      end
      if (writes[at].run >= 0) begin
        run_t   r = runs[writes[at].run];
        burst_t b = r.plan.wr[writes[at].index];
        r.wr_flight++;
        if (b.tile_last) r.aw_done[b.tile] = ksv_tb_pkg::cycle;
        r.last_aw_cycle = ksv_tb_pkg::cycle;
        if (writes[at].index + 1 == r.plan.wr.size()) r.all_aw = 1'b1;
      end
      aw_pending = 1'b0;
      ksv_tb_pkg::activity();
    end else begin
      aw_pending = wr_req_i.aw_valid;
    end
    aw_seen = aw;

    // W beat, which needs a raised AW with beats to come
    if (wr_req_i.w_valid && wr_rsp_o.w_ready) begin
      int at = -1;
      foreach (writes[k]) begin
        if (writes[k].got < writes[k].beats) begin
          at = k;
          break;
        end
      end
      if (at < 0) begin
        tb_rule_error("wlead", "wr: W beat with no raised AW waiting for it");
      end else begin
        logic [63:0] addr = writes[at].addr + 64'(writes[at].got * LineBytes);
        bit          last = writes[at].got + 1 == writes[at].beats;
        line_t       data = wr_req_i.w.data;
        if (wr_req_i.w.strb != '1) tb_rule_error("strb", $sformatf("wr: WSTRB %0h at %0h", wr_req_i.w.strb, addr));
        if (wr_req_i.w.last != last) tb_rule_error("wlast", $sformatf("wr: WLAST %0b on beat %0d of %0d at %0h", wr_req_i.w.last,
                                                                     writes[at].got + 1, writes[at].beats, writes[at].addr));
        if (Width < 256 && ((data[255:0] >> Width) != 0 || (data[511:256] >> Width) != 0)) begin
          tb_rule_error("upper", $sformatf("wr: element bits above %0d not zero at %0h", Width, addr));
        end
        if (writes[at].run >= 0 && runs[writes[at].run].ended) begin
          tb_error($sformatf("wr: W beat at %0h of job %0d after its record", addr, jobs[runs[writes[at].run].job].job_id));
        end
        image[addr>>6] = data;
        writes[at].got++;
        writes[at].w_cycle = ksv_tb_pkg::cycle;
        if (writes[at].run >= 0) runs[writes[at].run].w_beats++;
      end
      ksv_tb_pkg::activity();
    end
    // a burst whose first beat has gone sends the rest without a gap
    if (!wr_req_i.w_valid) begin
      foreach (writes[k]) begin
        if (writes[k].got > 0 && writes[k].got < writes[k].beats) begin
          tb_rule_error("wgap", $sformatf("wr: WVALID low while the AW at %0h waits for beat %0d of %0d", writes[k].addr,
                                          writes[k].got + 1, writes[k].beats));
          break;
        end
      end
    end
    w_pending = wr_req_i.w_valid && !wr_rsp_o.w_ready;
    w_seen = wr_req_i.w;

    // response taken
    if (wr_rsp_o.b_valid && wr_req_i.b_ready) begin
      write_t wr = writes[0];
      if (wr.run >= 0) begin
        runs[wr.run].wr_flight--;
        runs[wr.run].last_b_cycle = ksv_tb_pkg::cycle;
        if (wr_rsp_o.b.resp[1]) add_event(wr.run, 1'b1, runs[wr.run].plan.wr[wr.index], wr_rsp_o.b.resp);
      end
      for (int unsigned k = 0; k < wr.beats; k++) begin
        longint unsigned line = (wr.addr >> 6) + k;
        wr_lines[line]--;
        if (wr_lines[line] == 0) wr_lines.delete(line);
      end
      void'(writes.pop_front());
      next.b_valid = 1'b0;
      ksv_tb_pkg::activity();
    end

    begin
      int unsigned waiting = 0;
      foreach (writes[k]) begin
        if (writes[k].accepted) waiting++;
        if (writes[k].accepted && writes[k].got == writes[k].beats && !writes[k].timed) begin
          longint unsigned ready = writes[k].aw_cycle > writes[k].w_cycle ? writes[k].aw_cycle : writes[k].w_cycle;
          writes[k].timed = 1'b1;
          writes[k].due = ready + latency();
        end
      end
      if (waiting > Cfg.WriteBursts) begin
        tb_rule_error("wrflight", $sformatf("wr: %0d writes await their B, above %0d", waiting, Cfg.WriteBursts));
      end
      if (waiting > max_writes) max_writes = waiting;
    end

    // next response
    if (!next.b_valid && writes.size() != 0 && writes[0].timed && writes[0].due <= ksv_tb_pkg::cycle &&
        chance(b_pct)) begin
      bit hold = 1'b0;
      if (sync_errors && writes[0].resp[1]) begin
        sync_b_held = 1'b1;
        hold = !(sync_release != 0 && ksv_tb_pkg::cycle + 1 == sync_release);
      end
      if (!hold) begin
        next.b.id = '0;
        next.b.resp = writes[0].resp;
        next.b_valid = 1'b1;
        if (writes[0].resp[1]) sync_b_held = 1'b0;
      end
    end
    next.aw_ready = chance(aw_pct);
    next.w_ready = chance(w_pct);
  endtask

  // CHANNEL PROCESS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      rd_lines.delete();
      wr_lines.delete();
      ar_pending = 1'b0;
      aw_pending = 1'b0;
      w_pending = 1'b0;
      out_of_reset = 0;
      irq_prev = 1'b0;
      sync_r_held = 1'b0;
      sync_b_held = 1'b0;
      sync_release = 0;
      lat_min = knob("lat_min", 50);
      lat_max = knob("lat_max", 300);
      ar_pct = knob("ar_pct", 100);
      r_pct = knob("r_pct", 100);
      aw_pct = knob("aw_pct", 100);
      w_pct = knob("w_pct", 100);
      b_pct = knob("b_pct", 100);
      sync_errors = knob("sync_errors", 0) != 0;
      rd_rsp_o <= '0;
      wr_rsp_o <= '0;
    end else begin
      ksv_pkg::axi_rd_rsp_t rd_next;
      axi_wr_rsp_t          wr_next;
      out_of_reset++;

      if ($isunknown(rd_req_i.ar_valid) || $isunknown(rd_req_i.r_ready) || $isunknown(wr_req_i.aw_valid) ||
          $isunknown(wr_req_i.w_valid) || $isunknown(wr_req_i.b_ready)) begin
        tb_rule_error("unknown", "AXI valid or ready unknown");
      end
      if (out_of_reset > 4 && !wr_req_i.b_ready) tb_rule_error("bready", "BREADY low out of reset");
      if (out_of_reset == 4 && (rd_req_i.ar_valid || wr_req_i.aw_valid || wr_req_i.w_valid || !rd_req_i.r_ready)) begin
        tb_error("after reset ARVALID, AWVALID or WVALID is high or RREADY is low");
      end

      read_side(rd_next);
      write_side(wr_next);

      // A cycle with a request held without its ready counts once, for the job that the
      // request of this cycle has just been given to
      if ((rd_req_i.ar_valid && !rd_rsp_o.ar_ready) || (wr_req_i.aw_valid && !wr_rsp_o.aw_ready) ||
          (wr_req_i.w_valid && !wr_rsp_o.w_ready)) begin
        if (cur_run < runs.size()) runs[cur_run].stalls++;
      end

      // A rise of irq_o is the record of the oldest job not yet ended
      if (irq_i && !irq_prev && cur_run < runs.size()) begin
        runs[cur_run].irq_seen = 1'b1;
        runs[cur_run].irq_cycle = ksv_tb_pkg::cycle;
        end_run(cur_run, "irq_o rose");
        cur_run++;
      end
      irq_prev = irq_i;

      rd_rsp_o <= rd_next;
      wr_rsp_o <= wr_next;
    end
  end

endmodule
