// Synthesis wrapper of ksv_ntt_scale in the shipped configuration.
module ksv_ntt_scale_syn
  import ksv_ntt_pkg::*;
#(
    localparam ksv_ntt_cfg_t Cfg = KsvNttCfg,
    localparam int unsigned  W   = Cfg.ElemWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [W-1:0] modulus_i,
    input logic [NinvBits-1:0] ninv_i,
    input logic [W-1:0] ld_elem_i,
    input ksv_ntt_ld_meta_t ld_meta_i,
    input logic ld_elem_valid_i,
    output logic ld_elem_ready_o,
    input logic [W-1:0] ld_factor_i,
    input logic ld_factor_valid_i,
    output logic ld_factor_ready_o,
    output logic [W-1:0] ld_result_o,
    output ksv_ntt_ld_meta_t ld_result_meta_o,
    output logic ld_result_valid_o,
    input logic ld_result_ready_i,
    input logic [W-1:0] st_elem_i,
    input ksv_ntt_st_meta_t st_meta_i,
    input logic st_elem_valid_i,
    output logic st_elem_ready_o,
    input logic [W-1:0] st_factor_i,
    input logic st_factor_valid_i,
    output logic st_factor_ready_o,
    output logic [W-1:0] st_result_o,
    output ksv_ntt_st_meta_t st_result_meta_o,
    output logic st_result_valid_o,
    input logic st_result_ready_i,
    input logic abandon_i,
    output logic idle_o
);

  ksv_ntt_scale #(
      .Cfg(Cfg),
      .ld_meta_t(ksv_ntt_ld_meta_t),
      .st_meta_t(ksv_ntt_st_meta_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .modulus_i(modulus_i),
      .ninv_i(ninv_i),
      .ld_elem_i(ld_elem_i),
      .ld_meta_i(ld_meta_i),
      .ld_elem_valid_i(ld_elem_valid_i),
      .ld_elem_ready_o(ld_elem_ready_o),
      .ld_factor_i(ld_factor_i),
      .ld_factor_valid_i(ld_factor_valid_i),
      .ld_factor_ready_o(ld_factor_ready_o),
      .ld_result_o(ld_result_o),
      .ld_result_meta_o(ld_result_meta_o),
      .ld_result_valid_o(ld_result_valid_o),
      .ld_result_ready_i(ld_result_ready_i),
      .st_elem_i(st_elem_i),
      .st_meta_i(st_meta_i),
      .st_elem_valid_i(st_elem_valid_i),
      .st_elem_ready_o(st_elem_ready_o),
      .st_factor_i(st_factor_i),
      .st_factor_valid_i(st_factor_valid_i),
      .st_factor_ready_o(st_factor_ready_o),
      .st_result_o(st_result_o),
      .st_result_meta_o(st_result_meta_o),
      .st_result_valid_o(st_result_valid_o),
      .st_result_ready_i(st_result_ready_i),
      .abandon_i(abandon_i),
      .idle_o(idle_o)
  );

endmodule
