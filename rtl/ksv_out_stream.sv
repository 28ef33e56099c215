// One AXI4-Stream output: a RAM row buffer drained through a register slice.
module ksv_out_stream
  import ksv_pkg::*;
#(
    parameter int unsigned Depth      = 32,
    parameter int unsigned ElemWidth  = ElemBits,
    parameter type         axis_req_t = ksv_pkg::axis_req_t,
    parameter type         axis_rsp_t = ksv_pkg::axis_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 push_i,
    input  logic [ElemWidth-1:0] data_i,
    input  row_t                 user_i,
    input  logic                 last_i,
    output logic                 room_o,
    output logic                 empty_o,

    output axis_req_t axis_req_o,
    input  axis_rsp_t axis_rsp_i,
    output logic      stall_o
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned HeldBits = 2;
  localparam logic [HeldBits-1:0] SliceSlots = 2'd2;

  if (ElemWidth > AxisDataBits) begin : gen_width_check
    $error("ksv_out_stream: ElemWidth must not exceed the TDATA width");
  end

  // Only the element's own bits are buffered. TDATA above them is driven to zero.
  typedef struct packed {
    logic [ElemWidth-1:0]    data;
    logic [AxisUserBits-1:0] user;
    logic                    last;
  } beat_t;

  typedef logic [PtrBits-1:0] ptr_t;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  ptr_t                  wr_ptr_q;
  ptr_t                  rd_ptr_q;
  logic  [CountBits-1:0] count_q;  // rows in the RAM
  logic  [CountBits-1:0] total_q;  // rows anywhere in the stream
  logic  [ HeldBits-1:0] held_q;  // rows in the slice or being read
  logic                  rd_pending_q;
  logic                  issue;
  logic                  pop;
  beat_t                 wr_beat;
  beat_t                 rd_beat;
  beat_t                 out_beat;
  logic                  out_valid;
  logic                  slice_ready;

  // BUFFER
  assign wr_beat.data = data_i;
  assign wr_beat.user = AxisUserBits'(user_i);
  assign wr_beat.last = last_i;

  ksv_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(beat_t))
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (push_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(wr_beat),
      .rd_en_i  (issue),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(rd_beat)
  );

  // READ ISSUE
  // A read is issued only when the slice will have a free place for its
  // data, counting the row that leaves in this cycle.
  assign pop   = out_valid && axis_rsp_i.tready;
  assign issue = (count_q != '0) && ((held_q < SliceSlots) || pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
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
      count_q      <= count_q + CountBits'(push_i) - CountBits'(issue);
      total_q      <= total_q + CountBits'(push_i) - CountBits'(pop);
      held_q       <= held_q + HeldBits'(issue) - HeldBits'(pop);
      rd_pending_q <= issue;
    end
  end

  // OUTPUT SLICE
  ksv_reg_slice #(
      .T(beat_t)
  ) u_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_i       (rd_beat),
      .in_valid_i (rd_pending_q),
      .in_ready_o (slice_ready),
      .out_o      (out_beat),
      .out_valid_o(out_valid),
      .out_ready_i(axis_rsp_i.tready)
  );

  // The slice data has no reset, so tlast is gated by tvalid to be known from reset on
  always_comb begin
    axis_req_o        = '0;
    axis_req_o.tdata  = AxisDataBits'(out_beat.data);
    axis_req_o.tuser  = out_beat.user;
    axis_req_o.tlast  = out_valid && out_beat.last;
    axis_req_o.tvalid = out_valid;
  end

  // Depth counts the slice as well, so a stream holds at most Depth rows
  assign room_o  = (total_q != CountBits'(Depth));
  assign empty_o = (total_q == '0);
  assign stall_o = out_valid && !axis_rsp_i.tready;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_push_room;
    @(posedge clk_i) disable iff (!rst_ni) push_i |-> room_o;
  endproperty
  assert property (p_push_room);

  property p_count_bound;
    @(posedge clk_i) disable iff (!rst_ni) count_q <= CountBits'(Depth);
  endproperty
  assert property (p_count_bound);

  property p_total_split;
    @(posedge clk_i) disable iff (!rst_ni) total_q == count_q + CountBits'(held_q);
  endproperty
  assert property (p_total_split);

  property p_held_bound;
    @(posedge clk_i) disable iff (!rst_ni) held_q <= SliceSlots;
  endproperty
  assert property (p_held_bound);

  property p_slice_takes_read;
    @(posedge clk_i) disable iff (!rst_ni) rd_pending_q |-> slice_ready;
  endproperty
  assert property (p_slice_takes_read);

  property p_axis_hold;
    @(posedge clk_i) disable iff (!rst_ni)
      axis_req_o.tvalid && !axis_rsp_i.tready |=>
        axis_req_o.tvalid && $stable(
        axis_req_o.tdata
    ) && $stable(
        axis_req_o.tuser
    ) && $stable(
        axis_req_o.tlast
    );
  endproperty
  assert property (p_axis_hold);
`endif

endmodule
