// Synthesis wrapper of ksv_mont in the full or lite configuration.
module ksv_mont_syn
  import ksv_pkg::*;
#(
    parameter bit Lite = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic [ElemBits-1:0] a_i,
    input logic [ElemBits-1:0] b_i,
    input ksv_mul_meta_t meta_i,
    input logic [ElemBits-1:0] modulus_i,
    input logic [NinvBits-1:0] ninv_i,
    output logic out_valid_o,
    output logic [ElemBits-1:0] result_o,
    output ksv_mul_meta_t meta_o
);

  localparam ksv_cfg_t Cfg = Lite ? KsvLiteCfg : KsvFullCfg;

  // addend_i is tied low as in ksv_top
  ksv_mont #(
      .ElemWidth(Cfg.ElemWidth),
      .meta_t(ksv_mul_meta_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(in_valid_i),
      .a_i(a_i),
      .b_i(b_i),
      .addend_i('0),
      .meta_i(meta_i),
      .modulus_i(modulus_i),
      .ninv_i(ninv_i),
      .out_valid_o(out_valid_o),
      .result_o(result_o),
      .meta_o(meta_o)
  );

endmodule
