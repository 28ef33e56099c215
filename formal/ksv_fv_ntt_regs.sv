// Formal harness of the NTT register block's job queue, completion queue and interrupt causes.
module ksv_fv_ntt_regs
  import ksv_ntt_pkg::*;
#(
  parameter  int unsigned JobDepth     = 2,
  parameter  int unsigned NumContexts  = 2,
  parameter  bit          ProveJobs    = 1'b1,
  parameter  bit          ProveRecords = 1'b1,
  parameter  bit          Strengthen   = 1'b1,  // assertions that only serve the induction
  localparam int unsigned CtxBits      = (NumContexts > 1) ? $clog2(NumContexts) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                   psel_i,
  input logic                   penable_i,
  input logic                   pwrite_i,
  input logic [ApbAddrBits-1:0] paddr_i,
  input logic [ApbDataBits-1:0] pwdata_i,
  input logic [            3:0] pstrb_i,
  input logic [            2:0] pprot_i,

  input logic job_ready_i,

  input ksv_ntt_record_t record_i,
  input logic            record_valid_i
);

  function automatic ksv_ntt_cfg_t config_of();
    ksv_ntt_cfg_t cfg = KsvNttCfg;
    cfg.JobDepth    = JobDepth;
    cfg.NumContexts = NumContexts;
    return cfg;
  endfunction

  localparam ksv_ntt_cfg_t Cfg = config_of();

  // DUT
  ksv_pkg::apb_req_t apb_req;
  ksv_pkg::apb_rsp_t apb_rsp;
  logic              irq;
  ksv_ntt_job_t      job;
  logic              job_valid;
  logic              abort;

  always_comb begin
    apb_req         = '0;
    apb_req.psel    = psel_i;
    apb_req.penable = penable_i;
    apb_req.pwrite  = pwrite_i;
    apb_req.paddr   = paddr_i;
    apb_req.pwdata  = pwdata_i;
    apb_req.pstrb   = pstrb_i;
    apb_req.pprot   = pprot_i;
  end

  ksv_ntt_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .apb_req_i     (apb_req),
    .apb_rsp_o     (apb_rsp),
    .irq_o         (irq),
    .job_o         (job),
    .job_valid_o   (job_valid),
    .job_ready_i   (job_ready_i),
    .abort_o       (abort),
    .record_i      (record_i),
    .record_valid_i(record_valid_i),
    .perf_i        ('0)
  );

  // CHECKER
  ksv_fv_ntt_regs_check #(
    .JobDepth    (JobDepth),
    .NumContexts (NumContexts),
    .ProveJobs   (ProveJobs),
    .ProveRecords(ProveRecords)
  ) u_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .prdata_i      (apb_rsp.prdata),
    .pslverr_i     (apb_rsp.pslverr),
    .irq_i         (irq),
    .staged_i      (u_regs.staged),
    .staged_ctx_i  (u_regs.contexts[CtxBits'(u_regs.staged.context_idx)]),
    .job_i         (job),
    .job_valid_i   (job_valid),
    .job_ready_i   (job_ready_i),
    .record_i      (record_i),
    .record_valid_i(record_valid_i)
  );

  // RESET
  // The run starts in reset and never returns to it.
`ifdef FORMAL
  logic started_q;

  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ENVIRONMENT
  // The host keeps to APB4 with the access phase right after the setup
  // phase, because PREADY is always high. The sequencer writes one record
  // for each job it took, in any cycle after the take.
  logic                   setup_q;
  logic [ApbAddrBits-1:0] paddr_q;
  logic                   pwrite_q;
  logic [ApbDataBits-1:0] pwdata_q;
  logic [            3:0] pstrb_q;

  always_ff @(posedge clk_i) begin
    setup_q  <= psel_i && !penable_i;
    paddr_q  <= paddr_i;
    pwrite_q <= pwrite_i;
    pwdata_q <= pwdata_i;
    pstrb_q  <= pstrb_i;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!(psel_i && penable_i) || setup_q);
      if (setup_q) begin
        assume (psel_i && penable_i);
        assume (paddr_i == paddr_q && pwrite_i == pwrite_q && pwdata_i == pwdata_q &&
                pstrb_i == pstrb_q);
      end
      assume (!record_valid_i || u_check.started_q);
    end
  end

  // REACHABILITY
  logic push_setup;
  logic pop_setup;

  assign push_setup = u_check.push_req;
  assign pop_setup  = u_check.pop_req;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // a push refused by a full queue while a job leaves it
      cover (push_setup && 32'(u_check.queued_count_q) == JobDepth && u_check.leave);
      // a push accepted in the cycle a job leaves
      cover (u_check.push_ok && u_check.leave);
      // a full completion queue, and a pop meeting a record
      cover (32'(u_check.record_count_q) == JobDepth);
      cover (u_check.pop_ok && record_valid_i && record_i.status != NttStatusOk);
      // a refused pop meeting a record
      cover (pop_setup && !u_check.pop_ok && record_valid_i);
      // a record meeting the clear of its own cause
      cover (record_valid_i && u_check.irq_clear[0] && u_check.irq_status_q[0]);
      // a flush that removes queued jobs while one leaves
      cover (u_check.flush && u_check.leave && u_check.queued_count_q > 1);
      // both job queue pointers wrapped with jobs queued
      cover (u_regs.queue_rd_ptr_q == '0 && u_regs.queue_wr_ptr_q == '0 &&
             u_check.queued_count_q != '0 && u_check.started_q);
      // the offer held by the sequencer
      cover (job_valid && !job_ready_i && u_check.queued_count_q != '0);
    end
  end
`endif

  // STRENGTHENING
  // The job queue, the hand-off, the completion FIFO and the control flops
  // hold what the shadow state holds, and every context named by a queued or
  // offered job still holds the value it had at the push.
`ifdef FORMAL
  logic [1:0] hand;
  logic       queue_ok;
  logic       records_ok;
  logic       contexts_ok;

  assign hand = u_regs.hand_q;

  // Pointer sums stay below twice the depth
  function automatic int unsigned wrap(int unsigned sum);
    return (sum >= JobDepth) ? sum - JobDepth : sum;
  endfunction

  function automatic logic ctx_known(ksv_ntt_desc_t desc);
    return 32'(desc.context_idx) < NumContexts;
  endfunction

  always_comb begin
    int unsigned slot;
    queue_ok    = 1'b1;
    records_ok  = 1'b1;
    contexts_ok = 1'b1;
    for (int i = 0; i < JobDepth; i++) begin
      slot = wrap(int'(u_regs.queue_rd_ptr_q) + i);
      if (u_regs.queue_valid_q[slot] != (i < int'(u_check.queued_count_q))) begin
        queue_ok = 1'b0;
      end
      if (i < int'(u_check.queued_count_q)) begin
        if (u_regs.u_job_ram.gen_flops.mem_q[slot] != u_check.queued_q[i].desc ||
            u_regs.queue_ctx_q[slot] != u_check.queued_q[i].desc.context_idx) begin
          queue_ok = 1'b0;
        end
        if (ctx_known(u_check.queued_q[i].desc) && u_check.queued_q[i].ctx !=
            u_regs.contexts[CtxBits'(u_check.queued_q[i].desc.context_idx)]) begin
          contexts_ok = 1'b0;
        end
      end
      slot = wrap(int'(u_regs.u_cmp_fifo.rd_ptr_q) + i);
      if (i < int'(u_check.record_count_q) &&
          u_regs.u_cmp_fifo.mem_q[slot] != u_check.records_q[i]) begin
        records_ok = 1'b0;
      end
    end
    if (u_check.flight_valid_q && ctx_known(u_check.flight_q.desc) &&
        u_check.flight_q.ctx != u_regs.contexts[CtxBits'(u_check.flight_q.desc.context_idx)]) begin
      contexts_ok = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && Strengthen) begin
      // job queue
      assert (u_regs.enable_q == u_check.enable_q);
      assert (32'(u_check.queued_count_q) <= JobDepth);
      assert (u_regs.queue_count_q == u_check.queued_count_q);
      assert (32'(u_regs.queue_rd_ptr_q) < JobDepth && 32'(u_regs.queue_wr_ptr_q) < JobDepth);
      assert (32'(u_regs.queue_wr_ptr_q) ==
              wrap(32'(u_regs.queue_rd_ptr_q) + 32'(u_check.queued_count_q)));

      // hand-off
      assert (!(u_check.flight_valid_q && u_check.started_q));
      assert (!u_check.flight_valid_q || u_check.flight_age_q != 2'd0);
      assert ((hand == 2'd0) == !u_check.busy);
      assert ((hand == 2'd1) == (u_check.flight_valid_q && u_check.flight_age_q == 2'd1));
      assert ((hand == 2'd2) == (u_check.flight_valid_q && u_check.flight_age_q == 2'd2));
      assert ((hand == 2'd3) == u_check.started_q);

      // completion queue
      assert (32'(u_check.record_count_q) <= JobDepth);
      assert (!u_check.busy || 32'(u_check.record_count_q) < JobDepth);
      assert (u_regs.u_cmp_fifo.count_q == u_check.record_count_q);
      assert (32'(u_regs.u_cmp_fifo.rd_ptr_q) < JobDepth &&
              32'(u_regs.u_cmp_fifo.wr_ptr_q) < JobDepth);
      assert (32'(u_regs.u_cmp_fifo.wr_ptr_q) ==
              wrap(32'(u_regs.u_cmp_fifo.rd_ptr_q) + 32'(u_check.record_count_q)));
    end

    // descriptors and contexts
    if (rst_ni && Strengthen && ProveJobs) begin
      assert (queue_ok);
      assert (contexts_ok);
      if (u_check.flight_valid_q) begin
        assert (u_regs.run_ctx_q == u_check.flight_q.desc.context_idx);
      end
      if (hand == 2'd1) begin
        assert (u_regs.head_desc == u_check.flight_q.desc);
      end
    end

    // records and causes
    if (rst_ni && Strengthen && ProveRecords) begin
      assert (records_ok);
      assert (u_regs.irq_status_q == u_check.irq_status_q);
      assert (u_regs.irq_enable_q == u_check.irq_enable_q);
      assert (u_regs.irq_q == u_check.irq_q);
    end
  end
`endif

endmodule
