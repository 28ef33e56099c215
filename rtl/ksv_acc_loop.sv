// Partial-sum banks and modular adder loop of the accumulator.
module ksv_acc_loop
  import ksv_pkg::*;
#(
    parameter int unsigned Slots = 128,
    parameter int unsigned Lanes = 4,
    parameter int unsigned Width = 256,
    parameter int unsigned FlopMaxBits = 4096,
    localparam int unsigned SlotBits = $clog2(Slots),
    localparam int unsigned LaneBits = $clog2(Lanes)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Width-1:0] modulus_i,

    input logic    [SlotBits-1:0] prod_slot_i,
    input matrix_e                prod_matrix_i,
    input logic    [   Width-1:0] prod_value_i,
    input logic                   prod_add_i,
    input logic                   prod_direct_i,
    input logic    [LaneBits-1:0] prod_lane_i,

    input logic                   merge_i,
    input logic    [SlotBits-1:0] merge_slot_i,
    input matrix_e                merge_matrix_i,
    input logic    [LaneBits-1:0] merge_dest_i,
    input logic    [LaneBits-1:0] merge_src_i,

    input  logic                                 release_go_i,
    input  logic [   SlotBits-1:0]               release_slot_i,
    input  logic [NumMatrices-1:0]               release_lane_valid_i,
    input  logic [NumMatrices-1:0][LaneBits-1:0] release_lane_i,
    output logic                                 release_valid_o,
    output logic [NumMatrices-1:0][   Width-1:0] release_sum_o,

    output logic                   wb_valid_o,
    output logic    [SlotBits-1:0] wb_slot_o,
    output matrix_e                wb_matrix_o,
    output logic    [LaneBits-1:0] wb_lane_o,

    output logic empty_o
);

  typedef struct packed {
    logic [SlotBits-1:0] slot;
    matrix_e             matrix;
    logic [LaneBits-1:0] lane;
  } loop_meta_t;

  // ISSUE
  logic                   op_valid;
  logic    [SlotBits-1:0] op_slot;
  matrix_e                op_matrix;
  logic    [LaneBits-1:0] op_dest;

  assign op_valid  = prod_add_i || merge_i;
  assign op_slot   = prod_add_i ? prod_slot_i : merge_slot_i;
  assign op_matrix = prod_add_i ? prod_matrix_i : merge_matrix_i;
  assign op_dest   = prod_add_i ? prod_lane_i : merge_dest_i;

  // WRITE-BACK
  logic                   sum_valid;
  logic       [Width-1:0] sum;
  loop_meta_t             sum_meta;

  assign wb_valid_o  = sum_valid;
  assign wb_slot_o   = sum_meta.slot;
  assign wb_matrix_o = sum_meta.matrix;
  assign wb_lane_o   = sum_meta.lane;

  // PARTIAL-SUM BANKS
  // One 1R1W bank per (matrix, lane). The lane table keeps every bank to one
  // read (an add or merge operand, or a release) and one write (a write-back
  // or a direct product) per cycle.
  logic [Width-1:0] rd_data[NumMatrices][Lanes];
  logic             op_rd  [NumMatrices][Lanes];
  logic             rel_rd [NumMatrices][Lanes];
  logic             wb_wr  [NumMatrices][Lanes];
  logic             dir_wr [NumMatrices][Lanes];

  for (genvar m = 0; m < NumMatrices; m++) begin : gen_matrix
    for (genvar l = 0; l < Lanes; l++) begin : gen_lane
      logic                rd_en;
      logic [SlotBits-1:0] rd_addr;
      logic                wr_en;
      logic [SlotBits-1:0] wr_addr;
      logic [   Width-1:0] wr_data;

      assign op_rd[m][l]  = (op_valid && op_matrix == matrix_e'(m) && op_dest == LaneBits'(l))
                         || (merge_i && merge_matrix_i == matrix_e'(m) && merge_src_i == LaneBits'(l));
      assign rel_rd[m][l] = release_go_i && release_lane_valid_i[m] && release_lane_i[m] == LaneBits'(l);
      assign wb_wr[m][l]  = sum_valid && sum_meta.matrix == matrix_e'(m) && sum_meta.lane == LaneBits'(l);
      assign dir_wr[m][l] = prod_direct_i && prod_matrix_i == matrix_e'(m) && prod_lane_i == LaneBits'(l);

      assign rd_en = op_rd[m][l] || rel_rd[m][l];
      assign rd_addr = rel_rd[m][l] ? release_slot_i : op_slot;
      assign wr_en = wb_wr[m][l] || dir_wr[m][l];
      assign wr_addr = wb_wr[m][l] ? sum_meta.slot : prod_slot_i;
      assign wr_data = wb_wr[m][l] ? sum : prod_value_i;

      ksv_ram_1r1w #(
          .Depth      (Slots),
          .Width      (Width),
          .FlopMaxBits(FlopMaxBits)
      ) u_bank (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .wr_en_i  (wr_en),
          .wr_addr_i(wr_addr),
          .wr_data_i(wr_data),
          .rd_en_i  (rd_en),
          .rd_addr_i(rd_addr),
          .rd_data_o(rd_data[m][l])
      );

`ifndef SYNTHESIS
      property p_bank_one_read;
        @(posedge clk_i) disable iff (!rst_ni) !(op_rd[m][l] && rel_rd[m][l]);
      endproperty
      assert property (p_bank_one_read);

      property p_bank_one_write;
        @(posedge clk_i) disable iff (!rst_ni) !(wb_wr[m][l] && dir_wr[m][l]);
      endproperty
      assert property (p_bank_one_write);
`endif
    end
  end

  // OPERAND STAGE
  logic                      op_valid_q;
  logic                      op_merge_q;
  loop_meta_t                op_meta_q;
  logic       [LaneBits-1:0] op_src_q;
  logic       [   Width-1:0] op_value_q;
  logic                      adder_valid_q;  // operation in the first adder stage
  logic       [   Width-1:0] operand_a;
  logic       [   Width-1:0] operand_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q    <= 1'b0;
      adder_valid_q <= 1'b0;
    end else begin
      op_valid_q    <= op_valid;
      adder_valid_q <= op_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid) begin
      op_merge_q <= merge_i && !prod_add_i;
      op_meta_q  <= '{slot: op_slot, matrix: op_matrix, lane: op_dest};
      op_src_q   <= merge_src_i;
    end
    if (prod_add_i) begin
      op_value_q <= prod_value_i;
    end
  end

  assign operand_a = rd_data[op_meta_q.matrix][op_meta_q.lane];
  assign operand_b = op_merge_q ? rd_data[op_meta_q.matrix][op_src_q] : op_value_q;

  // MODULAR ADDER
  ksv_modadd #(
      .Width (Width),
      .meta_t(loop_meta_t)
  ) u_modadd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (op_valid_q),
      .a_i        (operand_a),
      .b_i        (operand_b),
      .modulus_i  (modulus_i),
      .meta_i     (op_meta_q),
      .out_valid_o(sum_valid),
      .sum_o      (sum),
      .meta_o     (sum_meta)
  );

  // RELEASE READ
  logic                                 release_valid_q;
  logic [NumMatrices-1:0]               release_lane_valid_q;
  logic [NumMatrices-1:0][LaneBits-1:0] release_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= release_go_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_go_i) begin
      release_lane_valid_q <= release_lane_valid_i;
      release_lane_q       <= release_lane_i;
    end
  end

  always_comb begin
    for (int m = 0; m < NumMatrices; m++) begin
      release_sum_o[m] = release_lane_valid_q[m] ? rd_data[m][release_lane_q[m]] : '0;
    end
  end

  assign release_valid_o = release_valid_q;
  assign empty_o         = !op_valid_q && !adder_valid_q && !sum_valid && !release_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_loop_latency;
    @(posedge clk_i) disable iff (!rst_ni) sum_valid == $past(
        adder_valid_q
    );
  endproperty
  assert property (p_loop_latency);

  property p_sum_below_modulus;
    @(posedge clk_i) disable iff (!rst_ni) sum_valid |-> sum < modulus_i;
  endproperty
  assert property (p_sum_below_modulus);

  property p_release_below_modulus;
    @(posedge clk_i) disable iff (!rst_ni)
      release_valid_q |-> release_sum_o[MatA] < modulus_i && release_sum_o[MatB] < modulus_i
                          && release_sum_o[MatC] < modulus_i;
  endproperty
  assert property (p_release_below_modulus);

  property p_direct_value_below_modulus;
    @(posedge clk_i) disable iff (!rst_ni) prod_direct_i || prod_add_i |-> prod_value_i < modulus_i;
  endproperty
  assert property (p_direct_value_below_modulus);

  property p_op_exclusive;
    @(posedge clk_i) disable iff (!rst_ni) !(prod_add_i && (merge_i || prod_direct_i));
  endproperty
  assert property (p_op_exclusive);
`endif

endmodule
