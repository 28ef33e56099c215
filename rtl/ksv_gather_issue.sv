// Gather witness read issue on the AR channel of port 1.
module ksv_gather_issue
  import ksv_pkg::*;
#(
    parameter  int unsigned NumTags    = 256,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned TagIdxBits = $clog2(NumTags)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   issue_i,
    output logic                   issue_ready_o,
    input  logic  [TagIdxBits-1:0] issue_tag_i,
    input  addr_t                  issue_addr_i,
    input  logic  [           2:0] issue_size_i,

    output axi_ar_t ar_o,
    output logic    ar_valid_o,
    input  logic    ar_ready_i,

    output logic perf_wit_read_o,
    output logic idle_o
);

  axi_ar_t request;
  logic    out_valid;

  assign request = '{
          id: AxiIdBits'(issue_tag_i),
          addr: issue_addr_i,
          len: 8'd0,
          size: issue_size_i,
          burst: AxiBurstIncr,
          cache: 4'b0000,
          prot: 3'b000
      };

  ksv_fifo #(
      .T    (axi_ar_t),
      .Depth(Depth)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_i       (request),
      .in_valid_i (issue_i),
      .in_ready_o (issue_ready_o),
      .out_o      (ar_o),
      .out_valid_o(out_valid),
      .out_ready_i(ar_ready_i),
      // verilator lint_off PINCONNECTEMPTY
      // The fill level is not needed, the queue is sized never to overflow.
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign ar_valid_o = out_valid;
  assign idle_o     = !out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_wit_read_o <= 1'b0;
    end else begin
      perf_wit_read_o <= out_valid && ar_ready_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_issue_accepted;
    @(posedge clk_i) disable iff (!rst_ni) issue_i |-> issue_ready_o;
  endproperty
  assert property (p_issue_accepted);

  property p_ar_stable;
    @(posedge clk_i) disable iff (!rst_ni) ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
        ar_o
    );
  endproperty
  assert property (p_ar_stable);
`endif

endmodule
