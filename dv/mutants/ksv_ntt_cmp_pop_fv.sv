// Proof that the completion FIFO of ksv_ntt_regs pops alike with and without cmp_valid in its pop term.
module ksv_ntt_cmp_pop_fv
  import ksv_ntt_pkg::*;
(
  input logic            clk_i,
  input logic            rst_ni,
  input ksv_ntt_record_t record_i,
  input logic            record_valid_i,
  input logic            pop_write_i
);

  localparam int unsigned Depth = KsvNttCfg.JobDepth;
  localparam int unsigned CountBits = $clog2(Depth + 1);

  // FIFOS
  // The first is popped as ksv_ntt_regs does, the second as mutant n01 does. pop_write_i
  // stands for wr_any && (sel == SelCmpPop), which is free here.
  ksv_ntt_record_t       head     [2];
  logic                  room     [2];
  logic                  valid    [2];
  logic [CountBits-1:0]  count    [2];

  ksv_fifo #(
    .T    (ksv_ntt_record_t),
    .Depth(Depth)
  ) u_gold (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_i       (record_i),
    .in_valid_i (record_valid_i),
    .in_ready_o (room[0]),
    .out_o      (head[0]),
    .out_valid_o(valid[0]),
    .out_ready_i(pop_write_i && valid[0]),
    .count_o    (count[0])
  );

  ksv_fifo #(
    .T    (ksv_ntt_record_t),
    .Depth(Depth)
  ) u_mutant (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (1'b0),
    .in_i       (record_i),
    .in_valid_i (record_valid_i),
    .in_ready_o (room[1]),
    .out_o      (head[1]),
    .out_valid_o(valid[1]),
    .out_ready_i(pop_write_i),
    .count_o    (count[1])
  );

  // RESET
  // Reset is applied in the first cycle and is free afterwards.
  logic started_q;

  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // PROPERTIES
  // The head is compared only while valid, because ksv_ntt_regs reads it only then.
  always_comb begin
    if (started_q && rst_ni) begin
      assert (room[0] == room[1]);
      assert (valid[0] == valid[1]);
      assert (count[0] == count[1]);
      assert (!valid[0] || head[0] == head[1]);
    end
  end

  // INDUCTION INVARIANTS
  // The storage is not reset, so only the occupied entries of the two FIFOs are compared.
  int unsigned entry;

  always_comb begin
    if (started_q && rst_ni) begin
      assert (u_gold.count_q == u_mutant.count_q);
      assert (u_gold.rd_ptr_q == u_mutant.rd_ptr_q);
      assert (u_gold.wr_ptr_q == u_mutant.wr_ptr_q);
      assert (int'(u_gold.count_q) <= Depth);
      assert ((int'(u_gold.wr_ptr_q) + Depth - int'(u_gold.rd_ptr_q)) % Depth == int'(u_gold.count_q) % Depth);
      for (int k = 0; k < Depth; k++) begin
        entry = (int'(u_gold.rd_ptr_q) + k) % Depth;
        if (k < int'(u_gold.count_q)) assert (u_gold.mem_q[entry] == u_mutant.mem_q[entry]);
      end
    end
  end

  // COVER
  // A pop write refused on the empty FIFO, and later the pop of its last record
  logic refused_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else if (pop_write_i && !valid[1]) begin
      refused_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      cover (refused_q && count[1] == CountBits'(1) && pop_write_i && !record_valid_i);
    end
  end

endmodule
