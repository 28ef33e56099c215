// Formal harness of the accumulator ring: rows leave once each, in order, with reduced sums.
module ksv_fv_rows
  import ksv_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [3:0] num_rows_i,
  input logic [3:0] kill_row_i,
  input logic [7:0] modulus_i,
  input logic       abort_i,

  input logic                   open_valid_i,
  input logic [NumMatrices-1:0] open_empty_i,
  input logic                   count_valid_i,
  input logic [1:0]             count_offset_i,  // rows past the head
  input matrix_e                count_matrix_i,
  input logic                   count_last_i,
  input logic                   small_valid_i,
  input logic [1:0]             small_offset_i,
  input matrix_e                small_matrix_i,
  input logic [7:0]             small_value_i,
  input logic                   mont_valid_i,
  input logic [1:0]             mont_offset_i,
  input matrix_e                mont_matrix_i,
  input logic [7:0]             mont_value_i,
  input logic                   row_ready_i
);

  localparam ksv_cfg_t Cfg = '{
    NumTags:           4,
    NumOpenRows:       4,
    Lanes:             4,
    StructBursts:      2,
    CoefLines:         4,
    WitnessCacheLines: 4,
    OutDepth:          4,
    JobDepth:          2,
    NumContexts:       1,
    ElemWidth:         8,
    WitnessCache:      1'b0,
    SatChecker:        1'b0
  };
  localparam int unsigned Slots = Cfg.NumOpenRows;
  localparam int unsigned Width = Cfg.ElemWidth;
  localparam int unsigned SlotBits = $clog2(Slots);

  // DUT
  ksv_job_t      job;
  ksv_row_open_t row_open;
  logic          row_open_ready;
  ksv_count_t    count;
  ksv_mul_meta_t small_meta;
  ksv_mul_meta_t mont_meta;
  logic          small_credit;
  logic          mont_credit;
  ksv_row_out_t  row_out;
  logic          row_valid;
  row_t          head;
  ksv_err_t      err;
  logic          idle;
  row_t          opened_q;
  row_t          count_row;
  row_t          small_row;
  row_t          mont_row;

  assign count_row = head + row_t'(count_offset_i);
  assign small_row = head + row_t'(small_offset_i);
  assign mont_row  = head + row_t'(mont_offset_i);

  always_comb begin
    job                  = '0;
    job.desc.num_rows    = row_t'(num_rows_i);
    job.ctx.modulus      = elem_t'(modulus_i);
    row_open             = '{row: opened_q, empty: open_empty_i};
    count                = '{row: count_row, matrix: count_matrix_i, last: count_last_i};
    small_meta           = '{row: small_row, matrix: small_matrix_i};
    mont_meta            = '{row: mont_row, matrix: mont_matrix_i};
  end

  ksv_acc #(
    .Cfg(Cfg)
  ) u_acc (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job_i           (job),
    .job_start_i     (1'b0),
    .kill_row_i      (row_t'(kill_row_i)),
    .abort_i         (abort_i),
    .row_open_i      (row_open),
    .row_open_valid_i(open_valid_i),
    .row_open_ready_o(row_open_ready),
    .count_i         (count),
    .count_valid_i   (count_valid_i),
    .small_valid_i   (small_valid_i),
    .small_value_i   (elem_t'(small_value_i)),
    .small_meta_i    (small_meta),
    .mont_valid_i    (mont_valid_i),
    .mont_value_i    (elem_t'(mont_value_i)),
    .mont_meta_i     (mont_meta),
    .small_credit_o  (small_credit),
    .mont_credit_o   (mont_credit),
    .row_o           (row_out),
    .row_valid_o     (row_valid),
    .row_ready_i     (row_ready_i),
    .head_o          (head),
    .err_o           (err),
    .idle_o          (idle)
  );

  // SHADOW STATE
  // Counts sent and products not yet sent, per slot and matrix, as the
  // structure stage and the multipliers would see them.
  logic                open;
  logic                emit;
  logic [SlotBits-1:0] count_slot;
  logic [SlotBits-1:0] small_slot;
  logic [SlotBits-1:0] mont_slot;
  logic [         2:0] owed_q   [Slots][NumMatrices];
  logic [NumMatrices-1:0] closed_q [Slots];
  logic [         5:0] small_held_q;
  logic [         5:0] mont_held_q;
  row_t                emitted_q;
  logic [         7:0] modulus_q;
  logic [         3:0] num_rows_q;
  logic [         3:0] kill_row_q;

  assign open       = open_valid_i && row_open_ready;
  assign emit       = row_valid && row_ready_i;
  assign count_slot = count_row[SlotBits-1:0];
  assign small_slot = small_row[SlotBits-1:0];
  assign mont_slot  = mont_row[SlotBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q     <= '0;
      emitted_q    <= '0;
      small_held_q <= '0;
      mont_held_q  <= '0;
      for (int s = 0; s < Slots; s++) begin
        closed_q[s] <= '0;
        for (int m = 0; m < NumMatrices; m++) begin
          owed_q[s][m] <= '0;
        end
      end
    end else begin
      opened_q     <= opened_q + row_t'(open);
      emitted_q    <= emitted_q + row_t'(emit);
      small_held_q <= small_held_q + 6'(small_valid_i) - 6'(small_credit);
      mont_held_q  <= mont_held_q + 6'(mont_valid_i) - 6'(mont_credit);
      for (int s = 0; s < Slots; s++) begin
        for (int m = 0; m < NumMatrices; m++) begin
          if (open && opened_q[SlotBits-1:0] == SlotBits'(s)) begin
            owed_q[s][m]   <= '0;
            closed_q[s][m] <= open_empty_i[m];
          end else begin
            owed_q[s][m] <= owed_q[s][m]
                + 3'(count_valid_i && count_slot == SlotBits'(s) && count_matrix_i == matrix_e'(m))
                - 3'(small_valid_i && small_slot == SlotBits'(s) && small_matrix_i == matrix_e'(m))
                - 3'(mont_valid_i && mont_slot == SlotBits'(s) && mont_matrix_i == matrix_e'(m));
            if (count_valid_i && count_last_i && count_slot == SlotBits'(s) &&
                count_matrix_i == matrix_e'(m)) begin
              closed_q[s][m] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    modulus_q  <= modulus_i;
    num_rows_q <= num_rows_i;
    kill_row_q <= kill_row_i;
  end

  // RESET
  // The run starts in reset and never returns to it, because the shadow
  // state does not model a reset under traffic.
`ifdef FORMAL
  logic started_q;

  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
  end
`endif

  // ENVIRONMENT
  row_t                occupancy;
  logic [         3:0] small_take;
  logic [         3:0] mont_take;

  assign occupancy = opened_q - head;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (modulus_i == modulus_q && num_rows_i == num_rows_q && kill_row_i == kill_row_q);
      assume (modulus_i[0] && modulus_i > 8'd1);
      assume (!open_valid_i || opened_q < row_t'(num_rows_i));

      assume (!count_valid_i || (row_t'(count_offset_i) < occupancy && count_matrix_i != 2'd3));
      assume (!count_valid_i || !closed_q[count_slot][count_matrix_i]);
      assume (!count_valid_i || owed_q[count_slot][count_matrix_i] != 3'd7);

      small_take = 4'(small_valid_i);
      mont_take  = 4'(mont_valid_i);
      if (small_valid_i && mont_valid_i && small_slot == mont_slot &&
          small_matrix_i == mont_matrix_i) begin
        small_take = 4'd2;
        mont_take  = 4'd2;
      end
      assume (!small_valid_i || (row_t'(small_offset_i) < occupancy && small_matrix_i != 2'd3));
      assume (!small_valid_i || 4'(owed_q[small_slot][small_matrix_i]) >= small_take);
      assume (!small_valid_i || small_value_i < modulus_i);
      assume (!small_valid_i || small_held_q < 6'(SmallIntakeDepth));
      assume (!mont_valid_i || (row_t'(mont_offset_i) < occupancy && mont_matrix_i != 2'd3));
      assume (!mont_valid_i || 4'(owed_q[mont_slot][mont_matrix_i]) >= mont_take);
      assume (!mont_valid_i || mont_value_i < modulus_i);
      assume (!mont_valid_i || mont_held_q < 6'(MontIntakeDepth));
    end
  end

  // INVARIANTS
  always @(posedge clk_i) begin
    if (rst_ni && emit) begin
      assert (row_out.row == emitted_q);
      assert (row_out.row < opened_q);
      assert (row_out.row < row_t'(num_rows_i) && row_out.row < row_t'(kill_row_i));
      assert (row_out.az < elem_t'(modulus_i));
      assert (row_out.bz < elem_t'(modulus_i));
      assert (row_out.cz < elem_t'(modulus_i));
    end
  end

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (emit && row_out.row == row_t'(Slots));
      cover (emit && row_out.az != '0 && row_out.bz != '0);
      cover (occupancy == row_t'(Slots) && small_valid_i && mont_valid_i);
    end
  end

  // CONCURRENT FORM
`ifdef VERILATOR
  property p_rows_once_in_order;
    @(posedge clk_i) disable iff (!rst_ni)
      emit |-> row_out.row == emitted_q && row_out.row < opened_q;
  endproperty
  assert property (p_rows_once_in_order);

  property p_outputs_reduced;
    @(posedge clk_i) disable iff (!rst_ni)
      emit |-> row_out.az < elem_t'(modulus_i) && row_out.bz < elem_t'(modulus_i) &&
               row_out.cz < elem_t'(modulus_i);
  endproperty
  assert property (p_outputs_reduced);
`endif

endmodule
