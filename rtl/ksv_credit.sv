// Credit counter: take on issue, give back on return.
module ksv_credit #(
    parameter int unsigned Max = 16,
    localparam int unsigned CountBits = $clog2(Max + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 take_i,
    input  logic                 give_i,
    output logic                 avail_o,
    output logic                 full_o,   // every credit is home
    output logic [CountBits-1:0] count_o
);

  logic [CountBits-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= CountBits'(Max);
    end else begin
      count_q <= count_q - CountBits'(take_i) + CountBits'(give_i);
    end
  end

  assign avail_o = (count_q != '0);
  assign full_o  = (count_q == CountBits'(Max));
  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_no_underflow;
    @(posedge clk_i) disable iff (!rst_ni) take_i && !give_i |-> count_q != '0;
  endproperty
  assert property (p_no_underflow);

  property p_no_overflow;
    @(posedge clk_i) disable iff (!rst_ni) give_i && !take_i |-> count_q != CountBits'(Max);
  endproperty
  assert property (p_no_overflow);
`endif

endmodule
