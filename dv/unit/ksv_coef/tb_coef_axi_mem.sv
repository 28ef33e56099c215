// AXI4 read responder for table fills: random latency, any return order, injected errors.
module tb_coef_axi_mem
  import ksv_pkg::*;
  import tb_coef_pkg::*;
#(
    parameter int unsigned ElemShift = 5  // log2 of the element stride in bytes
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  axi_rd_req_t req_i,
    output axi_rd_rsp_t rsp_o,
    input  addr_t       table_base_i,
    input  int unsigned table_len_i,
    input  int unsigned seed_i
);

  localparam int unsigned SlotBits = 8 << ElemShift;
  localparam int unsigned Lanes = AxiDataBits / SlotBits;

  typedef struct {
    logic [AxiIdBits-1:0] id;
    addr_t                addr;
    longint unsigned      due;
    bit                   held;
  } read_t;

  // SETTINGS
  int unsigned latency_min = 50;
  int unsigned latency_max = 300;
  int unsigned ar_ready_pct = 100;

  // STATE
  longint unsigned cycle;
  read_t pending[$];
  logic [1:0] poison[int unsigned];  // table index to response code
  bit hold[int unsigned];  // table indices held until released
  bit [AxiIdBits-1:0] id_busy[int unsigned];
  int unsigned reads;
  int unsigned max_outstanding;
  axi_ar_t ar_last;
  bit ar_wait;

  function automatic int unsigned outstanding();
    return pending.size();
  endfunction

  function automatic int unsigned index_of(addr_t addr);
    return int'((addr - table_base_i) >> ElemShift);
  endfunction

  function automatic bit is_held(int unsigned index);
    foreach (pending[i]) begin
      if (pending[i].held && (index_of(pending[i].addr) == index)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Return the held read of an index in exactly the given cycle
  function automatic void release_at(int unsigned index, longint unsigned at);
    foreach (pending[i]) begin
      if (pending[i].held && (index_of(pending[i].addr) == index)) begin
        pending[i].held = 1'b0;
        pending[i].due  = at;
      end
    end
    hold.delete(index);
  endfunction

  function automatic void fail(string msg);
    $display("TEST FAILED: axi model: %s", msg);
    $fatal(1, "axi model: %s", msg);
  endfunction

  // Each element takes a slot of its read size. The slot bits above the element
  // width keep the image's bits, which the unit must not pass on.
  function automatic logic [AxiDataBits-1:0] beat_of(addr_t addr);
    logic [AxiDataBits-1:0] beat;
    addr_t lane_addr;
    elem_t slot;
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_addr = {addr[AddrBits-1:6], 6'b0} + (addr_t'(lane) << ElemShift);
      if ((lane_addr >= table_base_i) && (index_of(lane_addr) < table_len_i)) begin
        slot = table_value(seed_i, index_of(lane_addr));
      end else begin
        slot = filler_value(lane_addr);
      end
      beat[SlotBits*lane+:SlotBits] = slot[SlotBits-1:0];
    end
    return beat;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
      rsp_o <= '0;
      pending.delete();
      id_busy.delete();
      reads           = 0;
      ar_wait         = 1'b0;
      max_outstanding = 0;
    end else begin
      cycle <= cycle + 1;

      // Address channel
      if (ar_wait && (!req_i.ar_valid || (req_i.ar != ar_last))) begin
        fail("AR changed while waiting for ARREADY");
      end
      ar_wait = req_i.ar_valid && !rsp_o.ar_ready;
      ar_last = req_i.ar;
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        read_t rd;
        int unsigned index;
        if ((req_i.ar.id < AxiIdBits'(CoefIdBase))
            || (req_i.ar.id >= AxiIdBits'(CoefIdBase + NumCoefFills))) begin
          fail($sformatf("ARID %0d outside the fill range", req_i.ar.id));
        end
        if (id_busy.exists(req_i.ar.id)) begin
          fail($sformatf("ARID %0d reused while in flight", req_i.ar.id));
        end
        if ((req_i.ar.len != 0) || (req_i.ar.size != 3'(ElemShift))
            || (req_i.ar.burst != AxiBurstIncr)) begin
          fail($sformatf(
               "bad AR len %0d size %0d burst %0d", req_i.ar.len, req_i.ar.size, req_i.ar.burst));
        end
        if ((req_i.ar.addr < table_base_i)
            || ((req_i.ar.addr & ((addr_t'(1) << ElemShift) - 1)) != '0)) begin
          fail($sformatf("ARADDR %h outside the table", req_i.ar.addr));
        end
        index = index_of(req_i.ar.addr);
        if (index >= table_len_i) begin
          fail($sformatf("fill of index %0d past the table length %0d", index, table_len_i));
        end
        id_busy[req_i.ar.id] = 1'b1;
        rd.id = req_i.ar.id;
        rd.addr = req_i.ar.addr;
        rd.held = hold.exists(index);
        rd.due = rd.held ? 64'hffff_ffff_ffff_ffff :
            cycle + 64'($urandom_range(latency_max, latency_min));
        pending.push_back(rd);
        reads++;
        if (pending.size() > max_outstanding) begin
          max_outstanding = pending.size();
        end
      end

      // Read data channel, any due read in random order
      if (rsp_o.r_valid && !req_i.r_ready) begin
        fail("RREADY low");
      end
      begin
        int due[$];
        axi_r_t r;
        due.delete();
        foreach (pending[i]) begin
          if (!pending[i].held && (pending[i].due <= cycle)) begin
            due.push_back(i);
          end
        end
        if (due.size() == 0) begin
          rsp_o.r_valid <= 1'b0;
        end else begin
          int pick;
          int unsigned index;
          pick = due[$urandom_range(due.size()-1)];
          index = index_of(pending[pick].addr);
          r = '0;
          r.id = pending[pick].id;
          r.last = 1'b1;
          r.data = beat_of(pending[pick].addr);
          r.resp = poison.exists(index) ?
              poison[index] : (($urandom_range(7) == 0) ? AxiRespExokay : AxiRespOkay);
          rsp_o.r       <= r;
          rsp_o.r_valid <= 1'b1;
          id_busy.delete(pending[pick].id);
          pending.delete(pick);
        end
      end

      rsp_o.ar_ready <= ($urandom_range(99) < ar_ready_pct);
    end
  end

endmodule
