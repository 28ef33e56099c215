// RAM-backed intake FIFO of one multiplier path into the accumulator.
module ksv_acc_intake #(
    parameter  type         T           = logic,
    parameter  int unsigned Depth       = 32,
    parameter  int unsigned FlopMaxBits = 4096,
    localparam int unsigned CountBits   = $clog2(Depth + 1),
    localparam int unsigned PtrBits     = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic push_i,
    input T     push_data_i,

    output logic out_valid_o,
    output T     out_o,
    input  logic pop_i,

    output logic empty_o
);

  localparam int unsigned Width = $bits(T);

  logic [  PtrBits-1:0] wr_ptr_q;
  logic [  PtrBits-1:0] rd_ptr_q;
  logic [CountBits-1:0] stored_q;  // written, not yet read out
  logic [CountBits-1:0] used_q;  // pushed, not yet popped
  logic                 head_valid_q;
  logic                 fetch;
  logic [    Width-1:0] rd_data;

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    if (ptr == PtrBits'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  // The RAM output register is the head of the queue. It is refilled in the
  // cycle it is popped, so the FIFO sustains one pop per cycle.
  assign fetch = (stored_q != '0) && (!head_valid_q || pop_i);

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      stored_q     <= '0;
      used_q       <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (fetch) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      stored_q <= stored_q + CountBits'(push_i) - CountBits'(fetch);
      used_q   <= used_q + CountBits'(push_i) - CountBits'(pop_i);
      if (fetch) begin
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // STORAGE
  ksv_ram_1r1w #(
      .Depth      (Depth),
      .Width      (Width),
      .FlopMaxBits(FlopMaxBits)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (push_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(push_data_i),
      .rd_en_i  (fetch),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(rd_data)
  );

  assign out_o       = T'(rd_data);
  assign out_valid_o = head_valid_q;
  assign empty_o     = (used_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge clk_i) disable iff (!rst_ni) push_i && !pop_i |-> used_q != CountBits'(Depth);
  endproperty
  assert property (p_no_overflow);

  property p_pop_needs_head;
    @(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_q;
  endproperty
  assert property (p_pop_needs_head);

  property p_count_consistent;
    @(posedge clk_i) disable iff (!rst_ni)
      used_q == stored_q + CountBits'(head_valid_q) && used_q <= CountBits'(Depth);
  endproperty
  assert property (p_count_consistent);
`endif

endmodule
