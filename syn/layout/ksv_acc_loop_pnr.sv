// Layout wrapper of ksv_acc_loop at the parameters it has inside the ksv_acc layout wrapper.
module ksv_acc_loop_pnr
  import ksv_pkg::*;
  import ksv_acc_layout_pkg::*;
#(
    parameter bit Lite = 1'b0,
    localparam acc_module_params_t Params = acc_module_params(Lite),
    localparam int unsigned SlotBits = $clog2(Params.slots),
    localparam int unsigned LaneBits = $clog2(Params.lanes),
    localparam int unsigned Width = Params.width
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Width-1:0] modulus_i,
    input logic [SlotBits-1:0] prod_slot_i,
    input matrix_e prod_matrix_i,
    input logic [Width-1:0] prod_value_i,
    input logic prod_add_i,
    input logic prod_direct_i,
    input logic [LaneBits-1:0] prod_lane_i,
    input logic merge_i,
    input logic [SlotBits-1:0] merge_slot_i,
    input matrix_e merge_matrix_i,
    input logic [LaneBits-1:0] merge_dest_i,
    input logic [LaneBits-1:0] merge_src_i,
    input logic release_go_i,
    input logic [SlotBits-1:0] release_slot_i,
    input logic [NumMatrices-1:0] release_lane_valid_i,
    input logic [NumMatrices-1:0][LaneBits-1:0] release_lane_i,
    output logic release_valid_o,
    output logic [NumMatrices-1:0][Width-1:0] release_sum_o,
    output logic wb_valid_o,
    output logic [SlotBits-1:0] wb_slot_o,
    output matrix_e wb_matrix_o,
    output logic [LaneBits-1:0] wb_lane_o,
    output logic empty_o
);

  ksv_acc_loop #(
      .Slots(Params.slots),
      .Lanes(Params.lanes),
      .Width(Params.width)
  ) u_module (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .modulus_i(modulus_i),
      .prod_slot_i(prod_slot_i),
      .prod_matrix_i(prod_matrix_i),
      .prod_value_i(prod_value_i),
      .prod_add_i(prod_add_i),
      .prod_direct_i(prod_direct_i),
      .prod_lane_i(prod_lane_i),
      .merge_i(merge_i),
      .merge_slot_i(merge_slot_i),
      .merge_matrix_i(merge_matrix_i),
      .merge_dest_i(merge_dest_i),
      .merge_src_i(merge_src_i),
      .release_go_i(release_go_i),
      .release_slot_i(release_slot_i),
      .release_lane_valid_i(release_lane_valid_i),
      .release_lane_i(release_lane_i),
      .release_valid_o(release_valid_o),
      .release_sum_o(release_sum_o),
      .wb_valid_o(wb_valid_o),
      .wb_slot_o(wb_slot_o),
      .wb_matrix_o(wb_matrix_o),
      .wb_lane_o(wb_lane_o),
      .empty_o(empty_o)
  );

endmodule
