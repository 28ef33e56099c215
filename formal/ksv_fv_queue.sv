// Formal harness of the released queue: entries leave in order, once each, only after their release.
module ksv_fv_queue #(
  parameter  int unsigned Depth      = 5,
  parameter  bit          Strengthen = 1'b1,  // assertions that only serve the induction
  localparam int unsigned Width      = 4,
  localparam int unsigned CountBits  = $clog2(Depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,

  input logic             push_i,
  input logic [Width-1:0] push_data_i,

  input logic                 release_i,
  input logic [CountBits-1:0] release_count_i,

  input logic out_ready_i
);

  // DUT
  logic [Width-1:0] out;
  logic             out_valid;
  logic             empty;

  ksv_ntt_queue #(
    .Width(Width),
    .Depth(Depth)
  ) u_queue (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (clear_i),
    .push_i         (push_i),
    .push_data_i    (push_data_i),
    .release_i      (release_i),
    .release_count_i(release_count_i),
    .out_o          (out),
    .out_valid_o    (out_valid),
    .out_ready_i    (out_ready_i),
    .empty_o        (empty)
  );

  // CHECKER
  ksv_fv_queue_check #(
    .Width(Width),
    .Depth(Depth),
    .Bound(2)
  ) u_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (clear_i),
    .push_i         (push_i),
    .push_data_i    (push_data_i),
    .release_i      (release_i),
    .release_count_i(release_count_i),
    .out_i          (out),
    .out_valid_i    (out_valid),
    .out_ready_i    (out_ready_i),
    .empty_i        (empty)
  );

  // RESET
  // The run starts in reset and never returns to it. A clear stands for
  // the abandon of a job under traffic.
`ifdef FORMAL
  logic started_q;

  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ENVIRONMENT
  // The writer pushes only into a free place, because it holds credits,
  // and releases only entries it has pushed, this cycle's push included.
  logic [CountBits:0] release_total;

  assign release_total = (CountBits + 1)'(u_check.released_q) + (CountBits + 1)'(release_count_i);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!push_i || 32'(u_check.count_q) < Depth);
      assume (!release_i ||
              release_total <= (CountBits + 1)'(u_check.count_q) + (CountBits + 1)'(push_i));
    end
  end

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni && !clear_i) begin
      // every place full and the oldest entry offered
      cover (32'(u_check.count_q) == Depth && out_valid);
      // an entry offered with its successors held back by their release
      cover (out_valid && out_ready_i && u_check.released_q == 1 && u_check.count_q > 2);
      // the whole bound spent by a released entry
      cover (32'(u_check.age_q) == 2);
      // the RAM pointers wrapped
      cover (u_queue.rd_ptr_q == '0 && u_queue.wr_ptr_q == '0 && u_check.count_q != '0);
    end
  end
`endif

  // STRENGTHENING
  // The skid holds the oldest entries, the read in flight the next one and
  // the RAM the rest, and the released count matches the shadow count.
`ifdef FORMAL
  localparam int unsigned SkidDepth = 4;
  localparam int unsigned AddrBits  = $clog2(Depth);

  logic [2:0] skid_count;
  logic [1:0] skid_rd_ptr;
  logic       layout_ok;

  assign skid_count  = u_queue.u_skid.count_q;
  assign skid_rd_ptr = u_queue.u_skid.rd_ptr_q;

  always_comb begin
    int unsigned slot;
    layout_ok = 1'b1;
    for (int i = 0; i < SkidDepth; i++) begin
      if (i < int'(skid_count) && u_queue.u_skid.mem_q[2'(skid_rd_ptr + 2'(i))] != u_check.held_q[i]) begin
        layout_ok = 1'b0;
      end
    end
    if (u_queue.reading_q && u_queue.rd_data != u_check.held_q[skid_count]) begin
      layout_ok = 1'b0;
    end
    for (int j = 0; j < Depth; j++) begin
      slot = (int'(u_queue.rd_ptr_q) + j) % Depth;
      if (j < int'(u_queue.stored_q) &&
          u_queue.u_ram.gen_flops.mem_q[slot] != u_check.held_q[int'(skid_count) + int'(u_queue.reading_q) + j]) begin
        layout_ok = 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && Strengthen) begin
      assert (32'(u_check.count_q) <= Depth);
      assert (u_check.released_q <= u_check.count_q);
      assert (u_queue.released_q == u_check.released_q);
      assert (32'(u_check.count_q) == 32'(skid_count) + 32'(u_queue.reading_q) + 32'(u_queue.stored_q));
      assert (32'(skid_count) + 32'(u_queue.reading_q) <= SkidDepth);
      assert (32'(u_queue.rd_ptr_q) < Depth && 32'(u_queue.wr_ptr_q) < Depth);
      assert (32'(u_queue.wr_ptr_q) == (32'(u_queue.rd_ptr_q) + 32'(u_queue.stored_q)) % Depth);
      assert (u_queue.u_skid.wr_ptr_q == 2'(skid_rd_ptr + 2'(skid_count)));
      assert (layout_ok);
      if (u_check.released_q != '0 && !out_valid) begin
        assert (skid_count == '0);
        assert (32'(u_check.age_q) <= (u_queue.reading_q ? 1 : 0));
      end
    end
  end
`endif

endmodule
