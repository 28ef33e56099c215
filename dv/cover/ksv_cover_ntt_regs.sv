module ksv_cover_ntt_regs (
  input logic clk_i,
  input logic rst_ni,
  input logic job_queue_full,
  input logic push_refused,
  input logic push_refused_at_pop,
  input logic push_during_job,
  input logic cmp_queue_full,
  input logic pop_waits_for_room,
  input logic pop_refused,
  input logic context_refused,
  input logic flush_queued,
  input logic disabled_queued,
  input logic abort_other_job,
  input logic abort_no_job,
  input logic irq
);

  // QUEUES
  cov_ntt_job_queue_full:   cover property (@(posedge clk_i) disable iff (!rst_ni) job_queue_full);
  cov_ntt_push_refused:     cover property (@(posedge clk_i) disable iff (!rst_ni) push_refused);
  cov_ntt_push_refused_at_pop: cover property (@(posedge clk_i) disable iff (!rst_ni)
    push_refused_at_pop);
  cov_ntt_push_during_job:  cover property (@(posedge clk_i) disable iff (!rst_ni) push_during_job);
  cov_ntt_cmp_queue_full:   cover property (@(posedge clk_i) disable iff (!rst_ni) cmp_queue_full);
  cov_ntt_job_waits_for_record_room: cover property (@(posedge clk_i) disable iff (!rst_ni)
    pop_waits_for_room);
  cov_ntt_pop_refused:      cover property (@(posedge clk_i) disable iff (!rst_ni) pop_refused);

  // CONTROL
  cov_ntt_context_refused:  cover property (@(posedge clk_i) disable iff (!rst_ni) context_refused);
  cov_ntt_flush_queued:     cover property (@(posedge clk_i) disable iff (!rst_ni) flush_queued);
  cov_ntt_disabled_queued:  cover property (@(posedge clk_i) disable iff (!rst_ni) disabled_queued);
  cov_ntt_abort_other_job:  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_other_job);
  cov_ntt_abort_no_job:     cover property (@(posedge clk_i) disable iff (!rst_ni) abort_no_job);
  cov_ntt_irq:              cover property (@(posedge clk_i) disable iff (!rst_ni) irq);

endmodule

bind ksv_ntt_regs ksv_cover_ntt_regs u_cover (
  .clk_i              (clk_i),
  .rst_ni             (rst_ni),
  .job_queue_full     (queue_full),
  .push_refused       (push_refused),
  .push_refused_at_pop(push_refused && queue_pop),
  .push_during_job    (queue_push && running),
  .cmp_queue_full     (!cmp_room),
  .pop_waits_for_room ((hand_q == HandIdle) && enable_q && (queue_count_q != '0) && !cmp_room),
  .pop_refused        (pop_refused),
  .context_refused    (ctx_refused),
  .flush_queued       (flush_req && (queue_count_q != '0)),
  .disabled_queued    ((hand_q == HandIdle) && !enable_q && (queue_count_q != '0)),
  .abort_other_job    (abort_req_q && running && (abort_job_q != job_q.desc.job_id)),
  .abort_no_job       (abort_req_q && !running),
  .irq                (irq_q)
);
