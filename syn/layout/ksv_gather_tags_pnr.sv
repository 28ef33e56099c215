// Layout wrapper of ksv_gather_tags as it sits in the ksv_gather layout.
module ksv_gather_tags_pnr
  import ksv_pkg::*;
  import ksv_layout_pkg::*;
#(
    parameter  bit          Lite       = 1'b0,
    localparam int unsigned NumTags    = gather_layout_cfg(Lite).NumTags,
    localparam int unsigned LineBits   = gather_line_bits(Lite),
    localparam int unsigned SlotBits   = gather_slot_bits(Lite),
    localparam int unsigned TagIdxBits = $clog2(NumTags)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic                       cand_valid_o,
    output logic      [TagIdxBits-1:0] cand_tag_o,
    input  logic                       alloc_i,
    input  logic                       alloc_table_i,
    input  logic      [  SlotBits-1:0] alloc_slot_i,
    input  logic                       alloc_primary_i,
    input  logic      [  LineBits-1:0] alloc_line_i,
    input  logic                       alloc_pending_i,
    input  fill_idx_t                  alloc_fill_i,
    input  logic                       alloc_gen_i,

    input logic                  count_i,
    input logic [TagIdxBits-1:0] count_tag_i,

    input  logic                       beat_valid_i,
    input  logic      [TagIdxBits-1:0] beat_tag_i,
    output logic                       beat_table_o,
    output logic      [  SlotBits-1:0] beat_slot_o,
    output logic                       beat_primary_o,
    output logic      [  LineBits-1:0] beat_line_o,
    output logic                       beat_pending_o,
    output fill_idx_t                  beat_fill_o,
    output logic                       beat_gen_o,

    input logic                  ret_i,
    input logic [TagIdxBits-1:0] ret_tag_i,
    input logic                  ret_failed_i,
    input logic                  ret_decerr_i,

    input logic [1:0]                 done_i,
    input logic [1:0][TagIdxBits-1:0] done_tag_i,
    input logic [1:0]                 done_waiter_i,
    input logic [1:0][TagIdxBits-1:0] done_primary_i,

    output logic [NumTags-1:0] data_valid_o,
    output logic [NumTags-1:0] failed_o,
    output logic [NumTags-1:0] decerr_o,

    output logic      [NumTags-1:0] pending_o,
    output fill_idx_t [NumTags-1:0] fill_o,
    output logic      [NumTags-1:0] gen_o,

    output logic none_used_o
);

  ksv_gather_tags #(
      .NumTags (NumTags),
      .LineBits(LineBits),
      .SlotBits(SlotBits)
  ) u_module (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cand_valid_o   (cand_valid_o),
      .cand_tag_o     (cand_tag_o),
      .alloc_i        (alloc_i),
      .alloc_table_i  (alloc_table_i),
      .alloc_slot_i   (alloc_slot_i),
      .alloc_primary_i(alloc_primary_i),
      .alloc_line_i   (alloc_line_i),
      .alloc_pending_i(alloc_pending_i),
      .alloc_fill_i   (alloc_fill_i),
      .alloc_gen_i    (alloc_gen_i),
      .count_i        (count_i),
      .count_tag_i    (count_tag_i),
      .beat_valid_i   (beat_valid_i),
      .beat_tag_i     (beat_tag_i),
      .beat_table_o   (beat_table_o),
      .beat_slot_o    (beat_slot_o),
      .beat_primary_o (beat_primary_o),
      .beat_line_o    (beat_line_o),
      .beat_pending_o (beat_pending_o),
      .beat_fill_o    (beat_fill_o),
      .beat_gen_o     (beat_gen_o),
      .ret_i          (ret_i),
      .ret_tag_i      (ret_tag_i),
      .ret_failed_i   (ret_failed_i),
      .ret_decerr_i   (ret_decerr_i),
      .done_i         (done_i),
      .done_tag_i     (done_tag_i),
      .done_waiter_i  (done_waiter_i),
      .done_primary_i (done_primary_i),
      .data_valid_o   (data_valid_o),
      .failed_o       (failed_o),
      .decerr_o       (decerr_o),
      .pending_o      (pending_o),
      .fill_o         (fill_o),
      .gen_o          (gen_o),
      .none_used_o    (none_used_o)
  );

endmodule
