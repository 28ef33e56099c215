module ksv_cover_regs (
  input logic clk_i,
  input logic rst_ni,
  input logic job_queue_full,
  input logic push_refused,
  input logic cmp_queue_full
);

  // QUEUES FULL
  cov_job_queue_full: cover property (@(posedge clk_i) disable iff (!rst_ni) job_queue_full);
  cov_push_refused:   cover property (@(posedge clk_i) disable iff (!rst_ni) push_refused);
  cov_cmp_queue_full: cover property (@(posedge clk_i) disable iff (!rst_ni) cmp_queue_full);

endmodule

module ksv_cover_regs_seq
  import ksv_pkg::*;
(
  input logic    clk_i,
  input logic    rst_ni,
  input logic    job_start,
  input logic    check_en,
  input logic    mont_domain,
  input row_t    num_rows,
  input row_t    kill_row,
  input logic    abort,
  input logic    record_valid,
  input status_e record_status,
  input row_t    record_row,
  input logic    record_check_fail,
  input logic    [4:0] unit_idle    // struct, coef, gather, acc, out
);

  logic first_kill;
  logic abort_start;
  logic running_q;  // from job start to the completion record
  logic killed_q;   // kill row already below the row count
  logic abort_q;
  logic at_row0;
  logic at_last;
  logic at_mid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      killed_q  <= 1'b0;
      abort_q   <= 1'b0;
    end else begin
      running_q <= job_start || (running_q && !record_valid);
      killed_q  <= running_q && (kill_row < num_rows);
      abort_q   <= abort;
    end
  end

  assign first_kill  = running_q && (kill_row < num_rows) && !killed_q;
  assign abort_start = abort && !abort_q;
  assign at_row0     = (record_row == '0);
  assign at_last     = (record_row == num_rows - 1'b1) && (num_rows > 1);
  assign at_mid      = (record_row != '0) && (record_row < num_rows - 1'b1);

  // STATUS CODES BY ROW
  // Written out per code, because Verilator counts a cover in a generate loop once
  cov_column_range_row0: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusColumnRange) && at_row0);
  cov_column_range_mid: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusColumnRange) && at_mid);
  cov_column_range_last: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusColumnRange) && at_last);

  cov_pointer_order_row0: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusPointerOrder) && at_row0);
  cov_pointer_order_mid: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusPointerOrder) && at_mid);
  cov_pointer_order_last: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusPointerOrder) && at_last);

  cov_table_range_row0: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusTableRange) && at_row0);
  cov_table_range_mid: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusTableRange) && at_mid);
  cov_table_range_last: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusTableRange) && at_last);

  cov_struct_slverr_row0: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusStructSlverr) && at_row0);
  cov_struct_slverr_mid: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusStructSlverr) && at_mid);
  cov_struct_slverr_last: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusStructSlverr) && at_last);

  cov_struct_decerr_row0: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusStructDecerr) && at_row0);
  cov_struct_decerr_mid: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusStructDecerr) && at_mid);
  cov_struct_decerr_last: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusStructDecerr) && at_last);

  cov_table_slverr_row0: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusTableSlverr) && at_row0);
  cov_table_slverr_mid: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusTableSlverr) && at_mid);
  cov_table_slverr_last: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusTableSlverr) && at_last);

  cov_table_decerr_row0: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusTableDecerr) && at_row0);
  cov_table_decerr_mid: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusTableDecerr) && at_mid);
  cov_table_decerr_last: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusTableDecerr) && at_last);

  cov_witness_slverr_row0: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusWitnessSlverr) && at_row0);
  cov_witness_slverr_mid: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusWitnessSlverr) && at_mid);
  cov_witness_slverr_last: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusWitnessSlverr) && at_last);

  cov_witness_decerr_row0: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusWitnessDecerr) && at_row0);
  cov_witness_decerr_mid: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusWitnessDecerr) && at_mid);
  cov_witness_decerr_last: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusWitnessDecerr) && at_last);

  cov_abort_row0: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusAbort) && at_row0);
  cov_abort_mid: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusAbort) && at_mid);
  cov_abort_last: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusAbort) && at_last);

  cov_status_ok: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusOk) && (num_rows != '0));
  cov_status_ok_no_rows: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && (record_status == StatusOk) && (num_rows == '0));

  // KILL AND ABORT WHILE EACH UNIT IS BUSY
  cov_kill_struct_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
    first_kill && !unit_idle[0]);
  cov_abort_struct_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_start && !unit_idle[0]);
  cov_kill_coef_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
    first_kill && !unit_idle[1]);
  cov_abort_coef_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_start && !unit_idle[1]);
  cov_kill_gather_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
    first_kill && !unit_idle[2]);
  cov_abort_gather_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_start && !unit_idle[2]);
  cov_kill_acc_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
    first_kill && !unit_idle[3]);
  cov_abort_acc_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_start && !unit_idle[3]);
  cov_kill_out_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
    first_kill && !unit_idle[4]);
  cov_abort_out_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_start && !unit_idle[4]);

  // WITNESS DOMAINS
  cov_check_mont: cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start && check_en && mont_domain);
  cov_check_standard: cover property (@(posedge clk_i) disable iff (!rst_ni)
    job_start && check_en && !mont_domain);
  cov_record_check_fail: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && check_en && record_check_fail);
  cov_record_check_pass: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && check_en && !record_check_fail && (record_status == StatusOk));

endmodule

bind ksv_regs ksv_cover_regs u_cover (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .job_queue_full(jq_full),
  .push_refused  (push_refused),
  .cmp_queue_full(!cmp_room)
);

bind ksv_regs_seq ksv_cover_regs_seq u_cover (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .job_start        (job_start_o),
  .check_en         (job_o.desc.check_en),
  .mont_domain      (job_o.desc.mont_domain),
  .num_rows         (job_o.desc.num_rows),
  .kill_row         (kill_row_o),
  .abort            (abort_o),
  .record_valid     (record_valid_o),
  .record_status    (record_o.status),
  .record_row       (record_o.row),
  .record_check_fail(record_o.check_fail),
  .unit_idle        ({out_idle_i, acc_idle_i, gather_idle_i, coef_idle_i, struct_idle_i})
);
