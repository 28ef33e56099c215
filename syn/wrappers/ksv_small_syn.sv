// Synthesis wrapper of ksv_small in the full or lite configuration.
module ksv_small_syn
  import ksv_pkg::*;
#(
    parameter bit Lite = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input small_coef_t coef_i,
    input logic [ElemBits-1:0] elem_i,
    input ksv_mul_meta_t meta_i,
    input logic [ElemBits-1:0] modulus_i,
    input logic [MuBits-1:0] barrett_mu_i,
    input logic [NBitsBits-1:0] nbits_i,
    output logic out_valid_o,
    output logic [ElemBits-1:0] result_o,
    output ksv_mul_meta_t meta_o
);

  localparam ksv_cfg_t Cfg = Lite ? KsvLiteCfg : KsvFullCfg;

  ksv_small #(
      .ElemWidth(Cfg.ElemWidth),
      .meta_t(ksv_mul_meta_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(in_valid_i),
      .coef_i(coef_i),
      .elem_i(elem_i),
      .meta_i(meta_i),
      .modulus_i(modulus_i),
      .barrett_mu_i(barrett_mu_i),
      .nbits_i(nbits_i),
      .out_valid_o(out_valid_o),
      .result_o(result_o),
      .meta_o(meta_o)
  );

endmodule
