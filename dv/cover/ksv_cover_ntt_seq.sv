module ksv_cover_ntt_seq
  import ksv_ntt_pkg::*;
(
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic                        job_start,
  input logic [2:0]                  num_passes,
  input logic                        tile_issue,
  input logic                        per_vector,
  input count_t                      num_segs,
  input vector_t                     vector_step,
  input logic                        record_valid,
  input ksv_ntt_record_t             record,
  input logic                        live,
  input logic                        event_seen,
  input logic                        event_now,
  input logic                        pick_read,
  input logic                        pick_write,
  input logic                        pick_abort,
  input ksv_ntt_event_t              read_event,
  input ksv_ntt_event_t              write_event,
  input logic                        abort_candidate,
  input logic                        abort_pending,   // abort of the running job, one cycle late
  input logic                        abort_held,      // abort that came before the job was live
  input logic                        abort_in,
  input buf_phase_e [NumBuffers-1:0] phase,
  input logic                        barrier_wait,
  input logic                        store_idle,
  input logic                        last_aw_done,
  input logic                        all_stored,
  input logic                        acked,
  input logic [11:0]                 open_tiles,
  input logic [1:0]                  lane_tiles,
  input logic                        table_wait
);

  logic any_load;
  logic any_compute;
  logic any_store;
  logic any_free;
  logic abort_event;
  logic both_errors;
  logic abort_ignored;

  always_comb begin
    any_load    = 1'b0;
    any_compute = 1'b0;
    any_store   = 1'b0;
    any_free    = 1'b0;
    for (int b = 0; b < NumBuffers; b++) begin
      any_load    |= (phase[b] == BufLoad);
      any_compute |= (phase[b] == BufCompute);
      any_store   |= (phase[b] == BufStore);
      any_free    |= (phase[b] == BufFree);
    end
  end

  assign abort_event   = event_now && pick_abort;
  assign both_errors   = live && !event_seen && read_event.valid && write_event.valid;
  assign abort_ignored = abort_pending && live && all_stored && !event_seen;

  // PASS COUNTS
  cov_passes_1: cover property (@(posedge clk_i) disable iff (!rst_ni) job_start && num_passes == 3'd1);
  cov_passes_2: cover property (@(posedge clk_i) disable iff (!rst_ni) job_start && num_passes == 3'd2);
  cov_passes_3: cover property (@(posedge clk_i) disable iff (!rst_ni) job_start && num_passes == 3'd3);
  cov_passes_4: cover property (@(posedge clk_i) disable iff (!rst_ni) job_start && num_passes == 3'd4);

  // VECTORS PACKED IN A TILE
  cov_packed_tile: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tile_issue && per_vector && (num_segs > 1) && (32'(num_segs) == 32'(vector_step)));
  cov_packed_rest: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tile_issue && per_vector && (num_segs > 1) && (32'(num_segs) < 32'(vector_step)));
  cov_packed_rest_one: cover property (@(posedge clk_i) disable iff (!rst_ni)
    tile_issue && per_vector && (num_segs == 1) && (vector_step > 1));

  // STATUS CODES
  cov_status_ok: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && record.status == NttStatusOk);
  cov_status_aborted: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && record.status == NttStatusAborted);
  cov_status_bad_descriptor: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && record.status == NttStatusBadDescriptor);
  cov_status_address_range: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && record.status == NttStatusAddressRange);
  cov_status_read_slverr: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && record.status == NttStatusReadError && record.resp == AxiRespSlverr);
  cov_status_read_decerr: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && record.status == NttStatusReadError && record.resp == AxiRespDecerr);
  cov_status_write_slverr: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && record.status == NttStatusWriteError && record.resp == AxiRespSlverr);
  cov_status_write_decerr: cover property (@(posedge clk_i) disable iff (!rst_ni)
    record_valid && record.status == NttStatusWriteError && record.resp == AxiRespDecerr);
  cov_range_on_read: cover property (@(posedge clk_i) disable iff (!rst_ni)
    event_now && pick_read && read_event.code == NttStatusAddressRange);
  cov_range_on_write: cover property (@(posedge clk_i) disable iff (!rst_ni)
    event_now && pick_write && write_event.code == NttStatusAddressRange);

  // ABORT BY SEQUENCER PHASE
  cov_abort_before_live: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_event && abort_held);
  cov_abort_loading: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_event && any_load && !any_compute && !any_store);
  cov_abort_computing: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_event && any_compute && !any_store);
  cov_abort_storing: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_event && (any_store || !store_idle));
  cov_abort_at_barrier: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_event && barrier_wait);

  // ABORT AROUND THE LAST AW AND THE LAST RESPONSE
  cov_abort_at_last_aw: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_event && last_aw_done);
  cov_abort_after_last_aw: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_ignored && (open_tiles != 0) && !acked);
  cov_abort_at_last_response: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_ignored && acked && (open_tiles == 1));
  cov_abort_after_last_response: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_ignored && (open_tiles == 0));
  cov_abort_in_record_cycle: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_in && record_valid);

  // EVENTS IN ONE CYCLE
  cov_both_ports_error: cover property (@(posedge clk_i) disable iff (!rst_ni) both_errors);
  cov_both_ports_read_first: cover property (@(posedge clk_i) disable iff (!rst_ni)
    both_errors && pick_read);
  cov_both_ports_write_first: cover property (@(posedge clk_i) disable iff (!rst_ni)
    both_errors && pick_write);
  cov_three_events: cover property (@(posedge clk_i) disable iff (!rst_ni)
    both_errors && abort_candidate);
  cov_error_before_abort: cover property (@(posedge clk_i) disable iff (!rst_ni)
    event_now && abort_candidate && !pick_abort);
  cov_abort_before_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
    abort_event && (read_event.valid || write_event.valid));

  // BUFFERS AND LANES
  cov_buffers_all_busy: cover property (@(posedge clk_i) disable iff (!rst_ni)
    live && !event_seen && !any_free);
  cov_barrier_wait: cover property (@(posedge clk_i) disable iff (!rst_ni)
    live && !event_seen && barrier_wait);
  cov_lanes_wait_load: cover property (@(posedge clk_i) disable iff (!rst_ni)
    live && !event_seen && (lane_tiles == 0) && any_load && !any_compute);
  cov_lanes_wait_table: cover property (@(posedge clk_i) disable iff (!rst_ni)
    live && !event_seen && table_wait);
  cov_lanes_two_tiles: cover property (@(posedge clk_i) disable iff (!rst_ni)
    live && (lane_tiles == 2));

endmodule

bind ksv_ntt_seq ksv_cover_ntt_seq u_cover (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .job_start      (start_q),
  .num_passes     (plan_q.split.num_passes),
  .tile_issue     (ld_issue),
  .per_vector     (gen_ld.per_vector),
  .num_segs       (gen_ld.num_segs),
  .vector_step    (vector_step_q),
  .record_valid   (record_valid_o),
  .record         (record_o),
  .live           (live),
  .event_seen     (event_seen_q),
  .event_now      (event_now),
  .pick_read      (pick_ld),
  .pick_write     (pick_st),
  .pick_abort     (pick_abort),
  .read_event     (ld_event_i),
  .write_event    (st_event_i),
  .abort_candidate(abort_candidate),
  .abort_pending  (abort_q),
  .abort_held     (abort_hold_q && !abort_q),
  .abort_in       (abort_i),
  .phase          (phase_q),
  .barrier_wait   (gen_valid && gen_barrier && !barrier_clear),
  .store_idle     (st_idle_i),
  .last_aw_done   (st_aw_done_i && u_stored.job_last_o),
  .all_stored     (all_stored),
  .acked          (st_acked_i),
  .open_tiles     (open_q),
  .lane_tiles     (lane_tiles_q),
  .table_wait     ((phase_q[compute_ptr_q] == BufCompute) && !bf_sent_q[compute_ptr_q]
                   && !bf_cmd_valid_o && !tw_table_ready_i)
);
