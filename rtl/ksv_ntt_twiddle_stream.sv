// Geometric factor stream with interleaved product chains, one value per granted cycle.
module ksv_ntt_twiddle_stream
  import ksv_ntt_pkg::*;
#(
    parameter  int unsigned ElemWidth  = 256,
    parameter  int unsigned RingLog    = 6,
    parameter  int unsigned ChainBits  = 8,
    parameter  int unsigned OutDepth   = 40,
    parameter  bit          HasHead    = 1'b1,
    parameter  bit          HasGrid    = 1'b1,
    parameter  bit          UseCredit  = 1'b1,
    parameter  type         run_t      = logic,
    parameter  type         payload_t  = logic,
    localparam int unsigned RingDepth  = 2 ** RingLog,
    localparam int unsigned CreditBits = $clog2(OutDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic abandon_i,

    input  run_t run_i,
    input  logic run_valid_i,
    output logic run_ready_o,

    input logic [ElemWidth-1:0] one_i,
    input logic [ChainBits-1:0] one_addr_i,

    output logic                 prop_valid_o,
    output logic [ChainBits-1:0] prop_chain_addr_o,
    input  logic                 grant_i,

    output logic     [ElemWidth-1:0] op_a_o,
    output logic     [ElemWidth-1:0] op_b_o,
    output logic                     op_b_chain_o,  // b is the chain RAM's read data instead
    output payload_t                 op_payload_o,

    input logic                     result_valid_i,
    input logic     [ElemWidth-1:0] result_i,
    // verilator lint_off UNUSEDSIGNAL
    // A stream without head or grid RAM ignores their fields.
    input payload_t                 result_payload_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic                     value_valid_o,
    output logic     [ElemWidth-1:0] value_o,
    output payload_t                 value_payload_o,
    input  logic                     out_pop_i,

    output logic idle_o
);

  localparam int unsigned LevelBits = $clog2(RingLog + 1);
  localparam int unsigned FlightBits = 8;

  typedef logic [RingLog-1:0] ring_addr_t;
  typedef logic [LevelBits-1:0] level_t;

  typedef enum logic [2:0] {
    StIdle,
    StStep,
    StSeedGrid,
    StGrow,
    StValue
  } state_e;

  typedef enum logic [2:0] {
    SrcSeed,
    SrcOne,
    SrcRing,
    SrcHead,
    SrcGrid
  } src_e;

  // Payload operations, shared with the result path
  localparam logic [1:0] OpValue = 2'd0;
  localparam logic [1:0] OpSeed = 2'd1;
  localparam logic [1:0] OpPower = 2'd2;  // X_t^(2^j) of a grid, kept in the head RAM
  localparam logic [1:0] OpGrid = 2'd3;

  // RUN REGISTERS
  state_e                      state_q;
  logic                        grid_q;
  logic                        restart_q;
  logic                        a_one_q;
  logic                        head_on_q;
  shape_t                      col_log_q;
  count_t                      last_q;
  logic       [ ChainBits-1:0] q_base_q;
  logic       [ ChainBits-1:0] a_base_q;
  logic       [ ElemWidth-1:0] seed_q;

  // Value position
  count_t                      index_q;
  level_t                      level_q;
  logic                        first_q;
  logic                        at_pow_q;
  count_t                      next_pow_q;

  // Grid seeding position
  level_t                      slot_q;
  level_t                      round_q;
  ring_addr_t                  offset_q;
  logic                        power_half_q;

  logic       [FlightBits-1:0] in_flight_q;
  logic       [CreditBits-1:0] credit_q;

  // DERIVED POSITION
  count_t                      col_mask;
  count_t                      col;
  logic                        row_nonzero;
  level_t                      top_slot;
  ring_addr_t                  round_size;
  logic                        accept;
  logic                        grant;
  logic                        last_value;

  assign col_mask    = (count_t'(1) << col_log_q) - 1'b1;
  assign col         = index_q & col_mask;
  assign row_nonzero = (index_q & ~col_mask) != '0;
  assign top_slot    = level_t'(RingLog) - level_t'(col_log_q);
  assign round_size  = ring_addr_t'(1) << round_q;
  assign last_value  = (index_q == last_q);

  assign run_ready_o = (state_q == StIdle) && (in_flight_q == '0) && !abandon_i && !clear_i;
  assign accept      = run_valid_i && run_ready_o;
  assign grant       = grant_i && prop_valid_o;

  // PROPOSAL
  logic                       prop_ready;
  logic                       prop_barrier;
  logic                       prop_value;
  src_e                       prop_src;
  ring_addr_t                 prop_src_addr;
  logic                       prop_b_grid;
  // verilator lint_off UNUSEDSIGNAL
  ring_addr_t                 prop_b_addr;  // grid RAM only
  // verilator lint_on UNUSEDSIGNAL
  logic       [ChainBits-1:0] prop_chain;
  payload_t                   prop_payload;
  ring_addr_t                 grid_addr;
  ring_addr_t                 ring_back;

  assign grid_addr = (ring_addr_t'(slot_q) << col_log_q) | offset_q;
  assign ring_back = ring_addr_t'(index_q) - ring_addr_t'(count_t'(1) << level_q);

  always_comb begin
    prop_ready    = 1'b0;
    prop_barrier  = 1'b0;
    prop_value    = 1'b0;
    prop_src      = SrcOne;
    prop_src_addr = '0;
    prop_b_grid   = 1'b0;
    prop_b_addr   = '0;
    prop_chain    = one_addr_i;
    prop_payload  = '0;

    unique case (state_q)
      StStep: begin
        // S_(t+1) = S_t * Q^(2^c)
        prop_ready      = 1'b1;
        prop_src        = SrcSeed;
        prop_chain      = q_base_q + ChainBits'(col_log_q);
        prop_payload.op = OpSeed;
      end

      StSeedGrid: begin
        // G_j(0) = X^(2^j), then X^(2^j) of the next tile
        prop_ready    = 1'b1;
        prop_src      = restart_q ? SrcOne : SrcHead;
        prop_src_addr = ring_addr_t'(slot_q);
        if (power_half_q) begin
          prop_chain       = q_base_q + ChainBits'(col_log_q) + ChainBits'(slot_q);
          prop_payload.op  = OpPower;
          prop_payload.aux = ring_addr_t'(slot_q);
        end else begin
          prop_payload.op  = OpGrid;
          prop_payload.aux = ring_addr_t'(slot_q) << col_log_q;
        end
      end

      StGrow: begin
        // G_j(b) = G_j(b - 2^l) * w^(2^(j + l)), one round per l
        prop_ready       = 1'b1;
        prop_barrier     = (slot_q == '0) && (offset_q == '0);
        prop_src         = SrcGrid;
        prop_src_addr    = grid_addr;
        prop_chain       = q_base_q + ChainBits'(slot_q) + ChainBits'(round_q);
        prop_payload.op  = OpGrid;
        prop_payload.aux = grid_addr | round_size;
      end

      StValue: begin
        prop_ready = 1'b1;
        prop_value = 1'b1;
        prop_payload.op = OpValue;
        prop_payload.index = index_q;
        prop_payload.head_wr = head_on_q && (col >> RingLog) == '0;
        prop_payload.seal     = (index_q >> RingLog) == '0
                             && (index_q == count_t'(RingDepth - 1) || last_value);
        if (first_q) begin
          prop_src = grid_q ? SrcOne : SrcSeed;
        end else if (grid_q && !row_nonzero) begin
          prop_src = SrcOne;
        end else if (head_on_q && row_nonzero && (col >> RingLog) == '0) begin
          // Row head from the same column of the row above, which left 2^c cycles ago
          prop_src      = SrcHead;
          prop_src_addr = ring_addr_t'(col);
          prop_chain    = a_one_q ? one_addr_i : a_base_q;
        end else begin
          prop_barrier  = at_pow_q && (level_q != level_t'(RingLog));
          prop_src      = SrcRing;
          prop_src_addr = ring_back;
          if (grid_q) begin
            prop_b_grid = 1'b1;
            prop_b_addr = ((ring_addr_t'(level_q) - ring_addr_t'(col_log_q)) << col_log_q)
                        | ring_addr_t'(col);
          end else if (shape_t'(level_q) < col_log_q) begin
            prop_chain = q_base_q + ChainBits'(level_q);
          end else if (a_one_q) begin
            prop_chain = one_addr_i;
          end else begin
            prop_chain = a_base_q + ChainBits'(level_q) - ChainBits'(col_log_q);
          end
        end
      end

      default: ;
    endcase
  end

  // The step waits for a credit too, so the first value follows it within the arbitration delay.
  // Otherwise a stalled consumer holds the first value until the step product has replaced the
  // seed it must read.
  assign prop_valid_o = prop_ready && !abandon_i && !clear_i
                     && (!prop_barrier || in_flight_q == '0)
                     && (!(prop_value || state_q == StStep) || !UseCredit || credit_q != '0);
  assign prop_chain_addr_o = prop_chain;

  // SEQUENCING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      index_q      <= '0;
      level_q      <= '0;
      first_q      <= 1'b0;
      at_pow_q     <= 1'b0;
      next_pow_q   <= '0;
      slot_q       <= '0;
      round_q      <= '0;
      offset_q     <= '0;
      power_half_q <= 1'b0;
    end else if (clear_i || abandon_i) begin
      state_q <= StIdle;
    end else if (accept) begin
      state_q      <= run_i.grid ? StSeedGrid : (run_i.step ? StStep : StValue);
      index_q      <= '0;
      level_q      <= '0;
      first_q      <= 1'b1;
      at_pow_q     <= 1'b0;
      next_pow_q   <= count_t'(1);
      slot_q       <= '0;
      round_q      <= '0;
      offset_q     <= '0;
      power_half_q <= 1'b0;
    end else if (grant) begin
      unique case (state_q)
        StStep: state_q <= StValue;

        StSeedGrid: begin
          power_half_q <= !power_half_q;
          if (power_half_q) begin
            if (slot_q == top_slot) begin
              slot_q  <= '0;
              state_q <= (col_log_q == '0) ? StValue : StGrow;
            end else begin
              slot_q <= slot_q + 1'b1;
            end
          end
        end

        StGrow: begin
          if (offset_q == round_size - 1'b1) begin
            offset_q <= '0;
            if (slot_q == top_slot) begin
              slot_q <= '0;
              if (round_q == level_t'(col_log_q) - 1'b1) begin
                state_q <= StValue;
              end else begin
                round_q <= round_q + 1'b1;
              end
            end else begin
              slot_q <= slot_q + 1'b1;
            end
          end else begin
            offset_q <= offset_q + 1'b1;
          end
        end

        StValue: begin
          if (last_value) begin
            state_q <= StIdle;
          end
          index_q <= index_q + 1'b1;
          first_q <= 1'b0;
          if (first_q) begin
            level_q    <= '0;
            at_pow_q   <= 1'b1;
            next_pow_q <= count_t'(2);
          end else if (index_q + 1'b1 == next_pow_q && level_q != level_t'(RingLog)) begin
            level_q    <= level_q + 1'b1;
            at_pow_q   <= 1'b1;
            next_pow_q <= next_pow_q << 1;
          end else begin
            at_pow_q <= 1'b0;
          end
        end

        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      grid_q    <= run_i.grid;
      restart_q <= run_i.restart;
      a_one_q   <= run_i.a_one;
      head_on_q <= HasHead && !run_i.grid && (run_i.col_log > shape_t'(RingLog));
      col_log_q <= run_i.col_log;
      last_q    <= count_t'((run_i.rows << run_i.col_log) - 1'b1);
      q_base_q  <= run_i.q_base;
      a_base_q  <= run_i.a_base;
    end
  end

  // Seed register, loaded by a restart and advanced by the step product
  always_ff @(posedge clk_i) begin
    if (accept && run_i.load_seed) begin
      seed_q <= run_i.seed;
    end else if (result_valid_i && result_payload_i.op == OpSeed) begin
      seed_q <= result_i;
    end
  end

  // IN FLIGHT AND CREDITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      credit_q    <= CreditBits'(OutDepth);
    end else begin
      in_flight_q <= in_flight_q + FlightBits'(grant) - FlightBits'(result_valid_i);
      if (clear_i) begin
        credit_q <= CreditBits'(OutDepth);
      end else begin
        credit_q <= credit_q - CreditBits'(UseCredit && grant && prop_value)
                  + CreditBits'(UseCredit && out_pop_i);
      end
    end
  end

  // OPERANDS
  // The RAMs read the proposal's addresses in every cycle, so their data in the cycle after a
  // grant belongs to the granted product.
  logic                     issued_q;
  src_e                     issued_src_q;
  logic                     issued_b_grid_q;
  payload_t                 issued_payload_q;
  logic     [ElemWidth-1:0] ring_rd_data;
  logic     [ElemWidth-1:0] head_rd_data;
  logic     [ElemWidth-1:0] grid_rd_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
    end else begin
      issued_q <= grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      issued_src_q     <= prop_src;
      issued_b_grid_q  <= prop_b_grid;
      issued_payload_q <= prop_payload;
    end
  end

  always_comb begin
    unique case (issued_src_q)
      SrcSeed: op_a_o = seed_q;
      SrcRing: op_a_o = ring_rd_data;
      SrcHead: op_a_o = head_rd_data;
      SrcGrid: op_a_o = grid_rd_data;
      default: op_a_o = one_i;
    endcase
  end

  assign op_b_o       = grid_rd_data;
  assign op_b_chain_o = !issued_b_grid_q;
  assign op_payload_o = issued_payload_q;

  // RING OF THE LAST VALUES
  logic result_value;

  assign result_value = result_valid_i && result_payload_i.op == OpValue;

  ksv_ram_1r1w #(
      .Depth(RingDepth),
      .Width(ElemWidth)
  ) u_ring (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (result_value),
      .wr_addr_i(ring_addr_t'(result_payload_i.index)),
      .wr_data_i(result_i),
      .rd_en_i  (prop_ready && prop_src == SrcRing),
      .rd_addr_i(prop_src_addr),
      .rd_data_o(ring_rd_data)
  );

  // ROW HEADS AND GRID POWERS
  if (HasHead) begin : gen_head
    logic head_wr;

    assign head_wr = result_valid_i
                  && ((result_payload_i.op == OpValue && result_payload_i.head_wr)
                   || result_payload_i.op == OpPower);

    ksv_ram_1r1w #(
        .Depth(RingDepth),
        .Width(ElemWidth)
    ) u_head (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .wr_en_i(head_wr),
        .wr_addr_i((result_payload_i.op == OpPower) ? result_payload_i.aux
                                                    : ring_addr_t'(result_payload_i.index)),
        .wr_data_i(result_i),
        .rd_en_i(prop_ready && prop_src == SrcHead),
        .rd_addr_i(prop_src_addr),
        .rd_data_o(head_rd_data)
    );
  end else begin : gen_no_head
    assign head_rd_data = '0;
  end

  if (HasGrid) begin : gen_grid
    logic grid_rd_en;

    assign grid_rd_en = prop_ready && (prop_src == SrcGrid || prop_b_grid);

    ksv_ram_1r1w #(
        .Depth(RingDepth),
        .Width(ElemWidth)
    ) u_grid (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (result_valid_i && result_payload_i.op == OpGrid),
        .wr_addr_i(result_payload_i.aux),
        .wr_data_i(result_i),
        .rd_en_i  (grid_rd_en),
        .rd_addr_i(prop_b_grid ? prop_b_addr : prop_src_addr),
        .rd_data_o(grid_rd_data)
    );
  end else begin : gen_no_grid
    assign grid_rd_data = '0;
  end

  // VALUES IN ORDER
  assign value_valid_o   = result_value;
  assign value_o         = result_i;
  assign value_payload_o = result_payload_i;
  assign idle_o          = (state_q == StIdle) && (in_flight_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_grant_proposed;
    @(posedge clk_i) disable iff (!rst_ni) grant_i |-> prop_valid_o;
  endproperty
  assert property (p_grant_proposed);

  property p_result_in_flight;
    @(posedge clk_i) disable iff (!rst_ni) result_valid_i |-> in_flight_q != '0 || issued_q;
  endproperty
  assert property (p_result_in_flight);

  property p_credit_bound;
    @(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditBits'(OutDepth);
  endproperty
  assert property (p_credit_bound);

  property p_clear_idle;
    @(posedge clk_i) disable iff (!rst_ni) clear_i |-> in_flight_q == '0;
  endproperty
  assert property (p_clear_idle);

  // A grid row must fit the ring, and only a stream with grid and head RAMs builds grids
  if (HasGrid && HasHead) begin : gen_grid_check
    property p_grid_shape;
      @(posedge clk_i) disable iff (!rst_ni)
        accept && run_i.grid |-> run_i.col_log <= shape_t'(RingLog);
    endproperty
    assert property (p_grid_shape);
  end else begin : gen_no_grid_check
    property p_no_grid;
      @(posedge clk_i) disable iff (!rst_ni) !(accept && run_i.grid);
    endproperty
    assert property (p_no_grid);
  end

  // Long rows of several rows take their heads from the head RAM
  if (!HasHead) begin : gen_head_check
    property p_head_present;
      @(posedge clk_i) disable iff (!rst_ni)
        !(accept && run_i.rows > count_t'(1) && run_i.col_log > shape_t'(RingLog));
    endproperty
    assert property (p_head_present);
  end

  property p_run_nonempty;
    @(posedge clk_i) disable iff (!rst_ni) accept |-> run_i.rows != '0;
  endproperty
  assert property (p_run_nonempty);

  // Values leave in index order from 0
  count_t expected_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_index_q <= '0;
    end else if (accept) begin
      expected_index_q <= '0;
    end else if (result_value) begin
      expected_index_q <= expected_index_q + 1'b1;
    end
  end

  property p_values_in_order;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      result_value && !accept |-> result_payload_i.index == expected_index_q;
  endproperty
  assert property (p_values_in_order);

  // The first value of a run reads the seed before the step product replaces it
  property p_seed_read_first;
    @(posedge clk_i) disable iff (!rst_ni)
      result_valid_i && result_payload_i.op == OpSeed |-> !(state_q == StValue && first_q);
  endproperty
  assert property (p_seed_read_first);
`endif

endmodule
