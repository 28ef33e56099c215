// Formal harness of the modular adder: every sum is reduced and below the modulus.
module ksv_fv_modadd #(
  parameter int unsigned Width = 8
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             in_valid_i,
  input logic [Width-1:0] a_i,
  input logic [Width-1:0] b_i,
  input logic [Width-1:0] modulus_i
);

  typedef logic [Width:0] wide_t;

  logic             out_valid;
  logic [Width-1:0] sum;
  logic [Width-1:0] meta;

  // DUT
  ksv_modadd #(
    .Width (Width),
    .meta_t(logic [Width-1:0])
  ) u_modadd (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .a_i        (a_i),
    .b_i        (b_i),
    .modulus_i  (modulus_i),
    .meta_i     (a_i),
    .out_valid_o(out_valid),
    .sum_o      (sum),
    .meta_o     (meta)
  );

  // REFERENCE
  wide_t            total;
  logic [Width-1:0] expect_d;
  logic [Width-1:0] expect_q  [2];
  logic [Width-1:0] modulus_q [2];
  logic [Width-1:0] a_q       [2];

  assign total    = wide_t'(a_i) + wide_t'(b_i);
  assign expect_d = (total >= wide_t'(modulus_i)) ? Width'(total - wide_t'(modulus_i)) : Width'(total);

  always_ff @(posedge clk_i) begin
    expect_q[0]  <= expect_d;
    expect_q[1]  <= expect_q[0];
    modulus_q[0] <= modulus_i;
    modulus_q[1] <= modulus_q[0];
    a_q[0]       <= a_i;
    a_q[1]       <= a_q[0];
  end

  // RESET
  // The run starts in reset and never returns to it, because the shadow
  // state does not model a reset under traffic.
`ifdef FORMAL
  logic started_q;

  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
  end
`endif

  // ENVIRONMENT
  always @(posedge clk_i) begin
    assume (a_i < modulus_i);
    assume (b_i < modulus_i);
  end

  // INVARIANTS
  always @(posedge clk_i) begin
    if (rst_ni && out_valid) begin
      assert (sum < modulus_q[1]);
      assert (sum == expect_q[1]);
      assert (meta == a_q[1]);
    end
  end

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni && out_valid) begin
      cover (sum == modulus_q[1] - 1'b1 && modulus_q[1] == '1);
      cover (sum == '0 && expect_q[1] == '0 && a_q[1] != '0);
    end
  end

endmodule
