// Released queue checker: entries leave in push order, once each, only after their release, within a bound.
module ksv_fv_queue_check #(
  parameter  int unsigned Width     = 4,
  parameter  int unsigned Depth     = 5,
  parameter  int unsigned Bound     = 2,
  localparam int unsigned CountBits = $clog2(Depth + 1),
  localparam int unsigned AgeBits   = $clog2(Bound + 2)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,

  input logic             push_i,
  input logic [Width-1:0] push_data_i,

  input logic                 release_i,
  input logic [CountBits-1:0] release_count_i,

  input logic [Width-1:0] out_i,
  input logic             out_valid_i,
  input logic             out_ready_i,

  input logic empty_i
);

  // SHADOW STATE
  // Every entry pushed and not yet taken, oldest first, and how many of
  // them have been released.
  logic [    Width-1:0] held_q [Depth];
  logic [CountBits-1:0] count_q;
  logic [CountBits-1:0] released_q;
  logic [  AgeBits-1:0] age_q;
  logic                 stall_q;  // an entry was offered and not taken
  logic                 pop;
  logic                 out_ok;
  logic                 empty_ok;
  logic                 age_ok;
  logic                 held_ok;

  assign pop      = out_valid_i && out_ready_i;
  assign out_ok   = !out_valid_i || (count_q != '0 && released_q != '0 && out_i == held_q[0]);
  assign empty_ok = empty_i == (count_q == '0);
  assign age_ok   = 32'(age_q) <= Bound;
  assign held_ok  = !stall_q || out_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      released_q <= '0;
      age_q      <= '0;
      stall_q    <= 1'b0;
    end else if (clear_i) begin
      count_q    <= '0;
      released_q <= '0;
      age_q      <= '0;
      stall_q    <= 1'b0;
    end else begin
      stall_q    <= out_valid_i && !out_ready_i;
      count_q    <= count_q + CountBits'(push_i) - CountBits'(pop);
      released_q <= released_q + (release_i ? release_count_i : '0) - CountBits'(pop);
      if (released_q == '0 || out_valid_i) begin
        age_q <= '0;
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (push_i && i == int'(count_q) - int'(pop)) begin
        held_q[i] <= push_data_i;
      end else if (pop && i < Depth - 1) begin
        held_q[i] <= held_q[i+1];
      end
    end
  end

  // CHECKS
  // Each check is written twice: as an immediate assertion for the Yosys
  // front end, and as a concurrent property for Verilator.
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni && !clear_i) begin
      // the entry offered is the oldest one held, and it has been released
      assert (out_ok);
      assert (empty_ok);
      // a released entry is offered within the bound
      assert (age_ok);
      // an entry offered stays offered until it is taken
      assert (held_ok);
    end
  end
`else
  property p_out_in_order;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) out_ok;
  endproperty
  assert property (p_out_in_order);

  property p_empty_exact;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) empty_ok;
  endproperty
  assert property (p_empty_exact);

  property p_out_progress;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) age_ok;
  endproperty
  assert property (p_out_progress);

  property p_out_held;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) held_ok;
  endproperty
  assert property (p_out_held);
`endif

endmodule
