// Write beat FIFO of the store: a RAM drained through two output registers, with a flush.
module ksv_ntt_store_beats #(
    parameter  int unsigned Depth     = 64,
    parameter  int unsigned Width     = 512,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic             push_i,  // room is kept by the caller
    input logic [Width-1:0] data_i,

    output logic [Width-1:0] out_o,
    output logic             out_valid_o,
    input  logic             out_ready_i,

    output logic [CountBits-1:0] count_o  // beats anywhere in the FIFO
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned HeldBits = 2;
  localparam logic [HeldBits-1:0] OutSlots = 2'd2;

  typedef logic [PtrBits-1:0] ptr_t;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  ptr_t                 wr_ptr_q;
  ptr_t                 rd_ptr_q;
  logic [CountBits-1:0] ram_count_q;
  logic [CountBits-1:0] total_q;
  logic [ HeldBits-1:0] held_q;  // beats in the output registers or being read
  logic                 rd_pending_q;
  logic                 issue;
  logic                 pop;
  logic [    Width-1:0] rd_data;

  // BUFFER
  ksv_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (push_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(data_i),
      .rd_en_i  (issue),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(rd_data)
  );

  // READ ISSUE
  // A read is issued only when the output registers will have room for it, counting the
  // beat that leaves in this cycle.
  assign pop   = out_valid_o && out_ready_i;
  assign issue = !clear_i && (ram_count_q != '0) && ((held_q < OutSlots) || pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      total_q      <= '0;
      held_q       <= '0;
      rd_pending_q <= 1'b0;
    end else if (clear_i) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      total_q      <= '0;
      held_q       <= '0;
      rd_pending_q <= 1'b0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (issue) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      ram_count_q  <= ram_count_q + CountBits'(push_i) - CountBits'(issue);
      total_q      <= total_q + CountBits'(push_i) - CountBits'(pop);
      held_q       <= held_q + HeldBits'(issue) - HeldBits'(pop);
      rd_pending_q <= issue;
    end
  end

  // OUTPUT REGISTERS
  logic                out_ready;
  logic [HeldBits-1:0] out_count;

  ksv_fifo #(
      .T    (logic [Width-1:0]),
      .Depth(32'(OutSlots))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_i       (rd_data),
      .in_valid_i (rd_pending_q),
      .in_ready_o (out_ready),
      .out_o      (out_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .count_o    (out_count)
  );

  assign count_o = total_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_push_room;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) push_i |-> total_q < CountBits'(Depth) || pop;
  endproperty
  assert property (p_push_room);

  property p_total_split;
    @(posedge clk_i) disable iff (!rst_ni) total_q == ram_count_q + CountBits'(held_q);
  endproperty
  assert property (p_total_split);

  property p_held_split;
    @(posedge clk_i) disable iff (!rst_ni) held_q == out_count + HeldBits'(rd_pending_q);
  endproperty
  assert property (p_held_split);

  property p_out_takes_read;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) rd_pending_q |-> out_ready;
  endproperty
  assert property (p_out_takes_read);
`endif

endmodule
