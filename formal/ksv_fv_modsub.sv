// Formal harness of the modular subtractor: every difference is reduced and equals (a - b) mod p.
module ksv_fv_modsub #(
  parameter int unsigned Width = 8
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             in_valid_i,
  input logic [Width-1:0] a_i,
  input logic [Width-1:0] b_i,
  input logic [Width-1:0] modulus_i
);

  logic             out_valid;
  logic [Width-1:0] diff;
  logic [Width-1:0] meta;

  // DUT
  ksv_modsub #(
    .Width (Width),
    .meta_t(logic [Width-1:0])
  ) u_modsub (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .a_i        (a_i),
    .b_i        (b_i),
    .modulus_i  (modulus_i),
    .meta_i     (a_i),
    .out_valid_o(out_valid),
    .diff_o     (diff),
    .meta_o     (meta)
  );

  // REFERENCE
  logic [Width-1:0] expect_d;
  logic [Width-1:0] expect_q  [2];
  logic [Width-1:0] modulus_q [2];
  logic [Width-1:0] a_q       [2];

  // a + (p - b) stays below 2p, so one Width + 1 bit add and one compare give the residue
  logic [Width:0] total;

  assign total    = {1'b0, a_i} + {1'b0, modulus_i - b_i};
  assign expect_d = (total >= {1'b0, modulus_i}) ? Width'(total - {1'b0, modulus_i}) : Width'(total);

  always_ff @(posedge clk_i) begin
    expect_q[0]  <= expect_d;
    expect_q[1]  <= expect_q[0];
    modulus_q[0] <= modulus_i;
    modulus_q[1] <= modulus_q[0];
    a_q[0]       <= a_i;
    a_q[1]       <= a_q[0];
  end

  // RESET
  // The run starts in reset and never returns to it, because the reference
  // pipeline has no reset.
`ifdef FORMAL
  logic started_q;

  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ENVIRONMENT
  always @(posedge clk_i) begin
    assume (a_i < modulus_i);
    assume (b_i < modulus_i);
  end

  // INVARIANTS
  always @(posedge clk_i) begin
    if (rst_ni && out_valid) begin
      assert (diff < modulus_q[1]);
      assert (diff == expect_q[1]);
      assert (meta == a_q[1]);
    end
  end

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni && out_valid) begin
      cover (diff == modulus_q[1] - 1'b1 && modulus_q[1] == '1);
      cover (diff == '0 && a_q[1] != '0);
      cover (diff > a_q[1]);
    end
  end
`endif

endmodule
