// Binds the NTT formal checkers into every burst walk and released queue of the testbench that compiles this file.

// BURST WALK
bind ksv_ntt_bursts ksv_fv_bursts_check #(
  .Held (3),
  .Bound(2)
) u_fv_bursts_check (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .clear_i       (clear_i),
  .accept_i      (cmd_valid_i && cmd_ready_o),
  .cmd_i         (cmd_i),
  .burst_cmd_i   (burst_cmd_o),
  .burst_addr_i  (burst_addr_o),
  .burst_over_i  (burst_over_o),
  .burst_len_i   (burst_len_o),
  .burst_seg_i   (burst_seg_o),
  .burst_beat_i  (burst_beat_o),
  .burst_vector_i(burst_vector_o),
  .burst_last_i  (burst_last_o),
  .burst_valid_i (burst_valid_o),
  .burst_ready_i (burst_ready_i),
  .idle_i        (idle_o)
);

// RELEASED QUEUE
bind ksv_ntt_queue ksv_fv_queue_check #(
  .Width(Width),
  .Depth(Depth),
  .Bound(2)
) u_fv_queue_check (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .clear_i        (clear_i),
  .push_i         (push_i),
  .push_data_i    (push_data_i),
  .release_i      (release_i),
  .release_count_i(release_count_i),
  .out_i          (out_o),
  .out_valid_i    (out_valid_o),
  .out_ready_i    (out_ready_i),
  .empty_i        (empty_o)
);
