// Factor multiplier shared by the load and store sides, each side kept in order.
module ksv_ntt_scale
  import ksv_ntt_pkg::*;
#(
    parameter  ksv_ntt_cfg_t Cfg       = KsvNttCfg,
    parameter  type          ld_meta_t = ksv_ntt_ld_meta_t,
    parameter  type          st_meta_t = ksv_ntt_st_meta_t,
    localparam int unsigned  W         = Cfg.ElemWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [       W-1:0] modulus_i,
    input logic [NinvBits-1:0] ninv_i,

    input  logic     [W-1:0] ld_elem_i,
    input  ld_meta_t         ld_meta_i,
    input  logic             ld_elem_valid_i,
    output logic             ld_elem_ready_o,
    input  logic     [W-1:0] ld_factor_i,
    input  logic             ld_factor_valid_i,
    output logic             ld_factor_ready_o,
    output logic     [W-1:0] ld_result_o,
    output ld_meta_t         ld_result_meta_o,
    output logic             ld_result_valid_o,
    input  logic             ld_result_ready_i,

    input  logic     [W-1:0] st_elem_i,
    input  st_meta_t         st_meta_i,
    input  logic             st_elem_valid_i,
    output logic             st_elem_ready_o,
    input  logic     [W-1:0] st_factor_i,
    input  logic             st_factor_valid_i,
    output logic             st_factor_ready_o,
    output logic     [W-1:0] st_result_o,
    output st_meta_t         st_result_meta_o,
    output logic             st_result_valid_o,
    input  logic             st_result_ready_i,

    input  logic abandon_i,
    output logic idle_o
);

  // The output queues cover the credit loop, so one side alone keeps one product per cycle
  localparam int unsigned MulLatency = mont_latency(W);
  localparam int unsigned OutDepth = MulLatency + 8;

  typedef struct packed {
    logic     store;
    ld_meta_t ld;
    st_meta_t st;
  } mul_meta_t;

  typedef struct packed {
    logic [W-1:0] value;
    ld_meta_t     meta;
  } ld_out_t;

  typedef struct packed {
    logic [W-1:0] value;
    st_meta_t     meta;
  } st_out_t;

  // PAIRING
  // A side has a pair when its element and its head factor are both valid and its queue has
  // room reserved for the result.
  logic ld_credit;
  logic st_credit;
  logic ld_pair;
  logic st_pair;
  logic take_ld;
  logic take_st;
  logic last_store_q;

  assign ld_pair = ld_elem_valid_i && ld_factor_valid_i && ld_credit && !abandon_i;
  assign st_pair = st_elem_valid_i && st_factor_valid_i && st_credit && !abandon_i;
  assign take_ld = ld_pair && (!st_pair || last_store_q);
  assign take_st = st_pair && (!ld_pair || !last_store_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_store_q <= 1'b0;
    end else if (take_ld || take_st) begin
      last_store_q <= take_st;
    end
  end

  // While abandoned, every waiting element and factor is taken and dropped, so the load, the
  // store and the twiddle unit can empty whichever half of a pair they hold.
  assign ld_elem_ready_o   = take_ld || abandon_i;
  assign ld_factor_ready_o = take_ld || abandon_i;
  assign st_elem_ready_o   = take_st || abandon_i;
  assign st_factor_ready_o = take_st || abandon_i;

  // MULTIPLIER
  mul_meta_t         in_meta;
  logic              out_valid;
  logic      [W-1:0] out_result;
  mul_meta_t         out_meta;

  assign in_meta.store = take_st;
  assign in_meta.ld    = ld_meta_i;
  assign in_meta.st    = st_meta_i;

  ksv_ntt_mul #(
      .ElemWidth(W),
      .meta_t   (mul_meta_t)
  ) u_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take_ld || take_st),
      .a_i        (take_st ? st_elem_i : ld_elem_i),
      .b_i        (take_st ? st_factor_i : ld_factor_i),
      .meta_i     (in_meta),
      .modulus_i  (modulus_i),
      .ninv_i     (ninv_i),
      .out_valid_o(out_valid),
      .result_o   (out_result),
      .meta_o     (out_meta)
  );

  // OUTPUT QUEUES
  // Each side's results wait in a queue on a RAM wrapper, and every entry is released as it is
  // written. While abandoned, every result is popped and dropped as it arrives, so the credits
  // still come home and idle follows.
  localparam int unsigned LdOutBits = $bits(ld_out_t);
  localparam int unsigned StOutBits = $bits(st_out_t);
  localparam int unsigned QueueCountBits = $clog2(OutDepth + 1);

  ld_out_t ld_push;
  ld_out_t ld_head;
  logic    ld_head_valid;
  logic    ld_pop;
  logic    ld_push_valid;
  logic    ld_all_home;
  st_out_t st_push;
  st_out_t st_head;
  logic    st_head_valid;
  logic    st_pop;
  logic    st_push_valid;
  logic    st_all_home;

  assign ld_push.value = out_result;
  assign ld_push.meta  = out_meta.ld;
  assign st_push.value = out_result;
  assign st_push.meta  = out_meta.st;
  assign ld_push_valid = out_valid && !out_meta.store;
  assign st_push_valid = out_valid && out_meta.store;
  assign ld_pop        = ld_head_valid && (ld_result_ready_i || abandon_i);
  assign st_pop        = st_head_valid && (st_result_ready_i || abandon_i);

  ksv_ntt_twiddle_queue #(
      .Width(LdOutBits),
      .Depth(OutDepth)
  ) u_ld_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (1'b0),
      .push_i         (ld_push_valid),
      .push_data_i    (ld_push),
      .release_i      (ld_push_valid),
      .release_count_i(QueueCountBits'(1)),
      .out_o          (ld_head),
      .out_valid_o    (ld_head_valid),
      .out_ready_i    (ld_result_ready_i || abandon_i),
      // verilator lint_off PINCONNECTEMPTY
      // The credits tell when the side is empty.
      .empty_o        ()
      // verilator lint_on PINCONNECTEMPTY
  );

  ksv_ntt_twiddle_queue #(
      .Width(StOutBits),
      .Depth(OutDepth)
  ) u_st_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (1'b0),
      .push_i         (st_push_valid),
      .push_data_i    (st_push),
      .release_i      (st_push_valid),
      .release_count_i(QueueCountBits'(1)),
      .out_o          (st_head),
      .out_valid_o    (st_head_valid),
      .out_ready_i    (st_result_ready_i || abandon_i),
      // verilator lint_off PINCONNECTEMPTY
      .empty_o        ()
      // verilator lint_on PINCONNECTEMPTY
  );

  ksv_credit #(
      .Max(OutDepth)
  ) u_ld_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (take_ld),
      .give_i (ld_pop),
      .avail_o(ld_credit),
      .full_o (ld_all_home),
      // verilator lint_off PINCONNECTEMPTY
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  ksv_credit #(
      .Max(OutDepth)
  ) u_st_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (take_st),
      .give_i (st_pop),
      .avail_o(st_credit),
      .full_o (st_all_home),
      // verilator lint_off PINCONNECTEMPTY
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign ld_result_o       = ld_head.value;
  assign ld_result_meta_o  = ld_head.meta;
  assign ld_result_valid_o = ld_head_valid && !abandon_i;
  assign st_result_o       = st_head.value;
  assign st_result_meta_o  = st_head.meta;
  assign st_result_valid_o = st_head_valid && !abandon_i;
  assign idle_o            = ld_all_home && st_all_home;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_ld_elem_stable;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      ld_elem_valid_i && !ld_elem_ready_o |=> ld_elem_valid_i && $stable(
        ld_elem_i
    );
  endproperty
  assert property (p_ld_elem_stable);

  property p_ld_factor_stable;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      ld_factor_valid_i && !ld_factor_ready_o |=> ld_factor_valid_i && $stable(
        ld_factor_i
    );
  endproperty
  assert property (p_ld_factor_stable);

  property p_st_elem_stable;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      st_elem_valid_i && !st_elem_ready_o |=> st_elem_valid_i && $stable(
        st_elem_i
    );
  endproperty
  assert property (p_st_elem_stable);

  property p_st_factor_stable;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      st_factor_valid_i && !st_factor_ready_o |=> st_factor_valid_i && $stable(
        st_factor_i
    );
  endproperty
  assert property (p_st_factor_stable);

  property p_ld_result_stable;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      ld_result_valid_o && !ld_result_ready_i |=> ld_result_valid_o && $stable(
        ld_result_o
    );
  endproperty
  assert property (p_ld_result_stable);

  property p_st_result_stable;
    @(posedge clk_i) disable iff (!rst_ni || abandon_i)
      st_result_valid_o && !st_result_ready_i |=> st_result_valid_o && $stable(
        st_result_o
    );
  endproperty
  assert property (p_st_result_stable);

  property p_one_side;
    @(posedge clk_i) disable iff (!rst_ni) !(take_ld && take_st);
  endproperty
  assert property (p_one_side);

  // Both sides with a pair take turns
  property p_alternate;
    @(posedge clk_i) disable iff (!rst_ni) ld_pair && st_pair |-> (take_st == !last_store_q);
  endproperty
  assert property (p_alternate);

  property p_abandon_issues_nothing;
    @(posedge clk_i) disable iff (!rst_ni) abandon_i |-> !take_ld && !take_st;
  endproperty
  assert property (p_abandon_issues_nothing);
`endif

endmodule
