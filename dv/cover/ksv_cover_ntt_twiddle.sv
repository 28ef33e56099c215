module ksv_cover_ntt_twiddle
  import ksv_ntt_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input logic                load_take,
  input ksv_ntt_factor_cmd_t load_cmd,
  input logic                store_take,
  input ksv_ntt_factor_cmd_t store_cmd,
  input logic                load_held,
  input logic                store_held,
  input logic                abandon_busy
);

  // FACTOR COMMANDS
  cov_pre_restart:   cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_take && load_cmd.kind == FactorPre && load_cmd.restart);
  cov_pre_advance:   cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_take && load_cmd.kind == FactorPre && !load_cmd.restart);
  cov_post_restart:  cover property (@(posedge clk_i) disable iff (!rst_ni)
    store_take && store_cmd.kind == FactorPost && store_cmd.restart);
  cov_post_advance:  cover property (@(posedge clk_i) disable iff (!rst_ni)
    store_take && store_cmd.kind == FactorPost && !store_cmd.restart);
  cov_inter_restart: cover property (@(posedge clk_i) disable iff (!rst_ni)
    store_take && store_cmd.kind == FactorInter && store_cmd.restart);
  cov_inter_advance: cover property (@(posedge clk_i) disable iff (!rst_ni)
    store_take && store_cmd.kind == FactorInter && !store_cmd.restart);

  // FACTOR STREAMS
  cov_pre_factor_held:  cover property (@(posedge clk_i) disable iff (!rst_ni) load_held);
  cov_post_factor_held: cover property (@(posedge clk_i) disable iff (!rst_ni) store_held);
  cov_twiddle_abandon_busy: cover property (@(posedge clk_i) disable iff (!rst_ni) abandon_busy);

endmodule

bind ksv_ntt_twiddle ksv_cover_ntt_twiddle u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .load_take   (ld_cmd_valid_i && ld_cmd_ready_o),
  .load_cmd    (ld_cmd_i),
  .store_take  (st_cmd_valid_i && st_cmd_ready_o),
  .store_cmd   (st_cmd_i),
  .load_held   (ld_factor_valid_o && !ld_factor_ready_i),
  .store_held  (st_factor_valid_o && !st_factor_ready_i),
  .abandon_busy(abandon_i && !idle_o)
);
