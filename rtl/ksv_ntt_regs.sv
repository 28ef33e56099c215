// APB4 register block of the NTT engine with its job and completion queues and interrupt.
module ksv_ntt_regs
  import ksv_ntt_pkg::*;
#(
    parameter ksv_ntt_cfg_t Cfg       = KsvNttCfg,
    parameter type          apb_req_t = ksv_pkg::apb_req_t,
    parameter type          apb_rsp_t = ksv_pkg::apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */  // PPROT is accepted and ignored
    input  apb_req_t apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    output ksv_ntt_job_t job_o,
    output logic         job_valid_o,
    input  logic         job_ready_i,
    output logic         abort_o,

    input ksv_ntt_record_t record_i,
    input logic            record_valid_i,

    input ksv_ntt_perf_t perf_i
);

  typedef logic [ApbAddrBits-1:0] reg_addr_t;
  typedef logic [ApbDataBits-1:0] reg_data_t;

  localparam int unsigned JobDepth = Cfg.JobDepth;
  localparam int unsigned NumContexts = Cfg.NumContexts;
  localparam int unsigned JobPtrBits = (JobDepth > 1) ? $clog2(JobDepth) : 1;
  localparam int unsigned JobCntBits = $clog2(JobDepth + 1);
  localparam int unsigned CtxBits = (NumContexts > 1) ? $clog2(NumContexts) : 1;
  localparam int unsigned DescBits = $bits(ksv_ntt_desc_t);
  localparam int unsigned QueueCountBits = 4;

  // REGISTER MAP
  localparam reg_addr_t RegId = 12'h000;
  localparam reg_addr_t RegCaps = 12'h004;
  localparam reg_addr_t RegCtrl = 12'h008;
  localparam reg_addr_t RegStatus = 12'h00C;
  localparam reg_addr_t RegIrqStatus = 12'h010;
  localparam reg_addr_t RegIrqEnable = 12'h014;
  localparam reg_addr_t RegJobPush = 12'h018;
  localparam reg_addr_t RegCmpPop = 12'h01C;
  localparam reg_addr_t RegStageBase = 12'h040;
  localparam reg_addr_t RegElemBase = 12'h080;
  localparam reg_addr_t RegContextBase = 12'h200;
  localparam reg_addr_t RegCmpInfo = 12'h400;
  localparam reg_addr_t RegCmpPos = 12'h404;
  localparam reg_addr_t RegPerfBase = 12'h500;

  localparam reg_data_t IdValue = 32'h4B53_4E01;

  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlAbortBit = 1;
  localparam int unsigned CtrlFlushBit = 2;
  localparam int unsigned CtrlAbortJobLsb = 16;

  localparam int unsigned IrqDoneBit = 0;
  localparam int unsigned IrqErrorBit = 1;
  localparam int unsigned NumIrqCauses = 2;

  // Staging words from 0x040, then the element words from 0x080
  localparam int unsigned NumStageWords = 10;
  localparam int unsigned StageSrcLo = 0;
  localparam int unsigned StageDstLo = 2;
  localparam int unsigned StageScrLo = 4;
  localparam int unsigned StageStrideLo = 6;
  localparam int unsigned StageJobCfg = 8;
  localparam int unsigned StageNumVectors = 9;
  localparam int unsigned ElemWords = ElemBits / ApbDataBits;
  localparam int unsigned NumElemRegs = 5;  // root, pre_mul, pre_ratio, post_mul, post_ratio
  localparam int unsigned NumElemWords = NumElemRegs * ElemWords;

  localparam reg_data_t JobCfgMask = 32'hFFFF_333F;
  localparam reg_data_t NumVectorsMask = 32'h0000_FFFF;
  localparam int unsigned JobCfgLogLsb = 0;
  localparam int unsigned JobCfgContextLsb = 8;
  localparam int unsigned JobCfgPrescaleBit = 12;
  localparam int unsigned JobCfgPostscaleBit = 13;
  localparam int unsigned JobCfgJobIdLsb = 16;

  // Context c at 0x200 + 0x80 * c: modulus words 0 to 7, mont_ninv 8 and 9, mont_one 16 to 23
  localparam int unsigned CtxWordBits = 5;
  localparam int unsigned CtxNinvLo = 8;
  localparam int unsigned CtxNinvHi = 9;
  localparam int unsigned CtxOne0 = 16;

  localparam int unsigned CmpInfoStatusLsb = 16;
  localparam int unsigned CmpInfoRespLsb = 20;
  localparam int unsigned CmpInfoValidBit = 24;
  localparam int unsigned CmpPosPassLsb = 16;

  localparam int unsigned NumPerf = 6;
  localparam int unsigned PerfCycles = 0;
  localparam int unsigned PerfButterflies = 1;
  localparam int unsigned PerfReadBeats = 2;
  localparam int unsigned PerfWriteBeats = 3;
  localparam int unsigned PerfTileWaits = 4;
  localparam int unsigned PerfPortStalls = 5;
  localparam int unsigned PerfBits = 64;
  localparam int unsigned HalfBits = PerfBits / 2;
  localparam int unsigned PerfIdxBits = 3;

  localparam reg_data_t CapsValue =
      reg_data_t'(Cfg.NumLanes) |
      (reg_data_t'(Cfg.TileLog) << 4) |
      (reg_data_t'(Cfg.MaxLog) << 8) |
      (reg_data_t'(NumContexts) << 16) |
      (reg_data_t'(JobDepth) << 24) |
      (reg_data_t'(JobDepth) << 28);

  typedef enum logic [3:0] {
    SelNone,
    SelId,
    SelCaps,
    SelCtrl,
    SelStatus,
    SelIrqStatus,
    SelIrqEnable,
    SelJobPush,
    SelCmpPop,
    SelStage,
    SelElem,
    SelContext,
    SelCmpInfo,
    SelCmpPos,
    SelPerf
  } reg_sel_e;

  typedef logic [JobPtrBits-1:0] job_ptr_t;

  // APB DECODE
  // Each transfer is decoded and takes effect in its setup cycle, so PRDATA and PSLVERR of the
  // access phase come from flops and PREADY stays high.
  reg_addr_t                             addr;
  reg_sel_e                              sel;
  logic      [$clog2(NumStageWords)-1:0] stage_idx;
  logic      [ $clog2(NumElemWords)-1:0] elem_idx;
  logic      [              CtxBits-1:0] ctx_idx;
  logic      [          CtxWordBits-1:0] ctx_word;
  logic      [          PerfIdxBits-1:0] perf_idx;
  logic                                  perf_hi;
  logic                                  setup;
  logic                                  wr;
  logic                                  rd;
  logic                                  wr_any;
  reg_data_t                             byte_mask;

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

  function automatic logic ctx_word_mapped(logic [CtxWordBits-1:0] word);
    return (word <= CtxWordBits'(CtxNinvHi)) ||
           (word >= CtxWordBits'(CtxOne0) && word < CtxWordBits'(CtxOne0 + ElemWords));
  endfunction

  always_comb begin
    sel       = SelNone;
    stage_idx = '0;
    elem_idx  = '0;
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
      stage_idx = $bits(stage_idx)'((addr - RegStageBase) >> 2);
    end else if (addr >= RegElemBase && addr < RegElemBase + reg_addr_t'(4 * NumElemWords)) begin
      sel      = SelElem;
      elem_idx = $bits(elem_idx)'((addr - RegElemBase) >> 2);
    end else if (addr[11:9] == RegContextBase[11:9] && 32'(addr[8:7]) < NumContexts &&
                 ctx_word_mapped(
            addr[6:2]
        )) begin
      sel      = SelContext;
      ctx_idx  = CtxBits'(addr[8:7]);
      ctx_word = addr[6:2];
    end else if (addr == RegCmpInfo) begin
      sel = SelCmpInfo;
    end else if (addr == RegCmpPos) begin
      sel = SelCmpPos;
    end else if (addr[11:8] == RegPerfBase[11:8] && 32'(addr[7:3]) < NumPerf) begin
      sel      = SelPerf;
      perf_idx = PerfIdxBits'(addr[7:3]);
      perf_hi  = addr[2];
    end
  end

  // CONTROL, INTERRUPTS
  logic                       enable_q;
  logic                       abort_req;
  logic                       abort_req_q;
  job_id_t                    abort_job_q;
  logic                       flush_req;
  logic    [NumIrqCauses-1:0] irq_status_q;
  logic    [NumIrqCauses-1:0] irq_enable_q;
  logic    [NumIrqCauses-1:0] irq_set;
  logic    [NumIrqCauses-1:0] irq_clear;
  logic                       irq_q;

  assign abort_req = wr && (sel == SelCtrl) && apb_req_i.pstrb[0] && apb_req_i.pwdata[CtrlAbortBit];
  assign flush_req = wr && (sel == SelCtrl) && apb_req_i.pstrb[0] && apb_req_i.pwdata[CtrlFlushBit];
  assign irq_clear = (wr && (sel == SelIrqStatus) && apb_req_i.pstrb[0]) ?
                     apb_req_i.pwdata[NumIrqCauses-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      abort_req_q  <= 1'b0;
      abort_job_q  <= '0;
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
      abort_req_q <= abort_req;
      if (abort_req) begin
        abort_job_q <= apb_req_i.pwdata[CtrlAbortJobLsb+:JobIdBits] &
                       byte_mask[CtrlAbortJobLsb+:JobIdBits];
      end
      // A cause raised in the cycle of its clear stays set
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  // STAGING DESCRIPTOR
  /* verilator lint_off UNUSEDSIGNAL */  // masked bits are constant and removed in synthesis
  reg_data_t stage_q[NumStageWords];
  /* verilator lint_on UNUSEDSIGNAL */
  reg_data_t elem_q[NumElemWords];
  ksv_ntt_desc_t staged;

  function automatic reg_data_t stage_mask(int unsigned word);
    if (word == StageJobCfg) begin
      return JobCfgMask;
    end
    if (word == StageNumVectors) begin
      return NumVectorsMask;
    end
    return '1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < NumStageWords; w++) begin
        stage_q[w] <= '0;
      end
      for (int w = 0; w < NumElemWords; w++) begin
        elem_q[w] <= '0;
      end
    end else if (wr && (sel == SelStage)) begin
      stage_q[stage_idx] <= (stage_q[stage_idx] & ~byte_mask) |
                            (apb_req_i.pwdata & byte_mask & stage_mask(32'(stage_idx)));
    end else if (wr && (sel == SelElem)) begin
      elem_q[elem_idx] <= (elem_q[elem_idx] & ~byte_mask) | (apb_req_i.pwdata & byte_mask);
    end
  end

  function automatic elem_t elem_reg(int unsigned index);
    elem_t value;
    for (int w = 0; w < ElemWords; w++) begin
      value[ApbDataBits*w+:ApbDataBits] = elem_q[ElemWords*index+w];
    end
    return value;
  endfunction

  always_comb begin
    staged              = '0;
    staged.src_base     = {stage_q[StageSrcLo+1], stage_q[StageSrcLo]};
    staged.dst_base     = {stage_q[StageDstLo+1], stage_q[StageDstLo]};
    staged.scratch_base = {stage_q[StageScrLo+1], stage_q[StageScrLo]};
    staged.stride       = {stage_q[StageStrideLo+1], stage_q[StageStrideLo]};
    staged.log_n        = stage_q[StageJobCfg][JobCfgLogLsb+:LogBits];
    staged.num_vectors  = stage_q[StageNumVectors][VectorBits-1:0];
    staged.context_idx  = stage_q[StageJobCfg][JobCfgContextLsb+:CtxIdxBits];
    staged.prescale_en  = stage_q[StageJobCfg][JobCfgPrescaleBit];
    staged.postscale_en = stage_q[StageJobCfg][JobCfgPostscaleBit];
    staged.job_id       = stage_q[StageJobCfg][JobCfgJobIdLsb+:JobIdBits];
    staged.root         = elem_reg(0);
    staged.pre_mul      = elem_reg(1);
    staged.pre_ratio    = elem_reg(2);
    staged.post_mul     = elem_reg(3);
    staged.post_ratio   = elem_reg(4);
  end

  // CONTEXTS
  /* verilator lint_off UNUSEDSIGNAL */  // unmapped words are never written
  reg_data_t                      ctx_q       [NumContexts] [2**CtxWordBits];
  /* verilator lint_on UNUSEDSIGNAL */
  ksv_ntt_ctx_t                   contexts    [NumContexts];
  logic         [NumContexts-1:0] ctx_named;
  logic                           ctx_refused;

  assign ctx_refused = wr_any && (sel == SelContext) && ctx_named[ctx_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumContexts; c++) begin
        for (int w = 0; w < 2 ** CtxWordBits; w++) begin
          ctx_q[c][w] <= '0;
        end
      end
    end else if (wr_any && (sel == SelContext) && !ctx_named[ctx_idx]) begin
      ctx_q[ctx_idx][ctx_word] <= (ctx_q[ctx_idx][ctx_word] & ~byte_mask) |
                                  (apb_req_i.pwdata & byte_mask);
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      for (int w = 0; w < ElemWords; w++) begin
        contexts[c].modulus[ApbDataBits*w+:ApbDataBits]  = ctx_q[c][w];
        contexts[c].mont_one[ApbDataBits*w+:ApbDataBits] = ctx_q[c][CtxOne0+w];
      end
      contexts[c].mont_ninv = {ctx_q[c][CtxNinvHi], ctx_q[c][CtxNinvLo]};
    end
  end

  // JOB QUEUE
  // Descriptors live in a RAM. The context of each queued job is kept in flops as well,
  // because a context write is checked against all of them.
  job_ptr_t                       jq_wr_ptr_q;
  job_ptr_t                       jq_rd_ptr_q;
  logic          [JobCntBits-1:0] jq_count_q;
  logic          [   CtxBits-1:0] jq_ctx_q     [JobDepth];
  logic          [  JobDepth-1:0] jq_valid_q;
  logic                           jq_full;
  logic                           jq_push;
  logic                           jq_pop;
  logic                           push_refused;
  ksv_ntt_desc_t                  head_desc;

  function automatic job_ptr_t next_job_ptr(job_ptr_t ptr);
    return (ptr == job_ptr_t'(JobDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign jq_full      = (jq_count_q == JobCntBits'(JobDepth));
  assign jq_push      = wr_any && (sel == SelJobPush) && !jq_full;
  assign push_refused = wr_any && (sel == SelJobPush) && jq_full;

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

  // JOB HAND-OFF
  // The head is popped, read from the RAM in the next cycle with its context, and offered
  // to the sequencer until it is taken. The job then runs until its record.
  typedef enum logic [1:0] {
    HandIdle,
    HandFetch,
    HandOffer,
    HandRun
  } hand_state_e;

  hand_state_e                hand_q;
  ksv_ntt_job_t               job_q;
  logic         [CtxBits-1:0] run_ctx_q;
  logic                       cmp_room;
  logic                       take;
  logic                       running;

  assign jq_pop  = (hand_q == HandIdle) && enable_q && (jq_count_q != '0) && cmp_room;
  assign take    = (hand_q == HandOffer) && job_ready_i;
  assign running = (hand_q == HandRun);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hand_q    <= HandIdle;
      job_q     <= '0;
      run_ctx_q <= '0;
    end else begin
      unique case (hand_q)
        HandIdle: begin
          if (jq_pop) begin
            hand_q    <= HandFetch;
            run_ctx_q <= jq_ctx_q[jq_rd_ptr_q];
          end
        end
        HandFetch: begin
          hand_q     <= HandOffer;
          job_q.desc <= head_desc;
          job_q.ctx  <= contexts[run_ctx_q];
        end
        HandOffer: begin
          if (job_ready_i) begin
            hand_q <= HandRun;
          end
        end
        HandRun: begin
          if (record_valid_i) begin
            hand_q <= HandIdle;
          end
        end
        default: hand_q <= HandIdle;
      endcase
    end
  end

  assign job_o       = job_q;
  assign job_valid_o = (hand_q == HandOffer);

  // The abort cycle follows the setup phase of the write. Only the job running then is hit.
  assign abort_o     = abort_req_q && running && (abort_job_q == job_q.desc.job_id);

  // A context stays named from the push of a job that names it until the job's record
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_named[c] = (hand_q != HandIdle) && (run_ctx_q == CtxBits'(c));
      for (int k = 0; k < JobDepth; k++) begin
        ctx_named[c] |= jq_valid_q[k] && (jq_ctx_q[k] == CtxBits'(c));
      end
    end
  end

  // COMPLETION QUEUE
  ksv_ntt_record_t                  cmp_head;
  logic                             cmp_valid;
  logic                             cmp_pop;
  logic                             pop_refused;
  logic            [JobCntBits-1:0] cmp_count;

  assign cmp_pop     = wr_any && (sel == SelCmpPop) && cmp_valid;
  assign pop_refused = wr_any && (sel == SelCmpPop) && !cmp_valid;

  ksv_fifo #(
      .T    (ksv_ntt_record_t),
      .Depth(JobDepth)
  ) u_cmp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_i       (record_i),
      .in_valid_i (record_valid_i),
      .in_ready_o (cmp_room),
      .out_o      (cmp_head),
      .out_valid_o(cmp_valid),
      .out_ready_i(cmp_pop),
      .count_o    (cmp_count)
  );

  assign irq_set[IrqDoneBit]  = record_valid_i;
  assign irq_set[IrqErrorBit] = record_valid_i && (record_i.status != NttStatusOk);

  // PERFORMANCE COUNTERS
  // Cleared and counting from the cycle the sequencer takes the job, through its record.
  logic [PerfBits-1:0] perf_q         [NumPerf];
  logic [HalfBits-1:0] shadow_q       [NumPerf];
  logic [ NumPerf-1:0] shadow_valid_q;
  logic [         1:0] perf_step      [NumPerf];

  assign perf_step[PerfCycles]      = 2'd1;
  assign perf_step[PerfButterflies] = perf_i.butterflies;
  assign perf_step[PerfReadBeats]   = {1'b0, perf_i.read_beat};
  assign perf_step[PerfWriteBeats]  = {1'b0, perf_i.write_beat};
  assign perf_step[PerfTileWaits]   = {1'b0, perf_i.tile_wait};
  assign perf_step[PerfPortStalls]  = {1'b0, perf_i.port_stall};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumPerf; k++) begin
        perf_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NumPerf; k++) begin
        if (take) begin
          perf_q[k] <= PerfBits'(perf_step[k]);
        end else if (running) begin
          perf_q[k] <= perf_q[k] + PerfBits'(perf_step[k]);
        end
      end
    end
  end

  // A LO read keeps the HI half of the same cycle for the next HI read of that counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
      for (int k = 0; k < NumPerf; k++) begin
        shadow_q[k] <= '0;
      end
    end else if (rd && (sel == SelPerf)) begin
      for (int k = 0; k < NumPerf; k++) begin
        if (perf_idx == PerfIdxBits'(k)) begin
          if (!perf_hi) begin
            shadow_q[k]       <= perf_q[k][PerfBits-1:HalfBits];
            shadow_valid_q[k] <= 1'b1;
          end else begin
            shadow_valid_q[k] <= 1'b0;
          end
        end
      end
    end
  end

  reg_data_t perf_rd_data;

  always_comb begin
    perf_rd_data = '0;
    for (int k = 0; k < NumPerf; k++) begin
      if (perf_idx == PerfIdxBits'(k)) begin
        if (!perf_hi) begin
          perf_rd_data = perf_q[k][HalfBits-1:0];
        end else if (shadow_valid_q[k]) begin
          perf_rd_data = shadow_q[k];
        end else begin
          perf_rd_data = perf_q[k][PerfBits-1:HalfBits];
        end
      end
    end
  end

  // READ DATA
  reg_data_t rd_value;
  reg_data_t status_value;
  reg_data_t cmp_info;
  reg_data_t cmp_pos;

  always_comb begin
    status_value                     = '0;
    status_value[0]                  = (hand_q != HandIdle);
    status_value[1]                  = jq_full;
    status_value[2]                  = (jq_count_q == '0);
    status_value[3]                  = !cmp_room;
    status_value[4]                  = !cmp_valid;
    status_value[8+:QueueCountBits]  = QueueCountBits'(jq_count_q);
    status_value[16+:QueueCountBits] = QueueCountBits'(cmp_count);
  end

  always_comb begin
    cmp_info = '0;
    cmp_pos  = '0;
    if (cmp_valid) begin
      cmp_info[JobIdBits-1:0]          = cmp_head.job_id;
      cmp_info[CmpInfoStatusLsb+:4]    = cmp_head.status;
      cmp_info[CmpInfoRespLsb+:2]      = cmp_head.resp;
      cmp_info[CmpInfoValidBit]        = 1'b1;
      cmp_pos[VectorBits-1:0]          = cmp_head.vector;
      cmp_pos[CmpPosPassLsb+:PassBits] = cmp_head.pass;
    end
  end

  always_comb begin
    rd_value = '0;
    unique case (sel)
      SelId:        rd_value = IdValue;
      SelCaps:      rd_value = CapsValue;
      SelCtrl:      rd_value[CtrlEnableBit] = enable_q;
      SelStatus:    rd_value = status_value;
      SelIrqStatus: rd_value[NumIrqCauses-1:0] = irq_status_q;
      SelIrqEnable: rd_value[NumIrqCauses-1:0] = irq_enable_q;
      SelStage:     rd_value = stage_q[stage_idx];
      SelElem:      rd_value = elem_q[elem_idx];
      SelContext:   rd_value = ctx_q[ctx_idx][ctx_word];
      SelCmpInfo:   rd_value = cmp_info;
      SelCmpPos:    rd_value = cmp_pos;
      SelPerf:      rd_value = perf_rd_data;
      default:      rd_value = '0;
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
        SelNone:                                                   slverr = 1'b1;
        SelId, SelCaps, SelStatus, SelCmpInfo, SelCmpPos, SelPerf: slverr = wr;
        SelJobPush:                                                slverr = push_refused;
        SelCmpPop:                                                 slverr = pop_refused;
        SelContext:                                                slverr = ctx_refused;
        default:                                                   slverr = 1'b0;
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
  property p_apb_enable_after_setup;
    @(posedge clk_i) disable iff (!rst_ni) (apb_req_i.psel && apb_req_i.penable) |-> $past(
        apb_req_i.psel && !apb_req_i.penable
    );
  endproperty
  assert property (p_apb_enable_after_setup);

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

  property p_jobq_valid_count;
    @(posedge clk_i) disable iff (!rst_ni) $countones(
        jq_valid_q
    ) == 32'(jq_count_q);
  endproperty
  assert property (p_jobq_valid_count);

  property p_record_room;
    @(posedge clk_i) disable iff (!rst_ni) record_valid_i |-> cmp_room && running;
  endproperty
  assert property (p_record_room);

  property p_offer_stable;
    @(posedge clk_i) disable iff (!rst_ni) job_valid_o && !job_ready_i |=> job_valid_o && $stable(
        job_o
    );
  endproperty
  assert property (p_offer_stable);

  property p_job_stable_while_running;
    @(posedge clk_i) disable iff (!rst_ni) running |-> $stable(
        job_o
    );
  endproperty
  assert property (p_job_stable_while_running);

  property p_abort_while_running;
    @(posedge clk_i) disable iff (!rst_ni) abort_o |-> running;
  endproperty
  assert property (p_abort_while_running);

  initial begin
    assert (JobDepth < (1 << QueueCountBits))
    else $fatal(1, "queue depth does not fit STATUS");
    assert (NumContexts <= (1 << CtxIdxBits))
    else $fatal(1, "context index does not fit the descriptor");
  end
`endif

endmodule
