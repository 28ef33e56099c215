// Job sequencer: start, kill-row tracking, end detection and completion records.
module ksv_regs_seq
  import ksv_pkg::*;
  import ksv_regs_pkg::*;
#(
    parameter ksv_cfg_t Cfg = KsvFullCfg,
    localparam int unsigned CtxBits = (Cfg.NumContexts > 1) ? $clog2(Cfg.NumContexts) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Queues and control
    input logic enable_i,
    input logic abort_req_i,
    input job_id_t abort_job_i,  // ABORT_JOB of the same write
    input logic job_valid_i,  // job queue not empty
    input logic [CtxBits-1:0] job_ctx_i,  // context of the head job
    input logic cmp_room_i,  // completion queue not full
    output logic job_pop_o,  // reads the head descriptor
    input ksv_desc_t desc_i,  // descriptor, the cycle after the pop
    input ksv_context_t contexts_i[Cfg.NumContexts],

    // Job control
    output ksv_job_t               job_o,
    output logic                   job_start_o,
    output row_t                   kill_row_o,
    output logic                   abort_o,
    output logic                   busy_o,
    output logic     [CtxBits-1:0] run_ctx_o,
    output logic                   perf_clear_o,
    output logic                   perf_count_o,

    // Unit reports
    input ksv_err_t   struct_err_i,
    input ksv_err_t   coef_err_i,
    input ksv_err_t   gather_err_i,
    input ksv_err_t   acc_err_i,
    input logic       struct_idle_i,
    input logic       coef_idle_i,
    input logic       gather_idle_i,
    input logic       acc_idle_i,
    input logic       out_idle_i,
    input row_t       acc_head_i,
    input ksv_check_t check_i,

    // Completion record
    output cmp_rec_t record_o,
    output logic     record_valid_o
);

  localparam int unsigned NumReporters = 4;
  localparam int unsigned AgeBits = 2;
  localparam logic [AgeBits-1:0] EndAge = 2'd2;

  typedef enum logic [2:0] {
    SeqIdle,
    SeqFetch,  // descriptor read from the job queue
    SeqSetup,  // job_o holds the new job
    SeqStart,  // job_start_o
    SeqRun,
    SeqDone    // completion record written
  } seq_state_e;

  seq_state_e                    state_q;
  seq_state_e                    state_d;
  ksv_job_t                      job_q;
  logic       [     CtxBits-1:0] run_ctx_q;
  logic                          abort_pend_q;
  logic                          abort_q;
  logic       [     AgeBits-1:0] age_q;
  logic                          idle_q;
  logic                          idle_qq;
  row_t                          head_q;
  ksv_check_t                    check_q;
  logic                          job_end;

  // Error record of the running job
  row_t                          kill_q;
  logic                          err_valid_q;
  status_e                       err_code_q;
  ksv_err_t                      report_q     [NumReporters];
  logic       [NumReporters-1:0] report_win;

  // STATE MACHINE
  assign job_end = (state_q == SeqRun) && (age_q >= EndAge) && idle_q && idle_qq &&
                   (head_q >= kill_q);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SeqIdle:  if (enable_i && job_valid_i && cmp_room_i) state_d = SeqFetch;
      SeqFetch: state_d = SeqSetup;
      SeqSetup: state_d = SeqStart;
      SeqStart: state_d = SeqRun;
      SeqRun:   if (job_end) state_d = SeqDone;
      SeqDone:  state_d = SeqIdle;
      default:  state_d = SeqIdle;
    endcase
  end

  assign job_pop_o = (state_q == SeqIdle) && (state_d == SeqFetch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SeqIdle;
      run_ctx_q <= '0;
      job_q     <= '0;
      age_q     <= '0;
    end else begin
      state_q <= state_d;
      if (job_pop_o) begin
        run_ctx_q <= job_ctx_i;
      end
      if (state_q == SeqFetch) begin
        job_q.desc <= desc_i;
        job_q.ctx  <= contexts_i[run_ctx_q];
      end
      if (state_q == SeqStart) begin
        age_q <= '0;
      end else if (age_q != EndAge) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // ABORT
  // The job id is compared in the cycle of the write, against the job that
  // holds the sequencer then. In SeqFetch that job is still on the queue
  // output. An abort that hits a job being launched waits for its first run
  // cycle, because ksv_acc clears its state on job_start. Past the end of the
  // job nothing is sent, so a pulse can never reach the next job.
  job_id_t run_id;
  logic    abort_hit;

  assign run_id = (state_q == SeqFetch) ? desc_i.job_id : job_q.desc.job_id;
  assign abort_hit = abort_req_i && (abort_job_i == run_id) &&
                     (state_q inside {SeqFetch, SeqSetup, SeqStart, SeqRun});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_pend_q <= 1'b0;
      abort_q      <= 1'b0;
    end else begin
      abort_q <= (state_q == SeqRun) && !job_end && (abort_hit || abort_pend_q);
      if (state_q inside {SeqFetch, SeqSetup, SeqStart}) begin
        abort_pend_q <= abort_pend_q || abort_hit;
      end else begin
        abort_pend_q <= 1'b0;
      end
    end
  end

  // END DETECTION SAMPLES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q  <= 1'b0;
      idle_qq <= 1'b0;
      head_q  <= '0;
      check_q <= '0;
    end else begin
      idle_q  <= struct_idle_i && coef_idle_i && gather_idle_i && acc_idle_i && out_idle_i;
      idle_qq <= idle_q;
      head_q  <= acc_head_i;
      check_q <= check_i;
    end
  end

  // KILL ROW
  // Reports are registered, then all pairs are compared in one cycle. Ties
  // between units go to the lower index: struct, coef, gather, acc.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumReporters; i++) begin
        report_q[i] <= '0;
      end
    end else begin
      report_q[0] <= struct_err_i;
      report_q[1] <= coef_err_i;
      report_q[2] <= gather_err_i;
      report_q[3] <= acc_err_i;
    end
  end

  always_comb begin
    for (int i = 0; i < NumReporters; i++) begin
      report_win[i] = report_q[i].valid && (report_q[i].row < kill_q);
      for (int j = 0; j < NumReporters; j++) begin
        if (j < i) begin
          report_win[i] &= !report_q[j].valid || (report_q[i].row < report_q[j].row);
        end else if (j > i) begin
          report_win[i] &= !report_q[j].valid || (report_q[i].row <= report_q[j].row);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q      <= '0;
      err_valid_q <= 1'b0;
      err_code_q  <= StatusOk;
    end else if (state_q == SeqFetch) begin
      kill_q      <= desc_i.num_rows;
      err_valid_q <= 1'b0;
      err_code_q  <= StatusOk;
    end else if (state_q == SeqRun) begin
      for (int i = 0; i < NumReporters; i++) begin
        if (report_win[i]) begin
          kill_q      <= report_q[i].row;
          err_valid_q <= 1'b1;
          err_code_q  <= report_q[i].code;
        end
      end
    end
  end

  // OUTPUTS
  assign job_o          = job_q;
  assign job_start_o    = (state_q == SeqStart);
  assign kill_row_o     = kill_q;
  assign abort_o        = abort_q;
  assign busy_o         = (state_q != SeqIdle);
  assign run_ctx_o      = run_ctx_q;
  assign perf_clear_o   = (state_q == SeqFetch);
  assign perf_count_o   = (state_q inside {SeqStart, SeqRun, SeqDone});
  assign record_valid_o = (state_q == SeqDone);

  always_comb begin
    record_o            = '0;
    record_o.job_id     = job_q.desc.job_id;
    record_o.status     = err_valid_q ? err_code_q : StatusOk;
    record_o.row        = err_valid_q ? kill_q : '0;
    record_o.check_en   = job_q.desc.check_en && Cfg.SatChecker;
    record_o.check_fail = record_o.check_en && check_q.valid;
    record_o.check_row  = record_o.check_fail ? check_q.row : '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_kill_monotonic;
    @(posedge clk_i) disable iff (!rst_ni)
      (state_q inside {SeqSetup, SeqStart, SeqRun, SeqDone}) |=> (kill_q <= $past(
        kill_q
    ));
  endproperty
  assert property (p_kill_monotonic);

  property p_kill_bound;
    @(posedge clk_i) disable iff (!rst_ni)
      (state_q inside {SeqStart, SeqRun, SeqDone}) |-> (kill_q <= job_q.desc.num_rows);
  endproperty
  assert property (p_kill_bound);

  property p_job_stable;
    @(posedge clk_i) disable iff (!rst_ni) (state_q inside {SeqStart, SeqRun, SeqDone}) |=> $stable(
        job_q
    );
  endproperty
  assert property (p_job_stable);

  property p_one_winner;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        report_win
    );
  endproperty
  assert property (p_one_winner);

  property p_record_room;
    @(posedge clk_i) disable iff (!rst_ni) record_valid_o |-> cmp_room_i;
  endproperty
  assert property (p_record_room);

  property p_abort_in_run;
    @(posedge clk_i) disable iff (!rst_ni) abort_o |-> (state_q == SeqRun);
  endproperty
  assert property (p_abort_in_run);
`endif

endmodule
