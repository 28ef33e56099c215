// Layout wrapper of ksv_acc_lanes at the parameters it has inside the ksv_acc layout wrapper.
module ksv_acc_lanes_pnr
  import ksv_pkg::*;
  import ksv_acc_layout_pkg::*;
#(
    parameter bit Lite = 1'b0,
    localparam acc_module_params_t Params = acc_module_params(Lite),
    localparam int unsigned Slots = Params.slots,
    localparam int unsigned SlotBits = $clog2(Slots),
    localparam int unsigned LaneBits = $clog2(Params.lanes)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic prod_valid_i,
    input logic [SlotBits-1:0] prod_slot_i,
    input matrix_e prod_matrix_i,
    output logic prod_add_o,
    output logic prod_direct_o,
    output logic [LaneBits-1:0] prod_lane_o,
    input logic open_i,
    input logic [SlotBits-1:0] open_slot_i,
    input logic [Slots-1:0] live_i,
    input logic active_i,
    output logic [Slots-1:0] settled_o,
    output logic merge_o,
    output logic [SlotBits-1:0] merge_slot_o,
    output matrix_e merge_matrix_o,
    output logic [LaneBits-1:0] merge_dest_o,
    output logic [LaneBits-1:0] merge_src_o,
    input logic release_req_i,
    input logic [SlotBits-1:0] head_slot_i,
    output logic release_go_o,
    output logic [NumMatrices-1:0] release_lane_valid_o,
    output logic [NumMatrices-1:0][LaneBits-1:0] release_lane_o,
    input logic wb_valid_i,
    input logic [SlotBits-1:0] wb_slot_i,
    input matrix_e wb_matrix_i,
    input logic [LaneBits-1:0] wb_lane_i
);

  ksv_acc_lanes #(
      .Slots(Params.slots),
      .Lanes(Params.lanes)
  ) u_module (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .prod_valid_i(prod_valid_i),
      .prod_slot_i(prod_slot_i),
      .prod_matrix_i(prod_matrix_i),
      .prod_add_o(prod_add_o),
      .prod_direct_o(prod_direct_o),
      .prod_lane_o(prod_lane_o),
      .open_i(open_i),
      .open_slot_i(open_slot_i),
      .live_i(live_i),
      .active_i(active_i),
      .settled_o(settled_o),
      .merge_o(merge_o),
      .merge_slot_o(merge_slot_o),
      .merge_matrix_o(merge_matrix_o),
      .merge_dest_o(merge_dest_o),
      .merge_src_o(merge_src_o),
      .release_req_i(release_req_i),
      .head_slot_i(head_slot_i),
      .release_go_o(release_go_o),
      .release_lane_valid_o(release_lane_valid_o),
      .release_lane_o(release_lane_o),
      .wb_valid_i(wb_valid_i),
      .wb_slot_i(wb_slot_i),
      .wb_matrix_i(wb_matrix_i),
      .wb_lane_i(wb_lane_i)
  );

endmodule
