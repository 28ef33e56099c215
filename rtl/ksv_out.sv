// Output stage: three AXI4-Stream managers with shared row admission, and the checker.
module ksv_out
  import ksv_pkg::*;
#(
    parameter ksv_cfg_t Cfg        = KsvFullCfg,
    parameter type      axis_req_t = ksv_pkg::axis_req_t,
    parameter type      axis_rsp_t = ksv_pkg::axis_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */  // row count and checker fields only
    input ksv_job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     job_start_i,

    input  ksv_row_out_t row_i,
    input  logic         row_push_i,
    output logic         row_room_o,

    output axis_req_t axis_a_req_o,
    input  axis_rsp_t axis_a_rsp_i,
    output axis_req_t axis_b_req_o,
    input  axis_rsp_t axis_b_rsp_i,
    output axis_req_t axis_c_req_o,
    input  axis_rsp_t axis_c_rsp_i,

    output ksv_check_t check_o,
    output logic       idle_o,
    output logic       perf_out_stall_o
);

  // ADMISSION
  // A row enters all three buffers, and the checker when it is on, in one
  // cycle. Ready depends on flops only, because ksv_acc raises valid only
  // while ready is high.
  row_t                   last_row_q;
  logic                   check_on;
  logic                   accept;
  logic                   last;
  logic [NumMatrices-1:0] room;
  logic [NumMatrices-1:0] empty;
  logic [NumMatrices-1:0] stall;
  logic                   check_room;
  logic                   check_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_row_q <= '1;
    end else if (job_start_i) begin
      last_row_q <= job_i.desc.num_rows - 1'b1;
    end
  end

  assign check_on   = Cfg.SatChecker && job_i.desc.check_en;
  assign row_room_o = (&room) && (!check_on || check_room);
  assign accept     = row_push_i && row_room_o;
  assign last       = (row_i.row == last_row_q);

  // STREAMS
  ksv_out_stream #(
      .Depth     (Cfg.OutDepth),
      .ElemWidth (Cfg.ElemWidth),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_stream_a (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (accept),
      .data_i    (row_i.az[Cfg.ElemWidth-1:0]),
      .user_i    (row_i.row),
      .last_i    (last),
      .room_o    (room[MatA]),
      .empty_o   (empty[MatA]),
      .axis_req_o(axis_a_req_o),
      .axis_rsp_i(axis_a_rsp_i),
      .stall_o   (stall[MatA])
  );

  ksv_out_stream #(
      .Depth     (Cfg.OutDepth),
      .ElemWidth (Cfg.ElemWidth),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_stream_b (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (accept),
      .data_i    (row_i.bz[Cfg.ElemWidth-1:0]),
      .user_i    (row_i.row),
      .last_i    (last),
      .room_o    (room[MatB]),
      .empty_o   (empty[MatB]),
      .axis_req_o(axis_b_req_o),
      .axis_rsp_i(axis_b_rsp_i),
      .stall_o   (stall[MatB])
  );

  ksv_out_stream #(
      .Depth     (Cfg.OutDepth),
      .ElemWidth (Cfg.ElemWidth),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_stream_c (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (accept),
      .data_i    (row_i.cz[Cfg.ElemWidth-1:0]),
      .user_i    (row_i.row),
      .last_i    (last),
      .room_o    (room[MatC]),
      .empty_o   (empty[MatC]),
      .axis_req_o(axis_c_req_o),
      .axis_rsp_i(axis_c_rsp_i),
      .stall_o   (stall[MatC])
  );

  // CHECKER
  if (Cfg.SatChecker) begin : gen_check
    ksv_out_check #(
        .Cfg(Cfg)
    ) u_check (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .job_i      (job_i),
        .job_start_i(job_start_i),
        .push_i     (accept && check_on),
        .row_i      (row_i),
        .room_o     (check_room),
        .check_o    (check_o),
        .idle_o     (check_idle)
    );
  end else begin : gen_no_check
    assign check_room = 1'b1;
    assign check_idle = 1'b1;
    assign check_o    = '0;
  end

  assign idle_o           = (&empty) && check_idle;
  assign perf_out_stall_o = |stall;

  // ASSERTIONS
`ifndef SYNTHESIS
  // ksv_acc pushes a row only while room is high, and drops its rows on an abort
  property p_push_with_room;
    @(posedge clk_i) disable iff (!rst_ni) row_push_i |-> row_room_o;
  endproperty
  assert property (p_push_with_room);

  // Rows arrive in order from 0 within a job
  row_t next_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_row_q <= '0;
    end else if (job_start_i) begin
      next_row_q <= '0;
    end else if (accept) begin
      next_row_q <= next_row_q + 1'b1;
    end
  end

  property p_rows_in_order;
    @(posedge clk_i) disable iff (!rst_ni) accept |-> (row_i.row == next_row_q);
  endproperty
  assert property (p_rows_in_order);

  property p_start_idle;
    @(posedge clk_i) disable iff (!rst_ni) job_start_i |-> idle_o && !row_push_i;
  endproperty
  assert property (p_start_idle);

  property p_no_row_past_end;
    @(posedge clk_i) disable iff (!rst_ni) accept |-> (row_i.row <= last_row_q);
  endproperty
  assert property (p_no_row_past_end);
`endif

endmodule
