// Shared configuration, job, message and bus types of the NTT engine.
package ksv_ntt_pkg;

  // Package constants serve several units and the testbench, so some are
  // unused in any one unit.
  /* verilator lint_off UNUSEDPARAM */

  // CONFIGURATION
  typedef struct packed {
    int unsigned NumLanes;
    int unsigned TileLog;
    int unsigned MaxLog;
    int unsigned ElemWidth;
    int unsigned JobDepth;
    int unsigned NumContexts;
    int unsigned ReadBursts;
    int unsigned WriteBursts;
  } ksv_ntt_cfg_t;

  localparam ksv_ntt_cfg_t KsvNttCfg = '{
      NumLanes: 2,
      TileLog: 12,
      MaxLog: 32,
      ElemWidth: 256,
      JobDepth: 8,
      NumContexts: 4,
      ReadBursts: 64,
      WriteBursts: 64
  };

  // Three- and four-pass transforms in simulation time
  localparam ksv_ntt_cfg_t KsvNttTestCfg = '{
      NumLanes: 2,
      TileLog: 6,
      MaxLog: 16,
      ElemWidth: 64,
      JobDepth: 8,
      NumContexts: 4,
      ReadBursts: 64,
      WriteBursts: 64
  };

  // FIXED WIDTHS
  // Message fields are sized for the largest legal configuration, so one set of types serves
  // every configuration. A unit uses the low ElemWidth bits of an element.
  localparam int unsigned ElemBits = 256;
  localparam int unsigned AddrBits = 64;
  localparam int unsigned LogBits = 6;  // k, 1 to MaxLog
  localparam int unsigned StageBits = 4;  // stages of one pass, at most TileLog - 1
  localparam int unsigned ShapeBits = 4;  // log2 of tile rows or columns
  localparam int unsigned MaxTileLog = 15;
  localparam int unsigned CountBits = 16;  // counts up to 2^MaxTileLog
  localparam int unsigned VectorBits = 16;
  localparam int unsigned MaxPasses = 4;
  localparam int unsigned PassBits = 2;
  localparam int unsigned NumBuffers = 3;
  localparam int unsigned BufBits = 2;
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankBits = 2;
  localparam int unsigned CtxIdxBits = 2;
  localparam int unsigned JobIdBits = 16;
  localparam int unsigned NinvBits = 64;
  localparam int unsigned ElemBytes = ElemBits / 8;

  localparam int unsigned AxiIdBits = 8;
  localparam int unsigned AxiDataBits = 512;
  localparam int unsigned AxiStrbBits = AxiDataBits / 8;
  localparam int unsigned ElemsPerBeat = AxiDataBits / ElemBits;
  localparam int unsigned BurstMaxBeats = 16;
  localparam int unsigned BurstBoundary = 1024;  // bytes, every burst stays inside one such block
  localparam int unsigned ApbAddrBits = 12;
  localparam int unsigned ApbDataBits = 32;

  // Fixed latencies of the shared datapath, in cycles from request to data
  localparam int unsigned TileReadLatency = 2;
  localparam int unsigned TwiddleReadLatency = 2;
  localparam int unsigned ModAddLatency = 2;

  typedef logic [ElemBits-1:0] elem_t;
  typedef logic [AddrBits-1:0] addr_t;
  typedef logic [LogBits-1:0] log_t;
  typedef logic [VectorBits-1:0] vector_t;
  typedef logic [PassBits-1:0] pass_t;
  typedef logic [BufBits-1:0] buf_idx_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [ShapeBits-1:0] shape_t;
  typedef logic [StageBits-1:0] stage_t;
  typedef logic [JobIdBits-1:0] job_id_t;

  // Cycles from in_valid to out_valid of ksv_mont at a given width
  function automatic int unsigned mont_latency(int unsigned elem_width);
    return 2 * (elem_width / 16) + 4;
  endfunction

  // STATUS CODES
  // OK and ABORTED keep the SpMV engine's codes, and the other codes are new numbers, so a code
  // means one thing in both engines.
  typedef enum logic [3:0] {
    NttStatusOk            = 4'd0,
    NttStatusAborted       = 4'd10,
    NttStatusBadDescriptor = 4'd11,
    NttStatusAddressRange  = 4'd12,
    NttStatusReadError     = 4'd13,
    NttStatusWriteError    = 4'd14
  } ntt_status_e;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSizeBeat = 3'd6;  // 64 bytes

  // JOB REGISTERS
  typedef struct packed {
    addr_t                 src_base;
    addr_t                 dst_base;
    addr_t                 scratch_base;
    addr_t                 stride;        // bytes between the regions of consecutive vectors
    log_t                  log_n;         // k, N = 2^k
    vector_t               num_vectors;   // V
    logic [CtxIdxBits-1:0] context_idx;
    logic                  prescale_en;
    logic                  postscale_en;
    job_id_t               job_id;
    elem_t                 root;          // omega, Montgomery form
    elem_t                 pre_mul;       // a
    elem_t                 pre_ratio;     // g
    elem_t                 post_mul;      // c
    elem_t                 post_ratio;    // h
  } ksv_ntt_desc_t;

  typedef struct packed {
    elem_t               modulus;
    logic [NinvBits-1:0] mont_ninv;
    elem_t               mont_one;   // R mod p
  } ksv_ntt_ctx_t;

  typedef struct packed {
    ksv_ntt_desc_t desc;
    ksv_ntt_ctx_t  ctx;
  } ksv_ntt_job_t;

  // PASS SPLIT
  // P = 1 for k <= TileLog, otherwise ceil(k / (TileLog - 1)), with m_0 >= m_1 >= ... as equal as
  // possible. Units index a constant table built from this function by k, so the divisions
  // happen at elaboration only.
  typedef struct packed {
    logic [2:0]                        num_passes;
    logic [MaxPasses-1:0][StageBits:0] pass_log;    // m_p, index 0 in the low bits
  } ksv_ntt_split_t;

  function automatic ksv_ntt_split_t ntt_split(int unsigned log_n, int unsigned tile_log);
    ksv_ntt_split_t split;
    int unsigned    passes;
    split = '0;
    if (log_n == 0) begin
      return split;
    end
    passes = (log_n <= tile_log) ? 1 : (log_n + tile_log - 2) / (tile_log - 1);
    split.num_passes = 3'(passes);
    for (int unsigned p = 0; p < passes && p < MaxPasses; p++) begin
      split.pass_log[p] = (StageBits + 1)'(log_n / passes + ((p < log_n % passes) ? 1 : 0));
    end
    return split;
  endfunction

  // Job plan, fixed from the job's start to its record
  typedef struct packed {
    log_t           log_n;
    ksv_ntt_split_t split;
    vector_t        num_vectors;
    logic           prescale_en;
    logic           postscale_en;
  } ksv_ntt_plan_t;

  // TILE BUFFERS
  typedef enum logic [1:0] {
    BufFree    = 2'd0,
    BufLoad    = 2'd1,
    BufCompute = 2'd2,
    BufStore   = 2'd3
  } buf_phase_e;

  // A tile is 2^log_rows rows by 2^log_cols columns, element (row, col) at logical address
  // row * 2^log_cols + col. Bank and bank address follow, for TileLog >= 2 and
  // log_cols <= TileLog - 1. Bank bit 0 is the parity of the row, bank bit 1 is col[0] ^ row[0]
  // (row[0] alone for one column), and the bank address drops address bits 0 and log_cols
  // (bits 0 and 1 for one column).
  function automatic logic [BankBits-1:0] tile_bank(
      logic [MaxTileLog-1:0] addr, logic [ShapeBits-1:0] log_cols, int unsigned tile_log);
    logic parity;
    logic [MaxTileLog-1:0] row;
    row = addr >> log_cols;
    parity = 1'b0;
    for (int unsigned i = 0; i < tile_log; i++) begin
      parity ^= row[i];
    end
    if (log_cols == '0) begin
      return {addr[0], parity};
    end
    return {addr[0] ^ row[0], parity};
  endfunction

  function automatic logic [MaxTileLog-1:0] tile_bank_addr(logic [MaxTileLog-1:0] addr,
                                                           logic [ShapeBits-1:0] log_cols);
    logic [MaxTileLog-1:0] low_mask;
    logic [MaxTileLog-1:0] mid;
    logic [MaxTileLog-1:0] high;
    if (log_cols <= 1) begin
      return addr >> 2;
    end
    // Bits 1 to log_cols - 1 stay, bit log_cols goes, the rest move down by two
    low_mask = (MaxTileLog'(1) << log_cols) - 1'b1;
    mid = (addr & low_mask) >> 1;
    high = (addr >> (log_cols + 1)) << (log_cols - 1);
    return high | mid;
  endfunction

  function automatic logic [MaxTileLog-1:0] bit_reverse(logic [MaxTileLog-1:0] value,
                                                        logic [ShapeBits-1:0] width);
    logic [MaxTileLog-1:0] result;
    result = '0;
    for (int unsigned i = 0; i < MaxTileLog; i++) begin
      if (i < int'(width)) begin
        result[int'(width)-1-i] = value[i];
      end
    end
    return result;
  endfunction

  // UNIT COMMANDS
  // One transfer command describes the load or the store of one tile. Segment i starts at
  // seg_addr + i * seg_stride and holds 2^seg_log elements. With column_layout, segment i is
  // column i of the tile and its element e is row e; otherwise segment i is row i and element e
  // is column e. The store takes rows in bit-reversed order over log_rows bits.
  typedef struct packed {
    buf_idx_t buffer;
    pass_t    pass;
    vector_t  vector;         // vector of segment 0
    logic     per_vector;     // segment i belongs to vector + i
    addr_t    seg_addr;       // byte address of segment 0
    logic     addr_carry;     // seg_addr has already carried past 2^64
    addr_t    seg_stride;     // bytes from one segment start to the next
    count_t   num_segs;
    shape_t   seg_log;
    logic     column_layout;
    shape_t   log_rows;
    shape_t   log_cols;
    logic     factor;         // pre-scale on the load, a factor on the store
    logic     last_tile;      // last tile of the job
  } ksv_ntt_xfer_cmd_t;

  typedef struct packed {
    buf_idx_t buffer;
    shape_t   log_rows;  // m, the stages of the tile
    shape_t   log_cols;
    shape_t   tw_shift;  // m_0 - m_p, the twiddle table stride of the pass
  } ksv_ntt_bfly_cmd_t;

  // Factor streams. One command per tile that takes factors on that side, in tile order.
  // F(r, b) for segment r and element b, row-major:
  //   FactorPre   single pass a * g^b, pass 0 of several S_t * (g^R_1)^r * g^b
  //   FactorPost  single pass c * h^b, last pass S_t * (h^M)^r * h^b
  //   FactorInter column pass p, X_t^r * w_Rp^(r * b)
  // restart marks the first tile of a vector (Pre, Post) or of a sub-problem (Inter), where
  // S_t starts at a or c and X_t at one; every other tile advances S_t or X_t by the ratio to
  // the power 2^col_log.
  typedef enum logic [1:0] {
    FactorPre   = 2'd0,
    FactorPost  = 2'd1,
    FactorInter = 2'd2
  } factor_kind_e;

  typedef struct packed {
    factor_kind_e kind;
    pass_t        pass;
    count_t       num_rows;
    shape_t       col_log;
    logic         restart;
  } ksv_ntt_factor_cmd_t;

  // Meta of the load and store sides through ksv_ntt_scale
  typedef struct packed {
    buf_idx_t              buffer;
    logic [MaxTileLog-1:0] addr;
    logic                  tile_last;  // last element of the tile
  } ksv_ntt_ld_meta_t;

  typedef struct packed {
    logic upper;      // element 1 of its beat
    logic tile_last;  // last element of the tile
  } ksv_ntt_st_meta_t;

  // EVENTS AND RECORD
  // An event reaches the sequencer exactly one cycle after its event cycle.
  typedef struct packed {
    logic        valid;
    pass_t       pass;
    vector_t     vector;
    ntt_status_e code;    // AddressRange, ReadError or WriteError
    logic [1:0]  resp;    // AXI response of a ReadError or WriteError
  } ksv_ntt_event_t;

  typedef struct packed {
    job_id_t     job_id;
    ntt_status_e status;
    logic [1:0]  resp;
    pass_t       pass;
    vector_t     vector;
  } ksv_ntt_record_t;

  // Per-cycle counter events
  typedef struct packed {
    logic [1:0] butterflies;
    logic       read_beat;
    logic       write_beat;
    logic       tile_wait;
    logic       port_stall;
  } ksv_ntt_perf_t;

  // AXI4 WRITE MANAGER
  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    addr_t                addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [3:0]           cache;
    logic [2:0]           prot;
  } axi_aw_t;

  typedef struct packed {
    logic [AxiDataBits-1:0] data;
    logic [AxiStrbBits-1:0] strb;
    logic                   last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [1:0]           resp;
  } axi_b_t;

  typedef struct packed {
    axi_aw_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
  } axi_wr_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
  } axi_wr_rsp_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
