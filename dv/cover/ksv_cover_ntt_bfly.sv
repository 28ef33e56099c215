module ksv_cover_ntt_bfly
  import ksv_ntt_pkg::*;
#(
  parameter int unsigned TileLog = 12
) (
  input logic   clk_i,
  input logic   rst_ni,
  input logic   start,
  input shape_t log_rows,
  input shape_t log_cols,
  input logic   busy,
  input logic   hazard_stall,
  input logic   abandon
);

  // TILE SHAPES
  // Written out per column count, because Verilator counts a cover in a generate loop once.
  // A build covers the counts up to TileLog - 1 only.
  cov_cols_0: cover property (@(posedge clk_i) disable iff (!rst_ni) start && log_cols == 4'd0);
  cov_cols_1: cover property (@(posedge clk_i) disable iff (!rst_ni) start && log_cols == 4'd1);
  cov_cols_2: cover property (@(posedge clk_i) disable iff (!rst_ni) start && log_cols == 4'd2);
  cov_cols_3: cover property (@(posedge clk_i) disable iff (!rst_ni) start && log_cols == 4'd3);
  cov_cols_4: cover property (@(posedge clk_i) disable iff (!rst_ni) start && log_cols == 4'd4);
  cov_cols_5: cover property (@(posedge clk_i) disable iff (!rst_ni) start && log_cols == 4'd5);
  cov_cols_6: cover property (@(posedge clk_i) disable iff (!rst_ni) start && log_cols == 4'd6);
  cov_cols_7: cover property (@(posedge clk_i) disable iff (!rst_ni) start && log_cols == 4'd7);
  cov_cols_8: cover property (@(posedge clk_i) disable iff (!rst_ni) start && log_cols == 4'd8);
  cov_cols_9: cover property (@(posedge clk_i) disable iff (!rst_ni) start && log_cols == 4'd9);
  cov_cols_10: cover property (@(posedge clk_i) disable iff (!rst_ni) start && log_cols == 4'd10);
  cov_cols_11: cover property (@(posedge clk_i) disable iff (!rst_ni) start && log_cols == 4'd11);
  cov_tile_padded: cover property (@(posedge clk_i) disable iff (!rst_ni)
    start && (32'(log_rows) + 32'(log_cols) < TileLog));

  // ISSUE
  cov_tile_back_to_back: cover property (@(posedge clk_i) disable iff (!rst_ni) start && busy);
  cov_hazard_stall:      cover property (@(posedge clk_i) disable iff (!rst_ni) hazard_stall);
  cov_lanes_abandon_busy: cover property (@(posedge clk_i) disable iff (!rst_ni) abandon && busy);

endmodule

bind ksv_ntt_bfly ksv_cover_ntt_bfly #(
  .TileLog(T)
) u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .start       (start),
  .log_rows    (cmd_i.log_rows),
  .log_cols    (cmd_i.log_cols),
  .busy        (busy_q),
  .hazard_stall(busy_q && !abandon_i && !hazard_ok),
  .abandon     (abandon_i)
);
