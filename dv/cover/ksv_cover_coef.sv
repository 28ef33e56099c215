module ksv_cover_coef_lookup (
  input logic clk_i,
  input logic rst_ni,
  input logic lookup,
  input logic hit
);

  // COEFFICIENT CACHE
  cov_coef_hit:  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup && hit);
  cov_coef_miss: cover property (@(posedge clk_i) disable iff (!rst_ni) lookup && !hit);

endmodule

module ksv_cover_coef_fill #(
  parameter int unsigned CountBits = 5
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic                 alloc,
  input logic                 join_fill,
  input logic                 bypass,
  input logic                 fail,
  input logic [CountBits-1:0] free_count
);

  // FILL REGISTERS
  cov_fill_alloc:  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc);
  cov_fill_merged: cover property (@(posedge clk_i) disable iff (!rst_ni) join_fill);
  cov_fill_bypass: cover property (@(posedge clk_i) disable iff (!rst_ni) bypass);
  cov_fill_error:  cover property (@(posedge clk_i) disable iff (!rst_ni) fail);
  cov_fills_full:  cover property (@(posedge clk_i) disable iff (!rst_ni) free_count == '0);

endmodule

module ksv_cover_coef_miss #(
  parameter int unsigned CountBits = 7
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic [CountBits-1:0] free_count
);

  // MISS BUFFER FULL
  cov_miss_buffer_full: cover property (@(posedge clk_i) disable iff (!rst_ni) free_count == '0);

endmodule

bind ksv_coef_lookup ksv_cover_coef_lookup u_cover (
  .clk_i (clk_i),
  .rst_ni(rst_ni),
  .lookup(s2_valid_o && s2_is_table_o),
  .hit   (s2_hit_o)
);

bind ksv_coef_fill ksv_cover_coef_fill #(
  .CountBits($bits(free_count_o))
) u_cover (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .alloc     (alloc),
  .join_fill (join_fill),
  .bypass    (bypass_o),
  .fail      (fail_o),
  .free_count(free_count_o)
);

bind ksv_coef_miss ksv_cover_coef_miss #(
  .CountBits($bits(free_count_o))
) u_cover (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .free_count(free_count_o)
);
