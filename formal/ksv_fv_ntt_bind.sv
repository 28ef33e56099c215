// Binds the NTT formal checkers into every burst walk, released queue and register block of the testbench that compiles this file.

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

// REGISTER BLOCK QUEUES
bind ksv_ntt_regs ksv_fv_ntt_regs_check #(
  .JobDepth   (JobDepth),
  .NumContexts(NumContexts)
) u_fv_ntt_regs_check (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .psel_i        (apb_req_i.psel),
  .penable_i     (apb_req_i.penable),
  .pwrite_i      (apb_req_i.pwrite),
  .paddr_i       (apb_req_i.paddr),
  .pwdata_i      (apb_req_i.pwdata),
  .pstrb_i       (apb_req_i.pstrb),
  .prdata_i      (apb_rsp_o.prdata),
  .pslverr_i     (apb_rsp_o.pslverr),
  .irq_i         (irq_o),
  .staged_i      (staged),
  .staged_ctx_i  (contexts[CtxBits'(staged.context_idx)]),
  .job_i         (job_o),
  .job_valid_i   (job_valid_o),
  .job_ready_i   (job_ready_i),
  .record_i      (record_i),
  .record_valid_i(record_valid_i)
);
