module ksv_cover_struct_land #(
  parameter int unsigned CountBits = 5
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic [CountBits-1:0] free_count,
  input logic                 issue
);

  // LANDING BUFFER FULL
  cov_landing_full: cover property (@(posedge clk_i) disable iff (!rst_ni) free_count == '0);
  cov_landing_full_after_issue: cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(issue) && (free_count == '0));

endmodule

bind ksv_struct_land ksv_cover_struct_land #(
  .CountBits($bits(free_count_o))
) u_cover (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .free_count(free_count_o),
  .issue     (issue_i)
);
