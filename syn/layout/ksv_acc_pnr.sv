// Layout wrapper of ksv_acc in a reduced configuration of the full or lite build.
module ksv_acc_pnr
  import ksv_pkg::*;
#(
    parameter bit Lite = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input ksv_job_t job_i,
    input logic job_start_i,
    input row_t kill_row_i,
    input logic abort_i,
    input ksv_row_open_t row_open_i,
    input logic row_open_valid_i,
    output logic row_open_ready_o,
    input ksv_count_t count_i,
    input logic count_valid_i,
    input logic small_valid_i,
    input elem_t small_value_i,
    input ksv_mul_meta_t small_meta_i,
    input logic mont_valid_i,
    input elem_t mont_value_i,
    input ksv_mul_meta_t mont_meta_i,
    output logic small_credit_o,
    output logic mont_credit_o,
    output ksv_row_out_t row_o,
    output logic row_push_o,
    input logic row_room_i,
    output row_t head_o,
    output ksv_err_t err_o,
    output logic idle_o
);

  localparam ksv_cfg_t Cfg = ksv_acc_layout_pkg::acc_layout_cfg(Lite);

  ksv_acc #(
      .Cfg(Cfg),
      .RamFlopMaxBits(ksv_acc_layout_pkg::AccRamFlopMaxBits)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_i(job_i),
      .job_start_i(job_start_i),
      .kill_row_i(kill_row_i),
      .abort_i(abort_i),
      .row_open_i(row_open_i),
      .row_open_valid_i(row_open_valid_i),
      .row_open_ready_o(row_open_ready_o),
      .count_i(count_i),
      .count_valid_i(count_valid_i),
      .small_valid_i(small_valid_i),
      .small_value_i(small_value_i),
      .small_meta_i(small_meta_i),
      .mont_valid_i(mont_valid_i),
      .mont_value_i(mont_value_i),
      .mont_meta_i(mont_meta_i),
      .small_credit_o(small_credit_o),
      .mont_credit_o(mont_credit_o),
      .row_o(row_o),
      .row_push_o(row_push_o),
      .row_room_i(row_room_i),
      .head_o(head_o),
      .err_o(err_o),
      .idle_o(idle_o)
  );

endmodule
