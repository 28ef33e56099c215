// Open-row accumulator: sums products into the rows of the open-row ring and releases them in order.
module ksv_acc
  import ksv_pkg::*;
#(
    parameter ksv_cfg_t    Cfg            = KsvFullCfg,
    parameter int unsigned RamFlopMaxBits = 4096         // largest RAM built from flops
) (
    input logic clk_i,
    input logic rst_ni,

    input ksv_job_t job_i,
    input logic     job_start_i,
    input row_t     kill_row_i,
    input logic     abort_i,

    input  ksv_row_open_t row_open_i,
    input  logic          row_open_valid_i,
    output logic          row_open_ready_o,
    input  ksv_count_t    count_i,
    input  logic          count_valid_i,

    input  logic          small_valid_i,
    input  elem_t         small_value_i,
    input  ksv_mul_meta_t small_meta_i,
    input  logic          mont_valid_i,
    input  elem_t         mont_value_i,
    input  ksv_mul_meta_t mont_meta_i,
    output logic          small_credit_o,
    output logic          mont_credit_o,

    output ksv_row_out_t row_o,
    output logic         row_push_o,
    input  logic         row_room_i,

    output row_t     head_o,
    output ksv_err_t err_o,
    output logic     idle_o
);

  localparam int unsigned Slots = Cfg.NumOpenRows;
  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned Width = Cfg.ElemWidth;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned LaneBits = $clog2(Lanes);
  localparam int unsigned PendingBits = 12;  // entries in flight, not row length
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);

  typedef struct packed {
    row_t             row;
    matrix_e          matrix;
    logic [Width-1:0] value;
  } product_t;

  typedef struct packed {
    row_t                              row;
    logic [NumMatrices-1:0][Width-1:0] total;
  } out_entry_t;

  logic [Width-1:0] modulus;

  assign modulus = job_i.ctx.modulus[Width-1:0];

  // INTAKE
  product_t small_push;
  product_t mont_push;
  product_t small_head;
  product_t mont_head;
  logic     small_head_valid;
  logic     mont_head_valid;
  logic     small_empty;
  logic     mont_empty;
  logic     small_pop;
  logic     mont_pop;

  assign small_push = '{
          row: small_meta_i.row,
          matrix: small_meta_i.matrix,
          value: small_value_i[Width-1:0]
      };
  assign mont_push = '{
          row: mont_meta_i.row,
          matrix: mont_meta_i.matrix,
          value: mont_value_i[Width-1:0]
      };

  ksv_acc_intake #(
      .T          (product_t),
      .Depth      (SmallIntakeDepth),
      .FlopMaxBits(RamFlopMaxBits)
  ) u_small_intake (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (small_valid_i),
      .push_data_i(small_push),
      .out_valid_o(small_head_valid),
      .out_o      (small_head),
      .pop_i      (small_pop),
      .empty_o    (small_empty)
  );

  ksv_acc_intake #(
      .T          (product_t),
      .Depth      (MontIntakeDepth),
      .FlopMaxBits(RamFlopMaxBits)
  ) u_mont_intake (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (mont_valid_i),
      .push_data_i(mont_push),
      .out_valid_o(mont_head_valid),
      .out_o      (mont_head),
      .pop_i      (mont_pop),
      .empty_o    (mont_empty)
  );

  // INTAKE ARBITER
  logic     [1:0] intake_gnt;
  logic           intake_any;
  logic           slice_ready;
  product_t       slice_in;

  ksv_rr_arb #(
      .N(2)
  ) u_intake_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   ({mont_head_valid, small_head_valid}),
      .accept_i(slice_ready),
      .gnt_o   (intake_gnt),
      .valid_o (intake_any)
  );

  assign small_pop      = intake_gnt[0] && slice_ready;
  assign mont_pop       = intake_gnt[1] && slice_ready;
  assign slice_in       = intake_gnt[1] ? mont_head : small_head;
  assign small_credit_o = small_pop;
  assign mont_credit_o  = mont_pop;

  // PRODUCT SLICE AND KILL FILTER
  product_t                prod;
  logic                    prod_valid;
  logic                    prod_drop;
  logic                    prod_live;
  logic                    prod_add;
  logic                    prod_direct;
  logic     [LaneBits-1:0] prod_lane;
  logic     [SlotBits-1:0] prod_slot;
  logic                    aborted;

  ksv_reg_slice #(
      .T(product_t)
  ) u_product_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_i       (slice_in),
      .in_valid_i (intake_any),
      .in_ready_o (slice_ready),
      .out_o      (prod),
      .out_valid_o(prod_valid),
      .out_ready_i(prod_drop || prod_add || prod_direct)
  );

  assign prod_drop = prod_valid && ((prod.row >= kill_row_i) || aborted);
  assign prod_live = prod_valid && !prod_drop;
  assign prod_slot = prod.row[SlotBits-1:0];

  // ROW RING
  row_t                released_q;  // rows taken by ksv_out in this job
  logic                release_req;
  logic                release_go;
  logic [SlotBits-1:0] head_slot;
  logic                open;
  logic [SlotBits-1:0] open_slot;
  logic [   Slots-1:0] live;
  logic [   Slots-1:0] settled;
  logic                active;
  logic                ring_idle;
  logic                out_space;

  ksv_acc_rows #(
      .Slots      (Slots),
      .PendingBits(PendingBits)
  ) u_rows (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_start_i     (job_start_i),
      .num_rows_i      (job_i.desc.num_rows),
      .kill_row_i      (kill_row_i),
      .abort_i         (abort_i),
      .released_i      (released_q),
      .row_open_i      (row_open_i),
      .row_open_valid_i(row_open_valid_i),
      .row_open_ready_o(row_open_ready_o),
      .count_i         (count_i),
      .count_valid_i   (count_valid_i),
      .issue_i         (prod_add || prod_direct),
      .issue_slot_i    (prod_slot),
      .issue_matrix_i  (prod.matrix),
      .settled_i       (settled),
      .out_space_i     (out_space),
      .release_req_o   (release_req),
      .release_go_i    (release_go),
      .head_slot_o     (head_slot),
      .head_o          (head_o),
      .open_o          (open),
      .open_slot_o     (open_slot),
      .live_o          (live),
      .active_o        (active),
      .ring_idle_o     (ring_idle),
      .aborted_o       (aborted),
      .err_o           (err_o)
  );

  // LANE TABLE
  logic                                    merge;
  logic    [   SlotBits-1:0]               merge_slot;
  matrix_e                                 merge_matrix;
  logic    [   LaneBits-1:0]               merge_dest;
  logic    [   LaneBits-1:0]               merge_src;
  logic    [NumMatrices-1:0]               release_lane_valid;
  logic    [NumMatrices-1:0][LaneBits-1:0] release_lane;
  logic                                    wb_valid;
  logic    [   SlotBits-1:0]               wb_slot;
  matrix_e                                 wb_matrix;
  logic    [   LaneBits-1:0]               wb_lane;

  ksv_acc_lanes #(
      .Slots(Slots),
      .Lanes(Lanes)
  ) u_lanes (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .prod_valid_i        (prod_live),
      .prod_slot_i         (prod_slot),
      .prod_matrix_i       (prod.matrix),
      .prod_add_o          (prod_add),
      .prod_direct_o       (prod_direct),
      .prod_lane_o         (prod_lane),
      .open_i              (open),
      .open_slot_i         (open_slot),
      .live_i              (live),
      .active_i            (active),
      .settled_o           (settled),
      .merge_o             (merge),
      .merge_slot_o        (merge_slot),
      .merge_matrix_o      (merge_matrix),
      .merge_dest_o        (merge_dest),
      .merge_src_o         (merge_src),
      .release_req_i       (release_req),
      .head_slot_i         (head_slot),
      .release_go_o        (release_go),
      .release_lane_valid_o(release_lane_valid),
      .release_lane_o      (release_lane),
      .wb_valid_i          (wb_valid),
      .wb_slot_i           (wb_slot),
      .wb_matrix_i         (wb_matrix),
      .wb_lane_i           (wb_lane)
  );

  // ADDER LOOP
  logic                              release_valid;
  logic [NumMatrices-1:0][Width-1:0] release_sum;
  logic                              loop_empty;

  ksv_acc_loop #(
      .Slots      (Slots),
      .Lanes      (Lanes),
      .Width      (Width),
      .FlopMaxBits(RamFlopMaxBits)
  ) u_loop (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .modulus_i           (modulus),
      .prod_slot_i         (prod_slot),
      .prod_matrix_i       (prod.matrix),
      .prod_value_i        (prod.value),
      .prod_add_i          (prod_add),
      .prod_direct_i       (prod_direct),
      .prod_lane_i         (prod_lane),
      .merge_i             (merge),
      .merge_slot_i        (merge_slot),
      .merge_matrix_i      (merge_matrix),
      .merge_dest_i        (merge_dest),
      .merge_src_i         (merge_src),
      .release_go_i        (release_go),
      .release_slot_i      (head_slot),
      .release_lane_valid_i(release_lane_valid),
      .release_lane_i      (release_lane),
      .release_valid_o     (release_valid),
      .release_sum_o       (release_sum),
      .wb_valid_o          (wb_valid),
      .wb_slot_o           (wb_slot),
      .wb_matrix_o         (wb_matrix),
      .wb_lane_o           (wb_lane),
      .empty_o             (loop_empty)
  );

  // OUTPUT BUFFER
  // Room is reserved when the release read issues, so the buffer never
  // refuses the data that arrives from the banks a cycle later.
  row_t                          release_row_q;
  out_entry_t                    out_push;
  out_entry_t                    out_head;
  logic                          out_ready;
  logic                          out_valid;
  logic                          out_take;
  logic       [OutCountBits-1:0] out_count;

  always_ff @(posedge clk_i) begin
    if (release_go) begin
      release_row_q <= head_o;
    end
  end

  assign out_push   = '{row: release_row_q, total: release_sum};

  // A row is released only when ksv_out takes it. It is offered only while
  // ksv_out has room, so an abort can drop every row held here, and the row
  // in flight from the banks, without breaking the handshake.
  assign out_take   = out_valid && row_room_i && !abort_i;
  assign row_push_o = out_take;

  ksv_fifo #(
      .T    (out_entry_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (abort_i),
      .in_i       (out_push),
      .in_valid_i (release_valid),
      .in_ready_o (out_ready),
      .out_o      (out_head),
      .out_valid_o(out_valid),
      .out_ready_i(out_take),
      .count_o    (out_count)
  );

  assign row_o = '{
          row: out_head.row,
          az: elem_t'(out_head.total[MatA]),
          bz: elem_t'(out_head.total[MatB]),
          cz: elem_t'(out_head.total[MatC])
      };

  assign out_space = (out_count + OutCountBits'(release_valid)) < OutCountBits'(OutDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
    end else if (job_start_i) begin
      released_q <= '0;
    end else if (out_take) begin
      released_q <= released_q + 1'b1;
    end
  end

  // IDLE
  assign idle_o = small_empty && mont_empty && !prod_valid && loop_empty && (out_count == '0)
               && ring_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_rows_in_order;
    @(posedge clk_i) disable iff (!rst_ni) row_push_o |-> row_o.row == released_q;
  endproperty
  assert property (p_rows_in_order);

  property p_push_with_room;
    @(posedge clk_i) disable iff (!rst_ni) row_push_o |-> row_room_i;
  endproperty
  assert property (p_push_with_room);

  property p_nothing_after_abort;
    @(posedge clk_i) disable iff (!rst_ni) aborted |-> !out_valid && !release_valid;
  endproperty
  assert property (p_nothing_after_abort);

  property p_release_count;
    @(posedge clk_i) disable iff (!rst_ni)
      released_q + row_t'(out_count) + row_t'(release_valid) == head_o || aborted;
  endproperty
  assert property (p_release_count);

  property p_out_never_refuses;
    @(posedge clk_i) disable iff (!rst_ni) release_valid |-> out_ready;
  endproperty
  assert property (p_out_never_refuses);

  property p_small_value_below_modulus;
    @(posedge clk_i) disable iff (!rst_ni) small_valid_i |-> small_value_i < elem_t'(modulus);
  endproperty
  assert property (p_small_value_below_modulus);

  property p_mont_value_below_modulus;
    @(posedge clk_i) disable iff (!rst_ni) mont_valid_i |-> mont_value_i < elem_t'(modulus);
  endproperty
  assert property (p_mont_value_below_modulus);

  property p_start_when_idle;
    @(posedge clk_i) disable iff (!rst_ni) job_start_i |-> idle_o;
  endproperty
  assert property (p_start_when_idle);

`endif

endmodule
