// Twiddle unit: roots by squaring, the butterfly twiddle table and the two factor streams.
module ksv_ntt_twiddle
  import ksv_ntt_pkg::*;
#(
    parameter  ksv_ntt_cfg_t Cfg      = KsvNttCfg,
    localparam int unsigned  NumLanes = Cfg.NumLanes,
    localparam int unsigned  T        = Cfg.TileLog,
    localparam int unsigned  W        = Cfg.ElemWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          job_start_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the ring values, the context and the split are read here.
    input  ksv_ntt_job_t  job_i,
    input  ksv_ntt_plan_t plan_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic          table_ready_o,

    input  logic [NumLanes-1:0]        tw_rd_en_i,
    input  logic [NumLanes-1:0][T-2:0] tw_rd_addr_i,
    output logic [NumLanes-1:0][W-1:0] tw_rd_data_o,

    input  ksv_ntt_factor_cmd_t         ld_cmd_i,
    input  logic                        ld_cmd_valid_i,
    output logic                        ld_cmd_ready_o,
    output logic                [W-1:0] ld_factor_o,
    output logic                        ld_factor_valid_o,
    input  logic                        ld_factor_ready_i,

    input  ksv_ntt_factor_cmd_t         st_cmd_i,
    input  logic                        st_cmd_valid_i,
    output logic                        st_cmd_ready_o,
    output logic                [W-1:0] st_factor_o,
    output logic                        st_factor_valid_o,
    input  logic                        st_factor_ready_i,

    input  logic abandon_i,
    output logic idle_o
);

  // SIZES
  // A value of a stream is made from the one RingDepth places back once the chains are
  // seeded, so RingDepth must exceed the multiplier latency with the operand read and the
  // result write. It also covers the widest column block of a column pass.
  localparam int unsigned MulLatency = mont_latency(W);
  localparam int unsigned LatencyLog = $clog2(MulLatency + 4);
  localparam int unsigned ColumnLog = (T - 1) / 2;
  localparam int unsigned RingLog = (LatencyLog > ColumnLog) ? LatencyLog : ColumnLog;
  localparam int unsigned RingDepth = 2 ** RingLog;
  localparam int unsigned OutDepth = RingDepth + MulLatency + 8;
  localparam int unsigned SlotBits = 6;
  localparam int unsigned ChainBits = SlotBits + 2;
  localparam int unsigned TableDepth = 2 ** (T - 1);

  if (Cfg.MaxLog + RingLog >= 2 ** SlotBits) begin : gen_slot_check
    $error("ksv_ntt_twiddle: MaxLog + RingLog must stay below 64 power slots");
  end

  typedef logic [ChainBits-1:0] chain_addr_t;
  typedef logic [SlotBits-1:0] slot_t;

  localparam logic [1:0] ChainW = 2'd0;
  localparam logic [1:0] ChainG = 2'd1;
  localparam logic [1:0] ChainH = 2'd2;
  localparam chain_addr_t OneAddr = {2'd3, slot_t'(0)};

  // Requesters of the multiplier
  localparam int unsigned NumUnits = 4;
  localparam logic [1:0] UnitRoots = 2'd0;
  localparam logic [1:0] UnitTable = 2'd1;
  localparam logic [1:0] UnitLoad = 2'd2;
  localparam logic [1:0] UnitStore = 2'd3;

  typedef struct packed {
    logic [1:0]         op;
    count_t             index;
    logic               head_wr;
    logic               seal;     // last of the values held back at the start of a run
    logic [RingLog-1:0] aux;
  } payload_t;

  typedef struct packed {
    logic [1:0] unit;
    payload_t   payload;
  } mul_meta_t;

  typedef struct packed {
    logic         grid;
    logic         step;
    logic         restart;
    logic         a_one;
    logic         load_seed;
    shape_t       col_log;
    count_t       rows;
    chain_addr_t  q_base;
    chain_addr_t  a_base;
    logic [W-1:0] seed;
  } run_t;

  // JOB CONSTANTS
  logic                  single;
  logic  [        W-1:0] one;
  slot_t                 log_n;
  slot_t                 first_log;
  slot_t                 last_log;
  slot_t [MaxPasses-1:0] rest_log;  // log2 R_p

  assign one       = job_i.ctx.mont_one[W-1:0];
  assign single    = (plan_i.split.num_passes == 3'd1);
  assign log_n     = slot_t'(plan_i.log_n);
  assign first_log = slot_t'(plan_i.split.pass_log[0]);

  always_comb begin
    last_log = '0;
    for (int unsigned p = 0; p < MaxPasses; p++) begin
      if (3'(p) == plan_i.split.num_passes - 3'd1) begin
        last_log = slot_t'(plan_i.split.pass_log[p]);
      end
    end
    for (int unsigned p = 0; p < MaxPasses; p++) begin
      rest_log[p] = '0;
      for (int unsigned q = p; q < MaxPasses; q++) begin
        if (3'(q) < plan_i.split.num_passes) begin
          rest_log[p] += slot_t'(plan_i.split.pass_log[q]);
        end
      end
    end
  end

  // Pre and post streams run S * A^r * Q^b, inter-pass streams (X * w^b)^r. Q, A and w are
  // powers of two of g, h or the root, so each is a slot of its squaring chain.
  function automatic run_t factor_run(ksv_ntt_factor_cmd_t cmd);
    run_t run;
    run           = '0;
    run.rows      = cmd.num_rows;
    run.col_log   = cmd.col_log;
    run.restart   = cmd.restart;
    run.a_one     = single;
    run.step      = !single;
    run.load_seed = cmd.restart || single;
    unique case (cmd.kind)
      FactorPre: begin
        run.seed   = job_i.desc.pre_mul[W-1:0];
        run.q_base = {ChainG, slot_t'(0)};
        run.a_base = {ChainG, log_n - first_log};
      end
      FactorPost: begin
        run.seed   = job_i.desc.post_mul[W-1:0];
        run.q_base = {ChainH, slot_t'(0)};
        run.a_base = {ChainH, log_n - last_log};
      end
      default: begin
        run.grid      = 1'b1;
        run.step      = 1'b0;
        run.load_seed = 1'b0;
        run.q_base    = {ChainW, log_n - rest_log[cmd.pass]};
      end
    endcase
    return run;
  endfunction

  // COMMAND QUEUES
  logic                ld_cmd_valid;
  logic                st_cmd_valid;
  ksv_ntt_factor_cmd_t ld_cmd;
  ksv_ntt_factor_cmd_t st_cmd;
  logic                ld_run_ready;
  logic                st_run_ready;
  logic                roots_ready;
  logic                queue_clear;

  assign queue_clear = job_start_i || abandon_i;

  ksv_fifo #(
      .T    (ksv_ntt_factor_cmd_t),
      .Depth(2)
  ) u_ld_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (queue_clear),
      .in_i       (ld_cmd_i),
      .in_valid_i (ld_cmd_valid_i),
      .in_ready_o (ld_cmd_ready_o),
      .out_o      (ld_cmd),
      .out_valid_o(ld_cmd_valid),
      .out_ready_i(ld_run_ready && roots_ready),
      // verilator lint_off PINCONNECTEMPTY
      // The command queue only buffers, its count is not needed.
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  ksv_fifo #(
      .T    (ksv_ntt_factor_cmd_t),
      .Depth(2)
  ) u_st_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (queue_clear),
      .in_i       (st_cmd_i),
      .in_valid_i (st_cmd_valid_i),
      .in_ready_o (st_cmd_ready_o),
      .out_o      (st_cmd),
      .out_valid_o(st_cmd_valid),
      .out_ready_i(st_run_ready && roots_ready),
      // verilator lint_off PINCONNECTEMPTY
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // TABLE RUN
  // The table is u^i for i < N_0 / 2 with u = w^(2^(k - m_0)), one row from one.
  logic table_wanted_q;
  logic table_run_ready;
  run_t table_run;

  always_comb begin
    table_run           = '0;
    table_run.rows      = count_t'(1);
    table_run.col_log   = shape_t'(first_log - 1'b1);
    table_run.a_one     = 1'b1;
    table_run.load_seed = 1'b1;
    table_run.seed      = one;
    table_run.q_base    = {ChainW, log_n - first_log};
    table_run.a_base    = OneAddr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_wanted_q <= 1'b0;
    end else if (job_start_i) begin
      table_wanted_q <= 1'b1;
    end else if (abandon_i || (roots_ready && table_run_ready)) begin
      table_wanted_q <= 1'b0;
    end
  end

  // ISSUE
  logic        [NumUnits-1:0] prop_valid;
  logic        [NumUnits-1:0] grant;
  chain_addr_t                table_chain_addr;
  chain_addr_t                ld_chain_addr;
  chain_addr_t                st_chain_addr;
  chain_addr_t                chain_rd_addr;
  logic        [       W-1:0] chain_rd_data;

  ksv_rr_arb #(
      .N(NumUnits)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (prop_valid),
      .accept_i(1'b1),
      .gnt_o   (grant),
      // verilator lint_off PINCONNECTEMPTY
      // Any grant is taken, so the grant vector alone is enough.
      .valid_o ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_comb begin
    unique case (1'b1)
      grant[UnitLoad]:  chain_rd_addr = ld_chain_addr;
      grant[UnitStore]: chain_rd_addr = st_chain_addr;
      default:          chain_rd_addr = table_chain_addr;
    endcase
  end

  // OPERANDS
  logic                            issued_q;
  logic      [         1:0]        issued_unit_q;
  logic      [NumUnits-1:0][W-1:0] op_a;
  logic      [NumUnits-1:0][W-1:0] op_b;
  logic      [NumUnits-1:0]        op_b_chain;
  payload_t  [NumUnits-1:0]        op_payload;
  mul_meta_t                       mul_meta;
  logic      [       W-1:0]        mul_a;
  logic      [       W-1:0]        mul_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q      <= 1'b0;
      issued_unit_q <= '0;
    end else begin
      issued_q <= (grant != '0);
      for (int unsigned u = 0; u < NumUnits; u++) begin
        if (grant[u]) begin
          issued_unit_q <= 2'(u);
        end
      end
    end
  end

  assign mul_a                 = op_a[issued_unit_q];
  assign mul_b                 = op_b_chain[issued_unit_q] ? chain_rd_data : op_b[issued_unit_q];
  assign mul_meta.unit         = issued_unit_q;
  assign mul_meta.payload      = op_payload[issued_unit_q];
  assign op_b_chain[UnitRoots] = 1'b0;

  // MULTIPLIER
  logic                     result_valid;
  logic      [       W-1:0] result;
  mul_meta_t                result_meta;
  logic      [NumUnits-1:0] unit_result;

  ksv_ntt_mul #(
      .ElemWidth(W),
      .meta_t   (mul_meta_t)
  ) u_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issued_q),
      .a_i        (mul_a),
      .b_i        (mul_b),
      .meta_i     (mul_meta),
      .modulus_i  (job_i.ctx.modulus[W-1:0]),
      .ninv_i     (job_i.ctx.mont_ninv),
      .out_valid_o(result_valid),
      .result_o   (result),
      .meta_o     (result_meta)
  );

  always_comb begin
    for (int unsigned u = 0; u < NumUnits; u++) begin
      unit_result[u] = result_valid && (result_meta.unit == 2'(u));
    end
  end

  // ROOTS
  // A single pass reads slots up to RingLog only. Several passes read up to about k + RingLog.
  logic  roots_idle;
  slot_t top_slot;

  assign top_slot = single ? slot_t'(RingLog) : log_n + slot_t'(RingLog);

  ksv_ntt_twiddle_roots #(
      .ElemWidth(W),
      .SlotBits (SlotBits),
      .payload_t(payload_t)
  ) u_roots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (job_start_i),
      .abandon_i       (abandon_i),
      .top_slot_i      (top_slot),
      .root_i          (job_i.desc.root[W-1:0]),
      .pre_ratio_i     (job_i.desc.pre_ratio[W-1:0]),
      .post_ratio_i    (job_i.desc.post_ratio[W-1:0]),
      .one_i           (one),
      .prop_valid_o    (prop_valid[UnitRoots]),
      .grant_i         (grant[UnitRoots]),
      .op_a_o          (op_a[UnitRoots]),
      .op_b_o          (op_b[UnitRoots]),
      .op_payload_o    (op_payload[UnitRoots]),
      .result_valid_i  (unit_result[UnitRoots]),
      .result_i        (result),
      .result_payload_i(result_meta.payload),
      .rd_addr_i       (chain_rd_addr),
      .rd_data_o       (chain_rd_data),
      .ready_o         (roots_ready),
      .idle_o          (roots_idle)
  );

  // TABLE STREAM
  logic             table_value_valid;
  logic     [W-1:0] table_value;
  // verilator lint_off UNUSEDSIGNAL
  payload_t         table_value_meta;  // the index alone, below 2^(T-1)
  // verilator lint_on UNUSEDSIGNAL
  logic             table_idle;

  ksv_ntt_twiddle_stream #(
      .ElemWidth(W),
      .RingLog  (RingLog),
      .ChainBits(ChainBits),
      .OutDepth (OutDepth),
      .HasHead  (1'b0),
      .HasGrid  (1'b0),
      .UseCredit(1'b0),
      .run_t    (run_t),
      .payload_t(payload_t)
  ) u_table_stream (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (job_start_i),
      .abandon_i        (abandon_i),
      .run_i            (table_run),
      .run_valid_i      (table_wanted_q && roots_ready),
      .run_ready_o      (table_run_ready),
      .one_i            (one),
      .one_addr_i       (OneAddr),
      .prop_valid_o     (prop_valid[UnitTable]),
      .prop_chain_addr_o(table_chain_addr),
      .grant_i          (grant[UnitTable]),
      .op_a_o           (op_a[UnitTable]),
      .op_b_o           (op_b[UnitTable]),
      .op_b_chain_o     (op_b_chain[UnitTable]),
      .op_payload_o     (op_payload[UnitTable]),
      .result_valid_i   (unit_result[UnitTable]),
      .result_i         (result),
      .result_payload_i (result_meta.payload),
      .value_valid_o    (table_value_valid),
      .value_o          (table_value),
      .value_payload_o  (table_value_meta),
      .out_pop_i        (1'b0),
      .idle_o           (table_idle)
  );

  // LOAD AND STORE STREAMS
  logic             ld_value_valid;
  logic     [W-1:0] ld_value;
  // verilator lint_off UNUSEDSIGNAL
  payload_t         ld_value_meta;  // index and seal only
  payload_t         st_value_meta;
  // verilator lint_on UNUSEDSIGNAL
  logic             ld_idle;
  logic             ld_pop;
  logic             st_value_valid;
  logic     [W-1:0] st_value;
  logic             st_idle;
  logic             st_pop;

  assign ld_pop = ld_factor_valid_o && ld_factor_ready_i;
  assign st_pop = st_factor_valid_o && st_factor_ready_i;

  ksv_ntt_twiddle_stream #(
      .ElemWidth(W),
      .RingLog  (RingLog),
      .ChainBits(ChainBits),
      .OutDepth (OutDepth),
      .HasHead  (1'b1),
      .HasGrid  (1'b0),
      .UseCredit(1'b1),
      .run_t    (run_t),
      .payload_t(payload_t)
  ) u_ld_stream (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (job_start_i),
      .abandon_i        (abandon_i),
      .run_i            (factor_run(ld_cmd)),
      .run_valid_i      (ld_cmd_valid && roots_ready),
      .run_ready_o      (ld_run_ready),
      .one_i            (one),
      .one_addr_i       (OneAddr),
      .prop_valid_o     (prop_valid[UnitLoad]),
      .prop_chain_addr_o(ld_chain_addr),
      .grant_i          (grant[UnitLoad]),
      .op_a_o           (op_a[UnitLoad]),
      .op_b_o           (op_b[UnitLoad]),
      .op_b_chain_o     (op_b_chain[UnitLoad]),
      .op_payload_o     (op_payload[UnitLoad]),
      .result_valid_i   (unit_result[UnitLoad]),
      .result_i         (result),
      .result_payload_i (result_meta.payload),
      .value_valid_o    (ld_value_valid),
      .value_o          (ld_value),
      .value_payload_o  (ld_value_meta),
      .out_pop_i        (ld_pop),
      .idle_o           (ld_idle)
  );

  ksv_ntt_twiddle_stream #(
      .ElemWidth(W),
      .RingLog  (RingLog),
      .ChainBits(ChainBits),
      .OutDepth (OutDepth),
      .HasHead  (1'b1),
      .HasGrid  (1'b1),
      .UseCredit(1'b1),
      .run_t    (run_t),
      .payload_t(payload_t)
  ) u_st_stream (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (job_start_i),
      .abandon_i        (abandon_i),
      .run_i            (factor_run(st_cmd)),
      .run_valid_i      (st_cmd_valid && roots_ready),
      .run_ready_o      (st_run_ready),
      .one_i            (one),
      .one_addr_i       (OneAddr),
      .prop_valid_o     (prop_valid[UnitStore]),
      .prop_chain_addr_o(st_chain_addr),
      .grant_i          (grant[UnitStore]),
      .op_a_o           (op_a[UnitStore]),
      .op_b_o           (op_b[UnitStore]),
      .op_b_chain_o     (op_b_chain[UnitStore]),
      .op_payload_o     (op_payload[UnitStore]),
      .result_valid_i   (unit_result[UnitStore]),
      .result_i         (result),
      .result_payload_i (result_meta.payload),
      .value_valid_o    (st_value_valid),
      .value_o          (st_value),
      .value_payload_o  (st_value_meta),
      .out_pop_i        (st_pop),
      .idle_o           (st_idle)
  );

  // FACTOR QUEUES
  // The values of a run up to RingDepth are made by doubling, at a few per multiplier latency.
  // They are held in the queue and released together when the last of them lands, so each
  // tile reaches its consumer at one factor per cycle from its first factor on. The queue
  // covers the held values and the credit loop.
  localparam int unsigned QueueCountBits = $clog2(OutDepth + 1);

  logic                      ld_release;
  logic                      st_release;
  logic [QueueCountBits-1:0] ld_release_count;
  logic [QueueCountBits-1:0] st_release_count;
  logic                      ld_out_empty;
  logic                      st_out_empty;

  always_comb begin
    ld_release       = ld_value_valid && !abandon_i
                    && (ld_value_meta.seal || (ld_value_meta.index >> RingLog) != '0);
    st_release       = st_value_valid && !abandon_i
                    && (st_value_meta.seal || (st_value_meta.index >> RingLog) != '0);
    ld_release_count = ld_value_meta.seal ? QueueCountBits'(ld_value_meta.index + 1'b1)
                                          : QueueCountBits'(1);
    st_release_count = st_value_meta.seal ? QueueCountBits'(st_value_meta.index + 1'b1)
                                          : QueueCountBits'(1);
  end

  ksv_ntt_twiddle_queue #(
      .Width(W),
      .Depth(OutDepth)
  ) u_ld_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (queue_clear),
      .push_i         (ld_value_valid && !abandon_i),
      .push_data_i    (ld_value),
      .release_i      (ld_release),
      .release_count_i(ld_release_count),
      .out_o          (ld_factor_o),
      .out_valid_o    (ld_factor_valid_o),
      .out_ready_i    (ld_factor_ready_i),
      .empty_o        (ld_out_empty)
  );

  ksv_ntt_twiddle_queue #(
      .Width(W),
      .Depth(OutDepth)
  ) u_st_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (queue_clear),
      .push_i         (st_value_valid && !abandon_i),
      .push_data_i    (st_value),
      .release_i      (st_release),
      .release_count_i(st_release_count),
      .out_o          (st_factor_o),
      .out_valid_o    (st_factor_valid_o),
      .out_ready_i    (st_factor_ready_i),
      .empty_o        (st_out_empty)
  );

  // TWIDDLE TABLE
  // Reads are registered before the RAM, so data follows the address by two cycles.
  logic table_ready_q;
  logic table_wr;
  logic [T-2:0] table_wr_addr;
  logic [T-2:0] table_last;

  assign table_wr      = table_value_valid && !abandon_i;
  assign table_wr_addr = table_value_meta.index[T-2:0];
  assign table_last    = (T - 1)'((count_t'(1) << (first_log - 1'b1)) - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_ready_q <= 1'b0;
    end else if (job_start_i) begin
      table_ready_q <= 1'b0;
    end else if (table_wr && table_wr_addr == table_last) begin
      table_ready_q <= 1'b1;
    end
  end

  assign table_ready_o = table_ready_q && !job_start_i;

  logic [NumLanes-1:0]        rd_en_q;
  logic [NumLanes-1:0][T-2:0] rd_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q <= '0;
    end else begin
      rd_en_q <= tw_rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_addr_q <= tw_rd_addr_i;
  end

  for (genvar l = 0; l < NumLanes; l++) begin : gen_table
    ksv_ram_1rw #(
        .Depth(TableDepth),
        .Width(W)
    ) u_copy (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (table_wr || rd_en_q[l]),
        .wr_i     (table_wr),
        .addr_i   (table_wr ? table_wr_addr : rd_addr_q[l]),
        .wr_data_i(table_value),
        .rd_data_o(tw_rd_data_o[l])
    );
  end

  // IDLE
  // A command in its handshake cycle already counts as work
  assign idle_o = roots_idle && table_idle && ld_idle && st_idle && !table_wanted_q
               && !ld_cmd_valid && !st_cmd_valid && !ld_cmd_valid_i && !st_cmd_valid_i
               && ld_out_empty && st_out_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_ld_cmd_stable;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      ld_cmd_valid_i && !ld_cmd_ready_o |=> ld_cmd_valid_i && $stable(
        ld_cmd_i
    );
  endproperty
  assert property (p_ld_cmd_stable);

  property p_st_cmd_stable;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      st_cmd_valid_i && !st_cmd_ready_o |=> st_cmd_valid_i && $stable(
        st_cmd_i
    );
  endproperty
  assert property (p_st_cmd_stable);

  property p_ld_factor_stable;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      ld_factor_valid_o && !ld_factor_ready_i |=> ld_factor_valid_o && $stable(
        ld_factor_o
    );
  endproperty
  assert property (p_ld_factor_stable);

  property p_st_factor_stable;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      st_factor_valid_o && !st_factor_ready_i |=> st_factor_valid_o && $stable(
        st_factor_o
    );
  endproperty
  assert property (p_st_factor_stable);

  property p_ld_kind;
    @(posedge clk_i) disable iff (!rst_ni) ld_cmd_valid |-> ld_cmd.kind == FactorPre;
  endproperty
  assert property (p_ld_kind);

  property p_st_kind;
    @(posedge clk_i) disable iff (!rst_ni)
      st_cmd_valid |-> st_cmd.kind == FactorPost || st_cmd.kind == FactorInter;
  endproperty
  assert property (p_st_kind);

  property p_one_result_owner;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        unit_result
    );
  endproperty
  assert property (p_one_result_owner);

  // The lanes read the table only once it is complete, so reads never meet writes
  property p_read_after_ready;
    @(posedge clk_i) disable iff (!rst_ni) tw_rd_en_i != '0 |-> table_ready_o;
  endproperty
  assert property (p_read_after_ready);

  for (genvar l = 0; l < NumLanes; l++) begin : gen_table_check
    property p_no_read_on_write;
      @(posedge clk_i) disable iff (!rst_ni) !(table_wr && rd_en_q[l]);
    endproperty
    assert property (p_no_read_on_write);
  end

  property p_table_in_range;
    @(posedge clk_i) disable iff (!rst_ni) table_wr |-> table_wr_addr <= table_last;
  endproperty
  assert property (p_table_in_range);

  property p_start_idle;
    @(posedge clk_i) disable iff (!rst_ni) job_start_i |-> idle_o;
  endproperty
  assert property (p_start_idle);

  // No factor leaves while a job is abandoned
  property p_abandon_no_push;
    @(posedge clk_i) disable iff (!rst_ni) abandon_i |=> !ld_factor_valid_o && !st_factor_valid_o;
  endproperty
  assert property (p_abandon_no_push);
`endif

endmodule
