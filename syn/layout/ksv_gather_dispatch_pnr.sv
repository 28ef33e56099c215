// Layout wrapper of one ksv_gather_dispatch as it sits in the ksv_gather layout.
module ksv_gather_dispatch_pnr
  import ksv_pkg::*;
  import ksv_layout_pkg::*;
#(
    parameter bit Lite = 1'b0,
    parameter bit Mont = 1'b0,  // the ksv_mont path
    localparam ksv_cfg_t Cfg = gather_layout_cfg(Lite),
    localparam int unsigned NumTags = Cfg.NumTags,
    localparam int unsigned ElemWidth = Cfg.ElemWidth,
    localparam int unsigned CoefBits = gather_dispatch_coef_bits(Lite, Mont),
    localparam int unsigned TagIdxBits = $clog2(NumTags),
    localparam int unsigned WitBits = Cfg.WitnessCache ? 2 * ElemWidth : ElemWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input row_t kill_row_i,

    input logic                           ctx_wr_i,
    input logic          [TagIdxBits-1:0] ctx_tag_i,
    input gather_entry_t                  ctx_entry_i,

    input logic                  wit_wr_i,
    input logic [TagIdxBits-1:0] wit_tag_i,
    input logic [   WitBits-1:0] wit_data_i,

    input logic                  ready_push_i,
    input logic [TagIdxBits-1:0] ready_tag_i,

    // verilator lint_off UNUSEDSIGNAL
    // The ksv_small path has no woken tags, as in ksv_gather.
    input  logic                  woken_valid_i,
    input  logic [TagIdxBits-1:0] woken_tag_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                  woken_pop_o,

    input logic                  merge_push_i,
    input logic [TagIdxBits-1:0] merge_tag_i,
    input logic [TagIdxBits-1:0] merge_primary_i,

    input  logic                          hit_push_i,
    output logic                          hit_ready_o,
    input  gather_entry_t                 hit_entry_i,
    input  logic          [ElemWidth-1:0] hit_elem_i,

    input logic [NumTags-1:0] data_valid_i,
    input logic [NumTags-1:0] failed_i,
    input logic [NumTags-1:0] decerr_i,

    input logic      [     NumTags-1:0]                tag_pending_i,
    input fill_idx_t [     NumTags-1:0]                tag_fill_i,
    input logic      [     NumTags-1:0]                tag_gen_i,
    input logic      [NumCoefFills-1:0]                buf_valid_i,
    input logic      [NumCoefFills-1:0]                buf_gen_i,
    input logic      [NumCoefFills-1:0]                buf_failed_i,
    input logic      [NumCoefFills-1:0][ElemWidth-1:0] buf_value_i,

    output logic                  done_o,
    output logic [TagIdxBits-1:0] done_tag_o,
    output logic                  done_waiter_o,
    output logic [TagIdxBits-1:0] done_primary_o,

    output logic      release_o,
    output fill_idx_t release_fill_o,

    output logic    err_o,
    output row_t    err_row_o,
    output status_e err_code_o,

    output logic                          mul_valid_o,
    output logic          [ CoefBits-1:0] mul_coef_o,
    output logic          [ElemWidth-1:0] mul_elem_o,
    output ksv_mul_meta_t                 mul_meta_o,
    input  logic                          credit_i,

    output logic idle_o
);

  ksv_gather_dispatch #(
      .Cache    (Cfg.WitnessCache),
      .NumTags  (NumTags),
      .ElemWidth(ElemWidth),
      .CoefBits (CoefBits),
      .Credits  (gather_dispatch_credits(Mont)),
      .Interval (gather_dispatch_interval(Mont)),
      .Fills    (Mont),
      .entry_t  (gather_entry_t)
  ) u_module (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_row_i     (kill_row_i),
      .ctx_wr_i       (ctx_wr_i),
      .ctx_tag_i      (ctx_tag_i),
      .ctx_entry_i    (ctx_entry_i),
      .wit_wr_i       (wit_wr_i),
      .wit_tag_i      (wit_tag_i),
      .wit_data_i     (wit_data_i),
      .ready_push_i   (ready_push_i),
      .ready_tag_i    (ready_tag_i),
      .woken_valid_i  (Mont ? woken_valid_i : 1'b0),
      .woken_tag_i    (Mont ? woken_tag_i : '0),
      .woken_pop_o    (woken_pop_o),
      .merge_push_i   (merge_push_i),
      .merge_tag_i    (merge_tag_i),
      .merge_primary_i(merge_primary_i),
      .hit_push_i     (hit_push_i),
      .hit_ready_o    (hit_ready_o),
      .hit_entry_i    (hit_entry_i),
      .hit_elem_i     (hit_elem_i),
      .data_valid_i   (data_valid_i),
      .failed_i       (failed_i),
      .decerr_i       (decerr_i),
      .tag_pending_i  (tag_pending_i),
      .tag_fill_i     (tag_fill_i),
      .tag_gen_i      (tag_gen_i),
      .buf_valid_i    (buf_valid_i),
      .buf_gen_i      (buf_gen_i),
      .buf_failed_i   (buf_failed_i),
      .buf_value_i    (buf_value_i),
      .done_o         (done_o),
      .done_tag_o     (done_tag_o),
      .done_waiter_o  (done_waiter_o),
      .done_primary_o (done_primary_o),
      .release_o      (release_o),
      .release_fill_o (release_fill_o),
      .err_o          (err_o),
      .err_row_o      (err_row_o),
      .err_code_o     (err_code_o),
      .mul_valid_o    (mul_valid_o),
      .mul_coef_o     (mul_coef_o),
      .mul_elem_o     (mul_elem_o),
      .mul_meta_o     (mul_meta_o),
      .credit_i       (credit_i),
      .idle_o         (idle_o)
  );

endmodule
