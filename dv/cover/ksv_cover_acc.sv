module ksv_cover_acc_rows (
  input logic clk_i,
  input logic rst_ni,
  input logic ring_full,
  input logic open_killed,
  input logic abort,
  input logic empty_row
);

  // OPEN-ROW RING
  cov_ring_full:   cover property (@(posedge clk_i) disable iff (!rst_ni) ring_full);
  cov_open_killed: cover property (@(posedge clk_i) disable iff (!rst_ni) open_killed);
  cov_abort:       cover property (@(posedge clk_i) disable iff (!rst_ni) abort);
  cov_empty_row:   cover property (@(posedge clk_i) disable iff (!rst_ni) empty_row);

endmodule

bind ksv_acc_rows ksv_cover_acc_rows u_cover (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .ring_full  (row_open_valid_i && !row_open_ready_o),
  .open_killed(row_open_valid_i && open_killed),
  .abort      (abort_i && active_o),
  .empty_row  (open_o && (&row_open_i.empty))
);
