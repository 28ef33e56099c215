// Flop-based synchronous FIFO with valid/ready on both sides.
module ksv_fifo #(
    parameter  type         T         = logic,
    parameter  int unsigned Depth     = 4,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i, // synchronous flush

    input  T     in_i,
    input  logic in_valid_i,
    output logic in_ready_o,

    output T     out_o,
    output logic out_valid_o,
    input  logic out_ready_i,

    output logic [CountBits-1:0] count_o
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;

  T                     mem_q    [Depth];
  logic [  PtrBits-1:0] wr_ptr_q;
  logic [  PtrBits-1:0] rd_ptr_q;
  logic [CountBits-1:0] count_q;
  logic                 push;
  logic                 pop;

  assign in_ready_o  = (count_q != CountBits'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_o       = mem_q[rd_ptr_q];
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    if (ptr == PtrBits'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CountBits'(push) - CountBits'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Occupancy must agree with the pointers
  property p_count_matches_pointers;
    @(posedge clk_i) disable iff (!rst_ni)
      (count_q == '0 || count_q == CountBits'(Depth)) ? (wr_ptr_q == rd_ptr_q)
                                                      : (wr_ptr_q != rd_ptr_q);
  endproperty
  assert property (p_count_matches_pointers);

  property p_count_bound;
    @(posedge clk_i) disable iff (!rst_ni) count_q <= CountBits'(Depth);
  endproperty
  assert property (p_count_bound);

  property p_out_stable;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) out_valid_o && !out_ready_i |=> out_valid_o;
  endproperty
  assert property (p_out_stable);
`endif

endmodule
