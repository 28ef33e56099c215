// Round-robin arbiter with a one-hot grant, advancing on an accepted grant.
module ksv_rr_arb #(
    parameter int unsigned N = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [N-1:0] req_i,
    input  logic         accept_i,  // the granted request was taken
    output logic [N-1:0] gnt_o,
    output logic         valid_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req_i & mask_q;

  // Lowest set bit of each request vector
  assign masked_gnt = masked_req & (~masked_req + 1'b1);
  assign plain_gnt = req_i & (~req_i + 1'b1);

  assign gnt_o = (masked_req != '0) ? masked_gnt : plain_gnt;
  assign valid_o = (req_i != '0);

  // Priority moves past the winner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (valid_o && accept_i) begin
      mask_q <= ~((gnt_o << 1) - 1'b1);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_onehot_grant;
    @(posedge clk_i) disable iff (!rst_ni) valid_o |-> $onehot(
        gnt_o
    );
  endproperty
  assert property (p_onehot_grant);

  property p_grant_requested;
    @(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0;
  endproperty
  assert property (p_grant_requested);
`endif

endmodule
