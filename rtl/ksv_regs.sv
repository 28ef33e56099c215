// APB4 register block with the job and completion queues and the interrupt line.
module ksv_regs
  import ksv_pkg::*;
  import ksv_regs_pkg::*;
#(
    parameter ksv_cfg_t Cfg       = KsvFullCfg,
    parameter type      apb_req_t = ksv_pkg::apb_req_t,
    parameter type      apb_rsp_t = ksv_pkg::apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */  // PPROT is accepted and ignored
    input  apb_req_t apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    output ksv_job_t job_o,
    output logic     job_start_o,
    output row_t     kill_row_o,
    output logic     abort_o,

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

    input logic perf_nonzero_i,
    input logic perf_wit_read_i,
    input logic perf_cache_lookup_i,
    input logic perf_cache_hit_i,
    input logic perf_cache_merge_i,
    input logic perf_coef_lookup_i,
    input logic perf_coef_miss_i,
    input logic perf_out_stall_i
);

  localparam int unsigned JobDepth = Cfg.JobDepth;
  localparam int unsigned CmpDepth = Cfg.JobDepth;
  localparam int unsigned NumContexts = Cfg.NumContexts;
  localparam int unsigned JobPtrBits = (JobDepth > 1) ? $clog2(JobDepth) : 1;
  localparam int unsigned JobCntBits = $clog2(JobDepth + 1);
  localparam int unsigned CmpCntBits = $clog2(CmpDepth + 1);
  localparam int unsigned CtxBits = (NumContexts > 1) ? $clog2(NumContexts) : 1;
  localparam int unsigned StageBits = $clog2(NumStageWords);
  localparam int unsigned CtxWordBits = $clog2(NumContextWords);
  localparam int unsigned DescBits = $bits(ksv_desc_t);

  localparam reg_data_t CapsValue =
      (reg_data_t'(Cfg.WitnessCache) << CapsWitnessCacheBit) |
      (reg_data_t'(Cfg.SatChecker) << CapsSatCheckerBit) |
      (reg_data_t'(NumContexts) << CapsNumContextsLsb) |
      (reg_data_t'(JobDepth) << CapsJobDepthLsb) |
      (reg_data_t'(CmpDepth) << CapsCmpDepthLsb);

  typedef logic [JobPtrBits-1:0] job_ptr_t;

  // APB DECODE
  // The block decodes and acts in the setup cycle, so PRDATA and PSLVERR of
  // the access phase come from flops and PREADY can stay high.
  reg_addr_t                   addr;
  reg_sel_e                    sel;
  logic      [  StageBits-1:0] stage_idx;
  logic      [    CtxBits-1:0] ctx_idx;
  logic      [CtxWordBits-1:0] ctx_word;
  perf_idx_t                   perf_idx;
  logic                        perf_hi;
  logic                        setup;
  logic                        wr;
  logic                        rd;
  logic                        wr_any;
  reg_data_t                   byte_mask;

  assign addr   = {apb_req_i.paddr[ApbAddrBits-1:2], 2'b00};
  assign setup  = apb_req_i.psel && !apb_req_i.penable;
  assign wr     = setup && apb_req_i.pwrite;
  assign rd     = setup && !apb_req_i.pwrite;
  assign wr_any = wr && (apb_req_i.pstrb != '0);

  always_comb begin
    for (int b = 0; b < ApbDataBits / 8; b++) begin
      byte_mask[8*b+:8] = {8{apb_req_i.pstrb[b]}};
    end
  end

  always_comb begin
    sel       = SelNone;
    stage_idx = '0;
    ctx_idx   = '0;
    ctx_word  = '0;
    perf_idx  = '0;
    perf_hi   = 1'b0;
    if (addr == RegId) begin
      sel = SelId;
    end else if (addr == RegCaps) begin
      sel = SelCaps;
    end else if (addr == RegCtrl) begin
      sel = SelCtrl;
    end else if (addr == RegStatus) begin
      sel = SelStatus;
    end else if (addr == RegIrqStatus) begin
      sel = SelIrqStatus;
    end else if (addr == RegIrqEnable) begin
      sel = SelIrqEnable;
    end else if (addr == RegJobPush) begin
      sel = SelJobPush;
    end else if (addr == RegCmpPop) begin
      sel = SelCmpPop;
    end else if (addr >= RegStageBase && addr < RegStageBase + reg_addr_t'(4 * NumStageWords)) begin
      sel       = SelStage;
      stage_idx = StageBits'((addr - RegStageBase) >> 2);
    end else if (addr[11:8] == RegContextBase[11:8] && 32'(addr[5:2]) < NumContextWords &&
                 32'(addr[7:6]) < NumContexts) begin
      sel      = SelContext;
      ctx_idx  = CtxBits'(addr[7:6]);
      ctx_word = CtxWordBits'(addr[5:2]);
    end else if (addr == RegCmpInfo) begin
      sel = SelCmpInfo;
    end else if (addr == RegCmpRow) begin
      sel = SelCmpRow;
    end else if (addr == RegCmpCheckRow) begin
      sel = SelCmpCheckRow;
    end else if (addr[11:8] == RegPerfBase[11:8] && 32'(addr[7:3]) < NumPerfCounters) begin
      sel      = SelPerf;
      perf_idx = perf_idx_t'(addr[7:3]);
      perf_hi  = addr[2];
    end
  end

  // CONTROL, INTERRUPTS
  logic                       enable_q;
  logic                       abort_req;
  job_id_t                    abort_job;
  logic                       flush_req;
  logic    [NumIrqCauses-1:0] irq_status_q;
  logic    [NumIrqCauses-1:0] irq_enable_q;
  logic    [NumIrqCauses-1:0] irq_set;
  logic    [NumIrqCauses-1:0] irq_clear;
  logic                       irq_q;

  assign abort_req = wr && (sel == SelCtrl) && apb_req_i.pstrb[0] && apb_req_i.pwdata[CtrlAbortBit];
  assign abort_job = apb_req_i.pwdata[CtrlAbortJobLsb+:JobIdBits] &
                     byte_mask[CtrlAbortJobLsb+:JobIdBits];
  assign flush_req = wr && (sel == SelCtrl) && apb_req_i.pstrb[0] && apb_req_i.pwdata[CtrlFlushBit];
  assign irq_clear = (wr && (sel == SelIrqStatus) && apb_req_i.pstrb[0]) ?
                     apb_req_i.pwdata[NumIrqCauses-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (wr && (sel == SelCtrl) && apb_req_i.pstrb[0]) begin
        enable_q <= apb_req_i.pwdata[CtrlEnableBit];
      end
      if (wr && (sel == SelIrqEnable) && apb_req_i.pstrb[0]) begin
        irq_enable_q <= apb_req_i.pwdata[NumIrqCauses-1:0];
      end
      // A cause raised in the cycle of its clear stays set
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  // STAGING DESCRIPTOR
  // Bits outside StageMask are never written and read as 0.
  /* verilator lint_off UNUSEDSIGNAL */  // masked bits are constant and removed in synthesis
  reg_data_t stage_q[NumStageWords];
  /* verilator lint_on UNUSEDSIGNAL */
  ksv_desc_t staged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < NumStageWords; w++) begin
        stage_q[w] <= '0;
      end
    end else if (wr && (sel == SelStage)) begin
      stage_q[stage_idx] <= (stage_q[stage_idx] & ~byte_mask) |
                            (apb_req_i.pwdata & byte_mask & StageMask[stage_idx]);
    end
  end

  // The base bits below each alignment are dropped here, so no unit sees them
  always_comb begin
    staged = '0;
    for (int m = 0; m < NumMatrices; m++) begin
      staged.matrix[m].ptr_base = {
        stage_q[StageWordsPerMatrix*m+StageAPtrHi], stage_q[StageWordsPerMatrix*m+StageAPtrLo]
      } & ~addr_t'(7);
      staged.matrix[m].entry_base = {
        stage_q[StageWordsPerMatrix*m+StageAEntHi], stage_q[StageWordsPerMatrix*m+StageAEntLo]
      } & ~addr_t'(7);
    end
    staged.witness_base = {stage_q[StageWitBaseHi], stage_q[StageWitBaseLo]} & ~addr_t'(63);
    staged.witness_len  = {stage_q[StageWitLenHi][0], stage_q[StageWitLenLo]};
    staged.num_rows     = stage_q[StageNumRows];
    staged.table_base   = {stage_q[StageTabBaseHi], stage_q[StageTabBaseLo]} & ~addr_t'(31);
    staged.table_len    = stage_q[StageTabLen][TableLenBits-1:0];
    staged.context_idx  = stage_q[StageJobCfg][JobCfgContextLsb+:CtxIdxBits];
    staged.mont_domain  = stage_q[StageJobCfg][JobCfgMontBit];
    staged.check_en     = stage_q[StageJobCfg][JobCfgCheckEnBit];
    staged.job_id       = stage_q[StageJobCfg][JobCfgJobIdLsb+:JobIdBits];
  end

  // CONTEXTS
  /* verilator lint_off UNUSEDSIGNAL */  // masked bits are constant and removed in synthesis
  reg_data_t                      ctx_q       [NumContexts] [NumContextWords];
  /* verilator lint_on UNUSEDSIGNAL */
  ksv_context_t                   contexts    [NumContexts];
  logic         [NumContexts-1:0] ctx_named;
  logic                           ctx_refused;

  assign ctx_refused = wr_any && (sel == SelContext) && ctx_named[ctx_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumContexts; c++) begin
        for (int w = 0; w < NumContextWords; w++) begin
          ctx_q[c][w] <= '0;
        end
      end
    end else if (wr_any && (sel == SelContext) && !ctx_named[ctx_idx]) begin
      ctx_q[ctx_idx][ctx_word] <= (ctx_q[ctx_idx][ctx_word] & ~byte_mask) |
                                  (apb_req_i.pwdata & byte_mask & ContextMask[ctx_word]);
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      for (int w = 0; w < ModWords; w++) begin
        contexts[c].modulus[ApbDataBits*w+:ApbDataBits] = ctx_q[c][CtxMod0+w];
      end
      contexts[c].mont_ninv  = {ctx_q[c][CtxNinvHi], ctx_q[c][CtxNinvLo]};
      contexts[c].barrett_mu = {ctx_q[c][CtxMuHi][0], ctx_q[c][CtxMuLo]};
      contexts[c].nbits      = ctx_q[c][CtxNbits][NBitsBits-1:0];
    end
  end

  // JOB QUEUE
  // Descriptors live in a RAM. The context of each queued job is kept in
  // flops as well, because a context write is checked against all of them.
  job_ptr_t                   jq_wr_ptr_q;
  job_ptr_t                   jq_rd_ptr_q;
  logic      [JobCntBits-1:0] jq_count_q;
  logic      [   CtxBits-1:0] jq_ctx_q     [JobDepth];
  logic      [  JobDepth-1:0] jq_valid_q;
  logic                       jq_full;
  logic                       ctx_absent;
  logic                       jq_push;
  logic                       jq_pop;
  logic                       push_refused;
  ksv_desc_t                  head_desc;
  logic                       busy;
  logic      [   CtxBits-1:0] run_ctx;

  function automatic job_ptr_t next_job_ptr(job_ptr_t ptr);
    return (ptr == job_ptr_t'(JobDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign jq_full      = (jq_count_q == JobCntBits'(JobDepth));
  assign ctx_absent   = (32'(staged.context_idx) >= NumContexts);
  assign jq_push      = wr_any && (sel == SelJobPush) && !jq_full && !ctx_absent;
  assign push_refused = wr_any && (sel == SelJobPush) && (jq_full || ctx_absent);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jq_wr_ptr_q <= '0;
      jq_rd_ptr_q <= '0;
      jq_count_q  <= '0;
      jq_valid_q  <= '0;
      for (int k = 0; k < JobDepth; k++) begin
        jq_ctx_q[k] <= '0;
      end
    end else begin
      if (jq_pop) begin
        jq_rd_ptr_q             <= next_job_ptr(jq_rd_ptr_q);
        jq_valid_q[jq_rd_ptr_q] <= 1'b0;
      end
      if (flush_req) begin
        jq_valid_q  <= '0;
        jq_count_q  <= '0;
        jq_wr_ptr_q <= jq_pop ? next_job_ptr(jq_rd_ptr_q) : jq_rd_ptr_q;
      end else begin
        if (jq_push) begin
          jq_wr_ptr_q             <= next_job_ptr(jq_wr_ptr_q);
          jq_valid_q[jq_wr_ptr_q] <= 1'b1;
          jq_ctx_q[jq_wr_ptr_q]   <= CtxBits'(staged.context_idx);
        end
        jq_count_q <= jq_count_q + JobCntBits'(jq_push) - JobCntBits'(jq_pop);
      end
    end
  end

  ksv_ram_1r1w #(
      .Depth(JobDepth),
      .Width(DescBits)
  ) u_job_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (jq_push),
      .wr_addr_i(jq_wr_ptr_q),
      .wr_data_i(staged),
      .rd_en_i  (jq_pop),
      .rd_addr_i(jq_rd_ptr_q),
      .rd_data_o(head_desc)
  );

  // A context stays named from the push of a job that names it until that
  // job's completion record is written
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_named[c] = busy && (run_ctx == CtxBits'(c));
      for (int k = 0; k < JobDepth; k++) begin
        ctx_named[c] |= jq_valid_q[k] && (jq_ctx_q[k] == CtxBits'(c));
      end
    end
  end

  // COMPLETION QUEUE
  cmp_rec_t                  record;
  logic                      record_valid;
  cmp_rec_t                  cmp_head;
  logic                      cmp_valid;
  logic                      cmp_room;
  logic                      cmp_pop;
  logic                      pop_refused;
  logic     [CmpCntBits-1:0] cmp_count;

  assign cmp_pop     = wr_any && (sel == SelCmpPop) && cmp_valid;
  assign pop_refused = wr_any && (sel == SelCmpPop) && !cmp_valid;

  ksv_fifo #(
      .T    (cmp_rec_t),
      .Depth(CmpDepth)
  ) u_cmp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_i       (record),
      .in_valid_i (record_valid),
      .in_ready_o (cmp_room),
      .out_o      (cmp_head),
      .out_valid_o(cmp_valid),
      .out_ready_i(cmp_pop),
      .count_o    (cmp_count)
  );

  assign irq_set[IrqDoneBit]      = record_valid;
  assign irq_set[IrqErrorBit]     = record_valid && (record.status != StatusOk);
  assign irq_set[IrqCheckFailBit] = record_valid && record.check_fail;

  // JOB SEQUENCER
  logic perf_clear;
  logic perf_count;

  ksv_regs_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_q),
      .abort_req_i   (abort_req),
      .abort_job_i   (abort_job),
      .job_valid_i   (jq_count_q != '0),
      .job_ctx_i     (jq_ctx_q[jq_rd_ptr_q]),
      .cmp_room_i    (cmp_room),
      .job_pop_o     (jq_pop),
      .desc_i        (head_desc),
      .contexts_i    (contexts),
      .job_o         (job_o),
      .job_start_o   (job_start_o),
      .kill_row_o    (kill_row_o),
      .abort_o       (abort_o),
      .busy_o        (busy),
      .run_ctx_o     (run_ctx),
      .perf_clear_o  (perf_clear),
      .perf_count_o  (perf_count),
      .struct_err_i  (struct_err_i),
      .coef_err_i    (coef_err_i),
      .gather_err_i  (gather_err_i),
      .acc_err_i     (acc_err_i),
      .struct_idle_i (struct_idle_i),
      .coef_idle_i   (coef_idle_i),
      .gather_idle_i (gather_idle_i),
      .acc_idle_i    (acc_idle_i),
      .out_idle_i    (out_idle_i),
      .acc_head_i    (acc_head_i),
      .check_i       (check_i),
      .record_o      (record),
      .record_valid_o(record_valid)
  );

  // PERFORMANCE COUNTERS
  logic      [NumPerfCounters-1:0] perf_events;
  reg_data_t                       perf_rd_data;

  assign perf_events[PerfCycles]       = 1'b1;
  assign perf_events[PerfNonzeros]     = perf_nonzero_i;
  assign perf_events[PerfWitReads]     = perf_wit_read_i;
  assign perf_events[PerfCacheLookups] = Cfg.WitnessCache && perf_cache_lookup_i;
  assign perf_events[PerfCacheHits]    = Cfg.WitnessCache && perf_cache_hit_i;
  assign perf_events[PerfCacheMerges]  = Cfg.WitnessCache && perf_cache_merge_i;
  assign perf_events[PerfCoefLookups]  = perf_coef_lookup_i;
  assign perf_events[PerfCoefMisses]   = perf_coef_miss_i;
  assign perf_events[PerfOutStalls]    = perf_out_stall_i;

  ksv_regs_perf u_perf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (perf_clear),
      .count_i   (perf_count),
      .events_i  (perf_events),
      .rd_lo_i   (rd && (sel == SelPerf) && !perf_hi),
      .rd_hi_i   (rd && (sel == SelPerf) && perf_hi),
      .rd_index_i(perf_idx),
      .rd_data_o (perf_rd_data)
  );

  // READ DATA
  reg_data_t rd_value;
  reg_data_t status_value;
  reg_data_t cmp_info;

  always_comb begin
    status_value                                     = '0;
    status_value[StatusBusyBit]                      = busy;
    status_value[StatusJobqFullBit]                  = jq_full;
    status_value[StatusJobqEmptyBit]                 = (jq_count_q == '0);
    status_value[StatusCmpqFullBit]                  = !cmp_room;
    status_value[StatusCmpqEmptyBit]                 = !cmp_valid;
    status_value[StatusJobqCountLsb+:QueueCountBits] = QueueCountBits'(jq_count_q);
    status_value[StatusCmpqCountLsb+:QueueCountBits] = QueueCountBits'(cmp_count);
  end

  always_comb begin
    cmp_info = '0;
    if (cmp_valid) begin
      cmp_info[CmpInfoJobIdLsb+:JobIdBits] = cmp_head.job_id;
      cmp_info[CmpInfoStatusLsb+:4]        = cmp_head.status;
      cmp_info[CmpInfoValidBit]            = 1'b1;
      cmp_info[CmpInfoCheckEnBit]          = cmp_head.check_en;
      cmp_info[CmpInfoFailBit]             = cmp_head.check_fail;
    end
  end

  always_comb begin
    rd_value = '0;
    unique case (sel)
      SelId:          rd_value = IdValue;
      SelCaps:        rd_value = CapsValue;
      SelCtrl:        rd_value[CtrlEnableBit] = enable_q;
      SelStatus:      rd_value = status_value;
      SelIrqStatus:   rd_value[NumIrqCauses-1:0] = irq_status_q;
      SelIrqEnable:   rd_value[NumIrqCauses-1:0] = irq_enable_q;
      SelStage:       rd_value = stage_q[stage_idx];
      SelContext:     rd_value = ctx_q[ctx_idx][ctx_word];
      SelCmpInfo:     rd_value = cmp_info;
      SelCmpRow:      rd_value = cmp_valid ? cmp_head.row : '0;
      SelCmpCheckRow: rd_value = cmp_valid ? cmp_head.check_row : '0;
      SelPerf:        rd_value = perf_rd_data;
      default:        rd_value = '0;
    endcase
  end

  // APB RESPONSE
  logic      slverr;
  reg_data_t prdata_q;
  logic      pslverr_q;

  always_comb begin
    slverr = 1'b0;
    if (setup) begin
      unique case (sel)
        SelNone: slverr = 1'b1;
        SelId, SelCaps, SelStatus, SelCmpInfo, SelCmpRow, SelCmpCheckRow, SelPerf: slverr = wr;
        SelJobPush: slverr = push_refused;
        SelCmpPop: slverr = pop_refused;
        SelContext: slverr = ctx_refused;
        default: slverr = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      prdata_q  <= (rd && (sel != SelNone)) ? rd_value : '0;
      pslverr_q <= slverr;
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.prdata  = prdata_q;
    apb_rsp_o.pready  = 1'b1;
    apb_rsp_o.pslverr = pslverr_q;
  end

  assign irq_o = irq_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // APB4 protocol
  property p_apb_enable_after_setup;
    @(posedge clk_i) disable iff (!rst_ni) (apb_req_i.psel && apb_req_i.penable) |-> $past(
        apb_req_i.psel && !apb_req_i.penable
    );
  endproperty
  assert property (p_apb_enable_after_setup);

  property p_apb_setup_then_access;
    @(posedge clk_i) disable iff (!rst_ni) setup |=> (apb_req_i.psel && apb_req_i.penable);
  endproperty
  assert property (p_apb_setup_then_access);

  property p_apb_stable;
    @(posedge clk_i) disable iff (!rst_ni) setup |=> $stable(
        apb_req_i.paddr
    ) && $stable(
        apb_req_i.pwrite
    ) && $stable(
        apb_req_i.pwdata
    ) && $stable(
        apb_req_i.pstrb
    );
  endproperty
  assert property (p_apb_stable);

  // Queue bounds
  property p_jobq_bound;
    @(posedge clk_i) disable iff (!rst_ni) jq_count_q <= JobCntBits'(JobDepth);
  endproperty
  assert property (p_jobq_bound);

  property p_jobq_valid_count;
    @(posedge clk_i) disable iff (!rst_ni) $countones(
        jq_valid_q
    ) == 32'(jq_count_q);
  endproperty
  assert property (p_jobq_valid_count);

  property p_cmpq_no_overflow;
    @(posedge clk_i) disable iff (!rst_ni) record_valid |-> cmp_room;
  endproperty
  assert property (p_cmpq_no_overflow);

  property p_pop_nonempty;
    @(posedge clk_i) disable iff (!rst_ni) jq_pop |-> (jq_count_q != '0);
  endproperty
  assert property (p_pop_nonempty);

  property p_irq_level;
    @(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> (irq_o == $past(
        |(irq_status_q & irq_enable_q)
    ));
  endproperty
  assert property (p_irq_level);

  initial begin
    assert (JobDepth < (1 << QueueCountBits) && CmpDepth < (1 << QueueCountBits))
    else $fatal(1, "queue depth does not fit STATUS");
    assert (NumContexts <= (1 << CtxIdxBits))
    else $fatal(1, "context index does not fit the descriptor");
  end
`endif

endmodule
