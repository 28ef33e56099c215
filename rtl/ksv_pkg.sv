// Shared configuration, message and bus types of the SpMV engine.
package ksv_pkg;

  // Package constants serve several units and the testbench, so some are
  // unused in any one build.
  /* verilator lint_off UNUSEDPARAM */

  // CONFIGURATION
  typedef struct packed {
    int unsigned NumTags;
    int unsigned NumOpenRows;
    int unsigned Lanes;
    int unsigned StructBursts;
    int unsigned CoefLines;
    int unsigned WitnessCacheLines;
    int unsigned OutDepth;
    int unsigned JobDepth;
    int unsigned NumContexts;
    int unsigned ElemWidth;
    bit          WitnessCache;
    bit          SatChecker;
  } ksv_cfg_t;

  localparam ksv_cfg_t KsvFullCfg = '{
      NumTags: 256,
      NumOpenRows: 256,
      Lanes: 4,
      StructBursts: 16,
      CoefLines: 1024,
      WitnessCacheLines: 2048,
      OutDepth: 32,
      JobDepth: 8,
      NumContexts: 4,
      ElemWidth: 256,
      WitnessCache: 1'b1,
      SatChecker: 1'b1
  };

  localparam ksv_cfg_t KsvLiteCfg = '{
      NumTags: 256,
      NumOpenRows: 256,
      Lanes: 4,
      StructBursts: 16,
      CoefLines: 1024,
      WitnessCacheLines: 2048,
      OutDepth: 32,
      JobDepth: 8,
      NumContexts: 4,
      ElemWidth: 256,
      WitnessCache: 1'b0,
      SatChecker: 1'b0
  };

  // FIXED WIDTHS
  localparam int unsigned ElemBits = 256;
  localparam int unsigned RowBits = 32;
  localparam int unsigned ColBits = 32;
  localparam int unsigned AddrBits = 64;
  localparam int unsigned WitLenBits = 33;
  localparam int unsigned TableIdxBits = 20;
  localparam int unsigned TableLenBits = 21;
  localparam int unsigned SmallBits = 31;
  localparam int unsigned NinvBits = 64;
  localparam int unsigned MuBits = 33;
  localparam int unsigned NBitsBits = 9;
  localparam int unsigned CtxIdxBits = 2;
  localparam int unsigned JobIdBits = 16;
  localparam int unsigned TagBits = 8;
  localparam int unsigned NumMatrices = 3;

  localparam int unsigned AxiIdBits = 8;
  localparam int unsigned AxiDataBits = 512;
  localparam int unsigned AxiStrbBits = AxiDataBits / 8;
  localparam int unsigned ApbAddrBits = 12;
  localparam int unsigned ApbDataBits = 32;
  localparam int unsigned AxisDataBits = 256;
  localparam int unsigned AxisUserBits = 32;

  // Port 0 read IDs
  localparam int unsigned StructIdBase = 0;
  localparam int unsigned CoefIdBase = 16;
  localparam int unsigned NumCoefFills = 16;
  localparam int unsigned FillIdxBits = $clog2(NumCoefFills);

  // Multiplier intake sizes in ksv_acc, which set gather's credits
  localparam int unsigned SmallIntakeDepth = 32;
  localparam int unsigned MontIntakeDepth = 48;

  typedef logic [ElemBits-1:0] elem_t;
  typedef logic [RowBits-1:0] row_t;
  typedef logic [ColBits-1:0] col_t;
  typedef logic [AddrBits-1:0] addr_t;
  typedef logic [WitLenBits-1:0] wit_len_t;
  typedef logic [TableLenBits-1:0] table_len_t;
  typedef logic [JobIdBits-1:0] job_id_t;
  typedef logic signed [SmallBits-1:0] small_coef_t;
  typedef logic [FillIdxBits-1:0] fill_idx_t;

  typedef enum logic [1:0] {
    MatA = 2'd0,
    MatB = 2'd1,
    MatC = 2'd2
  } matrix_e;

  // STATUS CODES
  typedef enum logic [3:0] {
    StatusOk            = 4'd0,
    StatusColumnRange   = 4'd1,
    StatusPointerOrder  = 4'd2,
    StatusTableRange    = 4'd3,
    StatusStructSlverr  = 4'd4,
    StatusStructDecerr  = 4'd5,
    StatusTableSlverr   = 4'd6,
    StatusTableDecerr   = 4'd7,
    StatusWitnessSlverr = 4'd8,
    StatusWitnessDecerr = 4'd9,
    StatusAbort         = 4'd10
  } status_e;

  // AXI4 response codes
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // JOB REGISTERS
  typedef struct packed {
    addr_t ptr_base;
    addr_t entry_base;
  } ksv_matrix_desc_t;

  typedef struct packed {
    ksv_matrix_desc_t [NumMatrices-1:0] matrix;        // indexed by matrix_e
    addr_t                              witness_base;
    wit_len_t                           witness_len;
    row_t                               num_rows;
    addr_t                              table_base;
    table_len_t                         table_len;
    logic [CtxIdxBits-1:0]              context_idx;
    logic                               mont_domain;   // witness in Montgomery form
    logic                               check_en;
    job_id_t                            job_id;
  } ksv_desc_t;

  typedef struct packed {
    elem_t                modulus;
    logic [NinvBits-1:0]  mont_ninv;
    logic [MuBits-1:0]    barrett_mu;
    logic [NBitsBits-1:0] nbits;
  } ksv_context_t;

  typedef struct packed {
    ksv_desc_t    desc;
    ksv_context_t ctx;
  } ksv_job_t;

  // INTER-UNIT MESSAGES
  typedef struct packed {
    row_t                   row;
    logic [NumMatrices-1:0] empty;  // matrix has no entry in this row
  } ksv_row_open_t;

  typedef struct packed {
    row_t    row;
    matrix_e matrix;
    logic    last;    // last entry of the row in this matrix
  } ksv_count_t;

  typedef struct packed {
    row_t        row;
    matrix_e     matrix;
    col_t        column;
    logic [31:0] coef_word;
  } ksv_entry_t;

  // A table entry that missed leaves ksv_coef with pending set and no value.
  // Its coefficient follows as the fill result of register fill, allocation fill_gen.
  typedef struct packed {
    row_t      row;
    matrix_e   matrix;
    col_t      column;
    logic      is_table;
    logic      pending;
    fill_idx_t fill;
    logic      fill_gen;
    elem_t     coef;      // table element, or the small value sign-extended
  } ksv_centry_t;

  // Fill result from ksv_coef to ksv_gather, sent without backpressure
  typedef struct packed {
    fill_idx_t fill;
    logic      gen;
    logic      failed;  // SLVERR or DECERR, value is not valid
    elem_t     value;
  } ksv_fill_result_t;

  typedef struct packed {
    row_t    row;
    matrix_e matrix;
  } ksv_mul_meta_t;

  typedef struct packed {
    row_t    row;
    matrix_e matrix;
    elem_t   value;
  } ksv_product_t;

  typedef struct packed {
    row_t  row;
    elem_t az;
    elem_t bz;
    elem_t cz;
  } ksv_row_out_t;

  typedef struct packed {
    logic    valid;
    row_t    row;
    status_e code;
  } ksv_err_t;

  typedef struct packed {
    logic valid;  // at least one row was checked and failed
    row_t row;    // first failing row
  } ksv_check_t;

  // AXI4 READ MANAGER
  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    addr_t                addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [3:0]           cache;
    logic [2:0]           prot;
  } axi_ar_t;

  typedef struct packed {
    logic [AxiIdBits-1:0]   id;
    logic [AxiDataBits-1:0] data;
    logic [1:0]             resp;
    logic                   last;
  } axi_r_t;

  typedef struct packed {
    axi_ar_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_rd_req_t;

  typedef struct packed {
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rd_rsp_t;

  // APB4 SUBORDINATE
  typedef struct packed {
    logic [ApbAddrBits-1:0]   paddr;
    logic [2:0]               pprot;
    logic                     psel;
    logic                     penable;
    logic                     pwrite;
    logic [ApbDataBits-1:0]   pwdata;
    logic [ApbDataBits/8-1:0] pstrb;
  } apb_req_t;

  typedef struct packed {
    logic [ApbDataBits-1:0] prdata;
    logic                   pready;
    logic                   pslverr;
  } apb_rsp_t;

  // AXI4-STREAM MANAGER
  typedef struct packed {
    logic [AxisDataBits-1:0] tdata;
    logic [AxisUserBits-1:0] tuser;
    logic                    tlast;
    logic                    tvalid;
  } axis_req_t;

  typedef struct packed {logic tready;} axis_rsp_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
