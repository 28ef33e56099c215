// Formal harness of the accumulator ring: rows leave once each, in order, with reduced sums.
module ksv_fv_rows
  import ksv_pkg::*;
#(
  parameter int unsigned Held     = 48,  // products the environment keeps in each intake
  parameter int unsigned Bound    = 256,
  parameter bit          Order    = 1'b1,
  parameter bit          Values   = 1'b1,
  parameter bit          Release  = 1'b1,
  parameter bit          Progress = 1'b1,
  parameter bit          Strengthen = 1'b1  // assertions that only serve the induction
) (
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
  input logic                   row_room_i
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
  row_t          opened;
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
    row_open             = '{row: opened, empty: open_empty_i};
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
    .row_push_o     (row_valid),
    .row_room_i     (row_room_i),
    .head_o          (head),
    .err_o           (err),
    .idle_o          (idle)
  );

  // CHECKER
  logic open;
  logic emit;

  assign open   = open_valid_i && row_open_ready && row_open.row < row_t'(kill_row_i);
  assign emit   = row_valid && row_room_i;
  assign opened = u_check.opened_q;

  ksv_fv_acc_check #(
    .Slots      (Slots),
    .Width      (Width),
    .Bound      (Bound),
    .PendingBits(12),
    .CheckOrder   (Order),
    .CheckValues  (Values),
    .CheckRelease (Release),
    .CheckProgress(Progress)
  ) u_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .job_start_i  (1'b0),
    .num_rows_i   (row_t'(num_rows_i)),
    .kill_row_i   (row_t'(kill_row_i)),
    .modulus_i    (Width'(modulus_i)),
    .stopped_i    (u_acc.aborted || abort_i),
    .open_i       (open),
    .open_row_i   (row_open.row),
    .open_empty_i (open_empty_i),
    .count_valid_i(count_valid_i),
    .count_i      (count),
    .small_valid_i(small_valid_i),
    .small_meta_i (small_meta),
    .mont_valid_i (mont_valid_i),
    .mont_meta_i  (mont_meta),
    .release_i    (u_acc.release_go),
    .head_i       (head),
    .adder_spare_i(!u_acc.prod_add),
    .row_i        (row_out),
    .row_push_i  (row_valid),
    .row_room_i  (row_room_i)
  );

  // ENVIRONMENT MODEL
  logic [         5:0] small_held_q;
  logic [         5:0] mont_held_q;
  logic [         7:0] modulus_q;
  logic [         3:0] num_rows_q;
  logic [         3:0] kill_row_q;
  logic [SlotBits-1:0] count_slot;
  logic [SlotBits-1:0] small_slot;
  logic [SlotBits-1:0] mont_slot;

  assign count_slot = count_row[SlotBits-1:0];
  assign small_slot = small_row[SlotBits-1:0];
  assign mont_slot  = mont_row[SlotBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      small_held_q <= '0;
      mont_held_q  <= '0;
    end else begin
      small_held_q <= small_held_q + 6'(small_valid_i) - 6'(small_credit);
      mont_held_q  <= mont_held_q + 6'(mont_valid_i) - 6'(mont_credit);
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
  row_t        occupancy;
  logic [ 3:0] small_take;
  logic [ 3:0] mont_take;

  assign occupancy = opened - head;

  always_comb begin
    small_take = 4'(small_valid_i);
    mont_take  = 4'(mont_valid_i);
    if (small_valid_i && mont_valid_i && small_slot == mont_slot &&
        small_matrix_i == mont_matrix_i) begin
      small_take = 4'd2;
      mont_take  = 4'd2;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (modulus_i == modulus_q && num_rows_i == num_rows_q && kill_row_i == kill_row_q);
      assume (modulus_i[0] && modulus_i > 8'd1);
      assume (!open_valid_i || opened < row_t'(num_rows_i));

      assume (!count_valid_i || (row_t'(count_offset_i) < occupancy && count_matrix_i != 2'd3));
      assume (!count_valid_i || !u_check.closed_q[count_slot][count_matrix_i]);
      assume (!count_valid_i || u_check.owed_q[count_slot][count_matrix_i] != 12'd7);

      assume (!small_valid_i || (row_t'(small_offset_i) < occupancy && small_matrix_i != 2'd3));
      assume (!small_valid_i || 4'(u_check.owed_q[small_slot][small_matrix_i]) >= small_take);
      assume (!small_valid_i || small_value_i < modulus_i);
      assume (!small_valid_i || (32'(small_held_q) < Held && 32'(small_held_q) < SmallIntakeDepth));
      assume (!mont_valid_i || (row_t'(mont_offset_i) < occupancy && mont_matrix_i != 2'd3));
      assume (!mont_valid_i || 4'(u_check.owed_q[mont_slot][mont_matrix_i]) >= mont_take);
      assume (!mont_valid_i || mont_value_i < modulus_i);
      assume (!mont_valid_i || (32'(mont_held_q) < Held && 32'(mont_held_q) < MontIntakeDepth));
    end
  end

  // REACHABILITY
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (emit && row_out.row == row_t'(Slots));
      cover (emit && row_out.az != '0 && row_out.bz != '0);
      cover (occupancy == row_t'(Slots) && small_valid_i && mont_valid_i);
    end
  end
`endif

  // STRENGTHENING
  // Relations between the shadow state and the ring, lanes, banks, intakes
  // and output queue of ksv_acc, so that k-induction closes.
`ifdef FORMAL
  localparam int unsigned SmallDepth = SmallIntakeDepth;
  localparam int unsigned MontDepth  = MontIntakeDepth;
  localparam int unsigned OutDepth   = 4;

  typedef struct packed {
    row_t             row;
    matrix_e          matrix;
    logic [Width-1:0] value;
  } product_t;

  typedef struct packed {
    row_t                              row;
    logic [NumMatrices-1:0][Width-1:0] total;
  } out_entry_t;

  function automatic logic in_ring(int depth, int k, logic [5:0] rd, logic [5:0] count);
    logic [6:0] offset;
    offset = (7'(k) >= 7'(rd)) ? 7'(k) - 7'(rd) : 7'(k) + 7'(depth) - 7'(rd);
    return offset < 7'(count);
  endfunction

  // Write pointer is the read pointer plus the stored count, modulo the depth
  function automatic logic wraps(int depth, logic [5:0] wr, logic [5:0] rd, logic [5:0] count);
    logic [6:0] sum;
    sum = 7'(rd) + 7'(count);
    return 7'(wr) == ((sum >= 7'(depth)) ? sum - 7'(depth) : sum);
  endfunction

  elem_t    modulus;
  logic     [Slots-1:0] live_expect;
  logic     [Slots-1:0][NumMatrices-1:0][6:0] in_acc;  // products received, not yet issued
  logic     values_reduced;
  logic     entries_live;   // every product in the unit belongs to a row of the ring
  logic     fifo_rows_ok;
  logic     fifo_values_ok;

  assign modulus = elem_t'(modulus_i);

  always_comb begin
    values_reduced = 1'b1;
    entries_live   = 1'b1;
    for (int s = 0; s < Slots; s++) begin
      logic [SlotBits-1:0] offset;
      offset         = SlotBits'(s) - head[SlotBits-1:0];
      live_expect[s] = row_t'(offset) < occupancy;
      for (int m = 0; m < NumMatrices; m++) begin
        in_acc[s][m] = '0;
      end
    end

    // intakes
    for (int k = 0; k < SmallDepth; k++) begin
      product_t entry;
      entry = u_acc.u_small_intake.u_ram.gen_flops.mem_q[k];
      if (in_ring(SmallDepth, k, 6'(u_acc.u_small_intake.rd_ptr_q),
                  6'(u_acc.u_small_intake.stored_q))) begin
        in_acc[entry.row[SlotBits-1:0]][entry.matrix] += 1'b1;
        if (entry.value >= modulus_i || entry.matrix == 2'd3) values_reduced = 1'b0;
        if (row_t'(entry.row - head) >= occupancy) entries_live = 1'b0;
      end
    end
    for (int k = 0; k < MontDepth; k++) begin
      product_t entry;
      entry = u_acc.u_mont_intake.u_ram.gen_flops.mem_q[k];
      if (in_ring(MontDepth, k, 6'(u_acc.u_mont_intake.rd_ptr_q),
                  6'(u_acc.u_mont_intake.stored_q))) begin
        in_acc[entry.row[SlotBits-1:0]][entry.matrix] += 1'b1;
        if (entry.value >= modulus_i || entry.matrix == 2'd3) values_reduced = 1'b0;
        if (row_t'(entry.row - head) >= occupancy) entries_live = 1'b0;
      end
    end
    if (u_acc.u_small_intake.head_valid_q) begin
      in_acc[u_acc.small_head.row[SlotBits-1:0]][u_acc.small_head.matrix] += 1'b1;
      if (u_acc.small_head.value >= modulus_i || u_acc.small_head.matrix == 2'd3) values_reduced = 1'b0;
        if (row_t'(u_acc.small_head.row - head) >= occupancy) entries_live = 1'b0;
    end
    if (u_acc.u_mont_intake.head_valid_q) begin
      in_acc[u_acc.mont_head.row[SlotBits-1:0]][u_acc.mont_head.matrix] += 1'b1;
      if (u_acc.mont_head.value >= modulus_i || u_acc.mont_head.matrix == 2'd3) values_reduced = 1'b0;
        if (row_t'(u_acc.mont_head.row - head) >= occupancy) entries_live = 1'b0;
    end

    // product slice
    if (u_acc.u_product_slice.main_valid_q) begin
      in_acc[u_acc.u_product_slice.main_q.row[SlotBits-1:0]][u_acc.u_product_slice.main_q.matrix] += 1'b1;
      if (u_acc.u_product_slice.main_q.value >= modulus_i || u_acc.u_product_slice.main_q.matrix == 2'd3) values_reduced = 1'b0;
        if (row_t'(u_acc.u_product_slice.main_q.row - head) >= occupancy) entries_live = 1'b0;
    end
    if (u_acc.u_product_slice.skid_valid_q) begin
      in_acc[u_acc.u_product_slice.skid_q.row[SlotBits-1:0]][u_acc.u_product_slice.skid_q.matrix] += 1'b1;
      if (u_acc.u_product_slice.skid_q.value >= modulus_i || u_acc.u_product_slice.skid_q.matrix == 2'd3) values_reduced = 1'b0;
        if (row_t'(u_acc.u_product_slice.skid_q.row - head) >= occupancy) entries_live = 1'b0;
    end
  end

  // Output queue rows follow the emitted count
  always_comb begin
    fifo_rows_ok   = 1'b1;
    fifo_values_ok = 1'b1;
    for (int i = 0; i < OutDepth; i++) begin
      out_entry_t entry;
      entry = u_acc.u_out_fifo.mem_q[2'(u_acc.u_out_fifo.rd_ptr_q + 2'(i))];
      if (i < int'(u_acc.u_out_fifo.count_q)) begin
        if (entry.row != u_check.emitted_q + row_t'(i)) fifo_rows_ok = 1'b0;
        for (int m = 0; m < NumMatrices; m++) begin
          if (!(entry.total[m] < Width'(modulus_i))) fifo_values_ok = 1'b0;
        end
      end
    end
  end

  // Adder operands one stage back, to state what the first adder stage holds
  logic [Width-1:0] operand_a_q;
  logic [Width-1:0] operand_b_q;

  always_ff @(posedge clk_i) begin
    operand_a_q <= u_acc.u_loop.operand_a;
    operand_b_q <= u_acc.u_loop.operand_b;
  end

  logic [NumMatrices-1:0][Slots-1:0] unit_closed;
  logic signed [NumMatrices-1:0][Slots-1:0][11:0] unit_pending;

  for (genvar m = 0; m < NumMatrices; m++) begin : gen_matrix
    for (genvar s = 0; s < Slots; s++) begin : gen_slot
      assign unit_closed[m][s]  = u_acc.u_rows.gen_matrix[m].closed_q[s];
      assign unit_pending[m][s] = u_acc.u_rows.gen_matrix[m].pending_q[s];
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && Strengthen) begin
      // ring
      assert (u_acc.u_rows.opened_q == opened);
      assert (row_t'(u_acc.u_rows.occupancy_q) == occupancy && occupancy <= row_t'(Slots));
      assert (opened <= row_t'(num_rows_i) && opened <= row_t'(kill_row_i) && head <= opened);
      assert (u_acc.u_rows.live_q == live_expect);
      assert ((u_acc.u_rows.complete_q & ~u_acc.u_rows.live_q) == '0);
      // intakes
      assert (32'(u_acc.u_small_intake.used_q) == 32'(u_acc.u_small_intake.stored_q) +
              32'(u_acc.u_small_intake.head_valid_q));
      assert (32'(u_acc.u_mont_intake.used_q) == 32'(u_acc.u_mont_intake.stored_q) +
              32'(u_acc.u_mont_intake.head_valid_q));
      assert (32'(u_acc.u_small_intake.rd_ptr_q) < SmallDepth);
      assert (32'(u_acc.u_mont_intake.rd_ptr_q) < MontDepth);
      assert (32'(u_acc.u_small_intake.used_q) <= SmallDepth);
      assert (32'(u_acc.u_mont_intake.used_q) <= MontDepth);
      assert (wraps(SmallDepth, u_acc.u_small_intake.wr_ptr_q, u_acc.u_small_intake.rd_ptr_q,
                    u_acc.u_small_intake.stored_q));
      assert (wraps(MontDepth, u_acc.u_mont_intake.wr_ptr_q, u_acc.u_mont_intake.rd_ptr_q,
                    u_acc.u_mont_intake.stored_q));
      assert (u_acc.u_small_intake.used_q == small_held_q);
      assert (u_acc.u_mont_intake.used_q == mont_held_q);
      // output queue and release read
      if (Order || Values) begin
        assert (u_acc.u_out_fifo.count_q <= 3'(OutDepth));
        assert (u_acc.u_out_fifo.wr_ptr_q ==
                2'(u_acc.u_out_fifo.rd_ptr_q + u_acc.u_out_fifo.count_q));
      end
      if (Order) begin
        assert (!u_acc.aborted || (u_acc.u_out_fifo.count_q == '0 && !u_acc.u_loop.release_valid_q));
        assert (u_check.emitted_q <= head);
        assert (u_acc.aborted || u_check.emitted_q + row_t'(u_acc.u_out_fifo.count_q) +
                row_t'(u_acc.u_loop.release_valid_q) == head);
        assert (!u_acc.u_loop.release_valid_q || u_acc.release_row_q == head - 1'b1);
        assert (fifo_rows_ok);
      end
      // values below the modulus wherever they wait
      if (Values) begin
        assert (values_reduced);
        assert (fifo_values_ok);
        assert (u_acc.u_lanes.cand_matrix_q != 2'd3);
        for (int m = 0; m < NumMatrices; m++) begin
          assert (!u_acc.u_loop.release_valid_q || u_acc.release_sum[m] < Width'(modulus_i));
        end
        assert (!u_acc.u_loop.op_valid_q || (u_acc.u_loop.operand_a < Width'(modulus_i) &&
                                             u_acc.u_loop.operand_b < Width'(modulus_i) &&
                                             u_acc.u_loop.op_meta_q.matrix != 2'd3));
        assert (!u_acc.u_loop.u_modadd.valid_q ||
                (operand_a_q < Width'(modulus_i) && operand_b_q < Width'(modulus_i) &&
                 u_acc.u_loop.u_modadd.sum_d ==
                   Width'((9'(operand_a_q) + 9'(operand_b_q)) % 9'(modulus_i))));
        assert (!u_acc.u_loop.u_modadd.out_valid_q ||
                u_acc.u_loop.u_modadd.sum_q < Width'(modulus_i));
        for (int s = 0; s < Slots; s++) begin
          for (int m = 0; m < NumMatrices; m++) begin
            assert ((u_acc.u_lanes.busy_q[m][s] & ~u_acc.u_lanes.valid_q[m][s]) == '0);
          end
        end
      end
      // counts owed match the pending counts of the ring
      if (Release) begin
        assert (values_reduced);
        assert (entries_live);
        for (int s = 0; s < Slots; s++) begin
          for (int m = 0; m < NumMatrices; m++) begin
            assert (!u_acc.u_rows.live_q[s] || unit_closed[m][s] == u_check.closed_q[s][m]);
            assert (!u_acc.u_rows.live_q[s] || u_acc.aborted ||
                    32'(unit_pending[m][s]) == 32'(u_check.owed_q[s][m]) + 32'(in_acc[s][m]));
            assert (u_acc.u_rows.live_q[s] || in_acc[s][m] == '0);
            assert (!u_acc.u_rows.complete_q[s] || (unit_closed[m][s] && unit_pending[m][s] == '0));
          end
        end
      end
    end
  end

  for (genvar m = 0; m < NumMatrices; m++) begin : gen_bank_matrix
    for (genvar l = 0; l < Cfg.Lanes; l++) begin : gen_bank_lane
      always @(posedge clk_i) begin
        if (rst_ni && Strengthen && Values) begin
          for (int s = 0; s < Slots; s++) begin
            assert (!u_acc.u_lanes.valid_q[m][s][l] ||
                    u_acc.u_loop.gen_matrix[m].gen_lane[l].u_bank.gen_flops.mem_q[s] < Width'(modulus_i));
          end
        end
      end
    end
  end
`endif

endmodule
