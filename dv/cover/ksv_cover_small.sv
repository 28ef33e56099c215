module ksv_cover_small
  import ksv_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic        valid,
  input small_coef_t coef
);

  // SMALL COEFFICIENT KINDS
  cov_coef_zero:     cover property (@(posedge clk_i) disable iff (!rst_ni) valid && (coef == 0));
  cov_coef_positive: cover property (@(posedge clk_i) disable iff (!rst_ni) valid && (coef > 0));
  cov_coef_minus_one: cover property (@(posedge clk_i) disable iff (!rst_ni) valid && (coef == -1));
  cov_coef_negative: cover property (@(posedge clk_i) disable iff (!rst_ni) valid && (coef < -1));
  cov_coef_max: cover property (@(posedge clk_i) disable iff (!rst_ni)
    valid && (coef == small_coef_t'(31'sh3fff_ffff)));
  cov_coef_min: cover property (@(posedge clk_i) disable iff (!rst_ni)
    valid && (coef == small_coef_t'(-31'sh4000_0000)));

endmodule

bind ksv_small ksv_cover_small u_cover (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .valid (in_valid_i),
  .coef  (coef_i)
);
