// Layout wrapper of ksv_acc_rows at the parameters it has inside the ksv_acc layout wrapper.
module ksv_acc_rows_pnr
  import ksv_pkg::*;
  import ksv_acc_layout_pkg::*;
#(
    parameter bit Lite = 1'b0,
    localparam acc_module_params_t Params = acc_module_params(Lite),
    localparam int unsigned Slots = Params.slots,
    localparam int unsigned SlotBits = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input row_t num_rows_i,
    input row_t kill_row_i,
    input logic abort_i,
    input row_t released_i,
    input ksv_row_open_t row_open_i,
    input logic row_open_valid_i,
    output logic row_open_ready_o,
    input ksv_count_t count_i,
    input logic count_valid_i,
    input logic issue_i,
    input logic [SlotBits-1:0] issue_slot_i,
    input matrix_e issue_matrix_i,
    input logic [Slots-1:0] settled_i,
    input logic out_space_i,
    output logic release_req_o,
    input logic release_go_i,
    output logic [SlotBits-1:0] head_slot_o,
    output row_t head_o,
    output logic open_o,
    output logic [SlotBits-1:0] open_slot_o,
    output logic [Slots-1:0] live_o,
    output logic active_o,
    output logic ring_idle_o,
    output logic aborted_o,
    output ksv_err_t err_o
);

  ksv_acc_rows #(
      .Slots(Params.slots),
      .PendingBits(Params.pending_bits)
  ) u_module (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_start_i(job_start_i),
      .num_rows_i(num_rows_i),
      .kill_row_i(kill_row_i),
      .abort_i(abort_i),
      .released_i(released_i),
      .row_open_i(row_open_i),
      .row_open_valid_i(row_open_valid_i),
      .row_open_ready_o(row_open_ready_o),
      .count_i(count_i),
      .count_valid_i(count_valid_i),
      .issue_i(issue_i),
      .issue_slot_i(issue_slot_i),
      .issue_matrix_i(issue_matrix_i),
      .settled_i(settled_i),
      .out_space_i(out_space_i),
      .release_req_o(release_req_o),
      .release_go_i(release_go_i),
      .head_slot_o(head_slot_o),
      .head_o(head_o),
      .open_o(open_o),
      .open_slot_o(open_slot_o),
      .live_o(live_o),
      .active_o(active_o),
      .ring_idle_o(ring_idle_o),
      .aborted_o(aborted_o),
      .err_o(err_o)
  );

endmodule
