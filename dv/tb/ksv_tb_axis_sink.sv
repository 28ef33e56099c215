module ksv_tb_axis_sink
  import ksv_pkg::*;
  import ksv_tb_pkg::*;
#(
  parameter int unsigned Index = 0
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  input  axis_req_t req_i,
  output axis_rsp_t rsp_o
);

  axis_req_t   held;
  logic        stalled;
  int unsigned ready_cycles;
  string       name = $sformatf("stream %s", Index == 0 ? "A" : Index == 1 ? "B" : "C");

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      stalled = 1'b0;
      ready_cycles = 0;
    end else begin
      ready_cycles++;
      if (ready_cycles > 2 && $isunknown(req_i.tvalid)) tb_error($sformatf("%s: TVALID unknown", name));

      // TVALID and the payload hold while stalled
      if (stalled) begin
        if (!req_i.tvalid) tb_error($sformatf("%s: TVALID dropped while stalled", name));
        else if (req_i.tdata != held.tdata || req_i.tuser != held.tuser || req_i.tlast != held.tlast) begin
          tb_error($sformatf("%s: payload changed while stalled (row %0d)", name, held.tuser));
        end
      end

      if (req_i.tvalid && rsp_o.tready) begin
        beat_t beat;
        if ($isunknown({req_i.tdata, req_i.tuser, req_i.tlast})) begin
          tb_error($sformatf("%s: unknown bits in a transfer", name));
        end
        beat.data = req_i.tdata;
        beat.user = req_i.tuser;
        beat.last = req_i.tlast;
        stream_q[Index].push_back(beat);
        stream_count[Index]++;
        activity();
      end
      stalled = req_i.tvalid && !rsp_o.tready;
      held = req_i;

      rsp_o.tready <= !sink_hold[Index] && ($urandom_range(99) < sink_pct);
    end
  end

endmodule
