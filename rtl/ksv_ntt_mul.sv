// Montgomery multiply stream of one pair per cycle from two ksv_mont on alternate inputs.
module ksv_ntt_mul #(
    parameter  int unsigned ElemWidth = 256,
    parameter  type         meta_t    = logic,
    localparam int unsigned Latency   = ksv_ntt_pkg::mont_latency(ElemWidth)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  in_valid_i,
    input logic  [ElemWidth-1:0] a_i,
    input logic  [ElemWidth-1:0] b_i,
    input meta_t                 meta_i,

    input logic [            ElemWidth-1:0] modulus_i,
    input logic [ksv_ntt_pkg::NinvBits-1:0] ninv_i,

    output logic                  out_valid_o,
    output logic  [ElemWidth-1:0] result_o,
    output meta_t                 meta_o
);

  // Each valid input goes to the other multiplier than the one before, so neither sees two
  // pairs in consecutive cycles and both keep the same fixed latency.
  logic turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
    end else if (in_valid_i) begin
      turn_q <= !turn_q;
    end
  end

  logic                  out_valid[2];
  logic  [ElemWidth-1:0] result   [2];
  meta_t                 meta     [2];

  for (genvar i = 0; i < 2; i++) begin : gen_mont
    ksv_mont #(
        .ElemWidth(ElemWidth),
        .meta_t   (meta_t)
    ) u_mont (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (in_valid_i && (turn_q == 1'(i))),
        .a_i        (a_i),
        .b_i        (b_i),
        .addend_i   ('0),
        .meta_i     (meta_i),
        .modulus_i  (modulus_i),
        .ninv_i     (ninv_i),
        .out_valid_o(out_valid[i]),
        .result_o   (result[i]),
        .meta_o     (meta[i])
    );
  end

  assign out_valid_o = out_valid[0] || out_valid[1];
  assign result_o    = out_valid[1] ? result[1] : result[0];
  assign meta_o      = out_valid[1] ? meta[1] : meta[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [Latency-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[Latency-2:0], in_valid_i};
    end
  end

  property p_fixed_latency;
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o == issued_q[Latency-1];
  endproperty
  assert property (p_fixed_latency);

  property p_one_output;
    @(posedge clk_i) disable iff (!rst_ni) !(out_valid[0] && out_valid[1]);
  endproperty
  assert property (p_one_output);
`endif

endmodule
