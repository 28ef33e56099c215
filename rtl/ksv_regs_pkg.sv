// Register offsets, field positions and record types of ksv_regs.
package ksv_regs_pkg;
  import ksv_pkg::*;

  typedef logic [ApbAddrBits-1:0] reg_addr_t;
  typedef logic [ApbDataBits-1:0] reg_data_t;

  // CONTROL AND STATUS
  localparam reg_addr_t RegId = 12'h000;
  localparam reg_addr_t RegCaps = 12'h004;
  localparam reg_addr_t RegCtrl = 12'h008;
  localparam reg_addr_t RegStatus = 12'h00C;
  localparam reg_addr_t RegIrqStatus = 12'h010;
  localparam reg_addr_t RegIrqEnable = 12'h014;
  localparam reg_addr_t RegJobPush = 12'h018;
  localparam reg_addr_t RegCmpPop = 12'h01C;

  localparam reg_data_t IdValue = 32'h4B53_5601;

  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlAbortBit = 1;
  localparam int unsigned CtrlFlushBit = 2;
  localparam int unsigned CtrlAbortJobLsb = 16;

  localparam int unsigned CapsWitnessCacheBit = 0;
  localparam int unsigned CapsSatCheckerBit = 1;
  localparam int unsigned CapsNumContextsLsb = 4;
  localparam int unsigned CapsJobDepthLsb = 8;
  localparam int unsigned CapsCmpDepthLsb = 16;

  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusJobqFullBit = 1;
  localparam int unsigned StatusJobqEmptyBit = 2;
  localparam int unsigned StatusCmpqFullBit = 3;
  localparam int unsigned StatusCmpqEmptyBit = 4;
  localparam int unsigned StatusJobqCountLsb = 8;
  localparam int unsigned StatusCmpqCountLsb = 16;
  localparam int unsigned QueueCountBits = 4;

  // IRQ_STATUS and IRQ_ENABLE share one layout
  localparam int unsigned IrqDoneBit = 0;
  localparam int unsigned IrqErrorBit = 1;
  localparam int unsigned IrqCheckFailBit = 2;
  localparam int unsigned NumIrqCauses = 3;

  // STAGING DESCRIPTOR
  // Words from 0x040 in table order, with the bits each one stores
  localparam reg_addr_t RegStageBase = 12'h040;
  localparam int unsigned NumStageWords = 21;

  localparam int unsigned StageAPtrLo = 0;
  localparam int unsigned StageAPtrHi = 1;
  localparam int unsigned StageAEntLo = 2;
  localparam int unsigned StageAEntHi = 3;
  localparam int unsigned StageWitBaseLo = 12;
  localparam int unsigned StageWitBaseHi = 13;
  localparam int unsigned StageWitLenLo = 14;
  localparam int unsigned StageWitLenHi = 15;
  localparam int unsigned StageNumRows = 16;
  localparam int unsigned StageTabBaseLo = 17;
  localparam int unsigned StageTabBaseHi = 18;
  localparam int unsigned StageTabLen = 19;
  localparam int unsigned StageJobCfg = 20;
  localparam int unsigned StageWordsPerMatrix = 4;

  localparam reg_data_t StageMask[NumStageWords] = '{
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,  // A
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,  // B
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,  // C
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,  // WIT_BASE
      32'hFFFF_FFFF,
      32'h0000_0001,  // WIT_LEN
      32'hFFFF_FFFF,  // NUM_ROWS
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,  // TAB_BASE
      32'h001F_FFFF,  // TAB_LEN
      32'hFFFF_0033  // JOB_CFG
  };

  localparam int unsigned JobCfgContextLsb = 0;
  localparam int unsigned JobCfgMontBit = 4;
  localparam int unsigned JobCfgCheckEnBit = 5;
  localparam int unsigned JobCfgJobIdLsb = 16;

  // CONTEXTS
  // Context c occupies 0x100 + 0x40 * c, 13 words each
  localparam reg_addr_t RegContextBase = 12'h100;
  localparam int unsigned NumContextWords = 13;

  localparam int unsigned CtxMod0 = 0;
  localparam int unsigned CtxNinvLo = 8;
  localparam int unsigned CtxNinvHi = 9;
  localparam int unsigned CtxMuLo = 10;
  localparam int unsigned CtxMuHi = 11;
  localparam int unsigned CtxNbits = 12;
  localparam int unsigned ModWords = 8;

  localparam reg_data_t ContextMask[NumContextWords] = '{
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,  // MOD_0 to MOD_7
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,  // NINV
      32'hFFFF_FFFF,
      32'h0000_0001,  // MU
      32'h0000_01FF  // NBITS
  };

  // COMPLETION RECORD
  localparam reg_addr_t RegCmpInfo = 12'h200;
  localparam reg_addr_t RegCmpRow = 12'h204;
  localparam reg_addr_t RegCmpCheckRow = 12'h208;

  localparam int unsigned CmpInfoJobIdLsb = 0;
  localparam int unsigned CmpInfoStatusLsb = 16;
  localparam int unsigned CmpInfoValidBit = 24;
  localparam int unsigned CmpInfoCheckEnBit = 25;
  localparam int unsigned CmpInfoFailBit = 26;

  typedef struct packed {
    job_id_t job_id;
    status_e status;
    row_t    row;         // reported row, 0 for StatusOk
    logic    check_en;
    logic    check_fail;
    row_t    check_row;   // first failing row, 0 when none
  } cmp_rec_t;

  // PERFORMANCE COUNTERS
  // Counter k has its LO word at 0x300 + 8 * k and its HI word 4 above
  localparam reg_addr_t RegPerfBase = 12'h300;
  localparam int unsigned NumPerfCounters = 9;
  localparam int unsigned PerfCountBits = 64;

  localparam int unsigned PerfCycles = 0;
  localparam int unsigned PerfNonzeros = 1;
  localparam int unsigned PerfWitReads = 2;
  localparam int unsigned PerfCacheLookups = 3;
  localparam int unsigned PerfCacheHits = 4;
  localparam int unsigned PerfCacheMerges = 5;
  localparam int unsigned PerfCoefLookups = 6;
  localparam int unsigned PerfCoefMisses = 7;
  localparam int unsigned PerfOutStalls = 8;

  typedef logic [$clog2(NumPerfCounters)-1:0] perf_idx_t;

  // ADDRESS DECODE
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
    SelContext,
    SelCmpInfo,
    SelCmpRow,
    SelCmpCheckRow,
    SelPerf
  } reg_sel_e;

endpackage
