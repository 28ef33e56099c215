// Synthesis wrapper of ksv_ntt_twiddle in the shipped configuration.
module ksv_ntt_twiddle_syn
  import ksv_ntt_pkg::*;
#(
    localparam ksv_ntt_cfg_t Cfg = KsvNttCfg,
    localparam int unsigned NumLanes = Cfg.NumLanes,
    localparam int unsigned T = Cfg.TileLog,
    localparam int unsigned W = Cfg.ElemWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input ksv_ntt_job_t job_i,
    input ksv_ntt_plan_t plan_i,
    output logic table_ready_o,
    input logic [NumLanes-1:0] tw_rd_en_i,
    input logic [NumLanes-1:0][T-2:0] tw_rd_addr_i,
    output logic [NumLanes-1:0][W-1:0] tw_rd_data_o,
    input ksv_ntt_factor_cmd_t ld_cmd_i,
    input logic ld_cmd_valid_i,
    output logic ld_cmd_ready_o,
    output logic [W-1:0] ld_factor_o,
    output logic ld_factor_valid_o,
    input logic ld_factor_ready_i,
    input ksv_ntt_factor_cmd_t st_cmd_i,
    input logic st_cmd_valid_i,
    output logic st_cmd_ready_o,
    output logic [W-1:0] st_factor_o,
    output logic st_factor_valid_o,
    input logic st_factor_ready_i,
    input logic abandon_i,
    output logic idle_o
);

  ksv_ntt_twiddle #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_start_i(job_start_i),
      .job_i(job_i),
      .plan_i(plan_i),
      .table_ready_o(table_ready_o),
      .tw_rd_en_i(tw_rd_en_i),
      .tw_rd_addr_i(tw_rd_addr_i),
      .tw_rd_data_o(tw_rd_data_o),
      .ld_cmd_i(ld_cmd_i),
      .ld_cmd_valid_i(ld_cmd_valid_i),
      .ld_cmd_ready_o(ld_cmd_ready_o),
      .ld_factor_o(ld_factor_o),
      .ld_factor_valid_o(ld_factor_valid_o),
      .ld_factor_ready_i(ld_factor_ready_i),
      .st_cmd_i(st_cmd_i),
      .st_cmd_valid_i(st_cmd_valid_i),
      .st_cmd_ready_o(st_cmd_ready_o),
      .st_factor_o(st_factor_o),
      .st_factor_valid_o(st_factor_valid_o),
      .st_factor_ready_i(st_factor_ready_i),
      .abandon_i(abandon_i),
      .idle_o(idle_o)
  );

endmodule
