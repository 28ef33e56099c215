// Lane table of the accumulator: lane choice for products, merge selection and release lanes.
module ksv_acc_lanes
  import ksv_pkg::*;
#(
    parameter int unsigned Slots = 128,
    parameter int unsigned Lanes = 4,
    localparam int unsigned SlotBits = $clog2(Slots),
    localparam int unsigned LaneBits = $clog2(Lanes)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   prod_valid_i,
    input  logic    [SlotBits-1:0] prod_slot_i,
    input  matrix_e                prod_matrix_i,
    output logic                   prod_add_o,
    output logic                   prod_direct_o,
    output logic    [LaneBits-1:0] prod_lane_o,

    input  logic                open_i,
    input  logic [SlotBits-1:0] open_slot_i,
    input  logic [   Slots-1:0] live_i,
    input  logic                active_i,
    output logic [   Slots-1:0] settled_o,

    output logic                   merge_o,
    output logic    [SlotBits-1:0] merge_slot_o,
    output matrix_e                merge_matrix_o,
    output logic    [LaneBits-1:0] merge_dest_o,
    output logic    [LaneBits-1:0] merge_src_o,

    input  logic                                 release_req_i,
    input  logic [   SlotBits-1:0]               head_slot_i,
    output logic                                 release_go_o,
    output logic [NumMatrices-1:0]               release_lane_valid_o,
    output logic [NumMatrices-1:0][LaneBits-1:0] release_lane_o,

    input logic                   wb_valid_i,
    input logic    [SlotBits-1:0] wb_slot_i,
    input matrix_e                wb_matrix_i,
    input logic    [LaneBits-1:0] wb_lane_i
);

  typedef logic [Lanes-1:0] lanes_t;
  typedef logic [Slots-1:0][Lanes-1:0] table_t;

  // Without a subtraction, which would cost a borrow chain in every entry
  function automatic logic two_or_more(lanes_t v);
    logic seen;
    logic two;
    seen = 1'b0;
    two  = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      two  = two | (seen & v[l]);
      seen = seen | v[l];
    end
    return two;
  endfunction

  function automatic logic [LaneBits-1:0] lowest(lanes_t v);
    logic [LaneBits-1:0] index;
    index = '0;
    for (int l = Lanes - 1; l >= 0; l--) begin
      if (v[l]) begin
        index = LaneBits'(l);
      end
    end
    return index;
  endfunction

  // First set lane at or after start, wrapping. Starting at the slot's low
  // bits spreads single-lane slots over the banks, which keeps release reads
  // out of the way of adds.
  function automatic logic [LaneBits-1:0] first_from(lanes_t v, logic [LaneBits-1:0] start);
    lanes_t rotated;
    rotated = lanes_t'({v, v} >> start);
    return LaneBits'(lowest(rotated) + start);
  endfunction

  function automatic logic [Slots-1:0] decode(logic [SlotBits-1:0] slot);
    logic [Slots-1:0] hit;
    for (int s = 0; s < Slots; s++) begin
      hit[s] = (slot == SlotBits'(s));
    end
    return hit;
  endfunction

  // Reads go through the decoded slot as an AND-OR, so every read of the
  // table shares the decoders of the updates instead of building its own
  // multiplexer tree.
  function automatic lanes_t read_entry(table_t entries, logic [Slots-1:0] hit);
    lanes_t value;
    value = '0;
    for (int s = 0; s < Slots; s++) begin
      value = value | (entries[s] & {Lanes{hit[s]}});
    end
    return value;
  endfunction

  function automatic lanes_t pick_matrix_lanes(lanes_t [NumMatrices-1:0] lanes, matrix_e matrix);
    case (matrix)
      MatB:    return lanes[MatB];
      MatC:    return lanes[MatC];
      default: return lanes[MatA];
    endcase
  endfunction

  // LANE STATE
  // One table per matrix. A busy lane is always valid, because only a valid
  // lane enters the loop and a merge empties only a lane that is not busy.
  table_t [NumMatrices-1:0] valid_q;
  table_t [NumMatrices-1:0] busy_q;  // destination of an operation in the adder loop
  table_t [NumMatrices-1:0] free;  // valid and out of the loop

  for (genvar m = 0; m < NumMatrices; m++) begin : gen_free
    assign free[m] = valid_q[m] & ~busy_q[m];
  end

  // SLOT DECODERS
  // Shared by the reads and the updates of all three tables
  logic    [   Slots-1:0] prod_hit;
  logic    [   Slots-1:0] head_hit;
  logic    [   Slots-1:0] cand_hit;
  logic    [   Slots-1:0] wb_hit;
  logic    [   Slots-1:0] open_hit;
  logic                   cand_valid_q;
  logic    [SlotBits-1:0] cand_slot_q;
  matrix_e                cand_matrix_q;

  assign prod_hit = decode(prod_slot_i);
  assign head_hit = decode(head_slot_i);
  assign cand_hit = decode(cand_slot_q);
  assign wb_hit   = decode(wb_slot_i);
  assign open_hit = open_i ? decode(open_slot_i) : '0;

  // PRODUCT LANE CHOICE
  // A product prefers a valid lane that is out of the loop (add), then an
  // empty one (direct write). A direct write avoids the bank of this cycle's
  // write-back. At most three operations are in the loop and each holds one
  // lane, so a lane is always left.
  lanes_t [NumMatrices-1:0] prod_valid_all;
  lanes_t [NumMatrices-1:0] prod_free_all;
  lanes_t                   prod_valid_lanes;
  lanes_t                   wb_mask;
  lanes_t                   add_lanes;
  lanes_t                   direct_lanes;
  logic   [   LaneBits-1:0] lane_start;
  logic   [   LaneBits-1:0] add_pick;
  logic   [   LaneBits-1:0] direct_pick;

  for (genvar m = 0; m < NumMatrices; m++) begin : gen_prod_read
    assign prod_valid_all[m] = read_entry(valid_q[m], prod_hit);
    assign prod_free_all[m]  = read_entry(free[m], prod_hit);
  end

  assign prod_valid_lanes = pick_matrix_lanes(prod_valid_all, prod_matrix_i);
  assign add_lanes = pick_matrix_lanes(prod_free_all, prod_matrix_i);
  assign wb_mask = (wb_valid_i && wb_matrix_i == prod_matrix_i) ? lanes_t'(1) << wb_lane_i : '0;
  assign direct_lanes = ~prod_valid_lanes & ~wb_mask;
  assign lane_start = prod_slot_i[LaneBits-1:0];
  assign prod_add_o = prod_valid_i && (add_lanes != '0);
  assign prod_direct_o = prod_valid_i && (add_lanes == '0) && (direct_lanes != '0);
  assign add_pick = first_from(add_lanes, lane_start);
  assign direct_pick = first_from(direct_lanes, lane_start);
  assign prod_lane_o = (add_lanes != '0) ? add_pick : direct_pick;

  // RELEASE LANES
  // A complete slot holds at most one valid lane per matrix. A release read
  // gives way to a product add on the same bank.
  lanes_t [NumMatrices-1:0] head_lanes;
  lanes_t                   prod_head_lanes;
  logic                     release_conflict;

  for (genvar m = 0; m < NumMatrices; m++) begin : gen_head_read
    assign head_lanes[m]           = read_entry(valid_q[m], head_hit);
    assign release_lane_valid_o[m] = (head_lanes[m] != '0);
    assign release_lane_o[m]       = lowest(head_lanes[m]);
  end

  assign prod_head_lanes  = pick_matrix_lanes(head_lanes, prod_matrix_i);
  assign release_conflict = prod_add_o && prod_head_lanes[prod_lane_o];
  assign release_go_o     = release_req_i && !release_conflict;

  // MERGE CANDIDATE
  // Chosen one cycle ahead from the registered state, starting at the head
  // slot, and checked again against the current state when it issues.
  logic    [   Slots-1:0] mergeable;
  logic    [   Slots-1:0] upper_mask;
  logic    [   Slots-1:0] upper;
  logic    [   Slots-1:0] pick;
  logic    [SlotBits-1:0] pick_slot;
  matrix_e                pick_matrix;
  logic    [   Slots-1:0] slot_matrix_bit[2];  // lowest mergeable matrix of each slot

  function automatic logic [Slots-1:0] first_one(logic [Slots-1:0] v);
    logic [Slots-1:0] below;
    below = v << 1;
    for (int step = 1; step < Slots; step = step * 2) begin
      below = below | (below << step);
    end
    return v & ~below;
  endfunction

  for (genvar s = 0; s < Slots; s++) begin : gen_mergeable
    logic [NumMatrices-1:0] two;
    for (genvar m = 0; m < NumMatrices; m++) begin : gen_matrix
      assign two[m] = two_or_more(free[m][s]);
    end
    assign mergeable[s]          = live_i[s] && (two != '0);
    assign slot_matrix_bit[0][s] = !two[MatA] && two[MatB];
    assign slot_matrix_bit[1][s] = !two[MatA] && !two[MatB];
  end

  assign upper_mask = {Slots{1'b1}} << head_slot_i;
  assign upper      = mergeable & upper_mask;
  assign pick       = (upper != '0) ? first_one(upper) : first_one(mergeable);

  // One-hot to binary as OR trees over the picked slot
  always_comb begin
    for (int b = 0; b < SlotBits; b++) begin
      logic [Slots-1:0] has_bit;
      for (int s = 0; s < Slots; s++) begin
        has_bit[s] = ((s >> b) & 1) != 0;
      end
      pick_slot[b] = |(pick & has_bit);
    end
    pick_matrix = matrix_e'({|(pick & slot_matrix_bit[1]), |(pick & slot_matrix_bit[0])});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q  <= 1'b0;
      cand_slot_q   <= '0;
      cand_matrix_q <= MatA;
    end else begin
      cand_valid_q  <= active_i && (mergeable != '0);
      cand_slot_q   <= pick_slot;
      cand_matrix_q <= pick_matrix;
    end
  end

  // MERGE ISSUE
  // A merge takes the adder only when no product add does. It avoids the
  // banks of a release read in the same cycle.
  lanes_t [NumMatrices-1:0] cand_free_all;
  lanes_t                   cand_lanes;
  lanes_t                   cand_excluded;
  lanes_t                   dest_mask;
  logic                     cand_ready;

  for (genvar m = 0; m < NumMatrices; m++) begin : gen_cand_read
    assign cand_free_all[m] = read_entry(free[m], cand_hit);
  end

  assign cand_excluded = release_req_i ? pick_matrix_lanes(head_lanes, cand_matrix_q) : '0;
  assign cand_lanes = pick_matrix_lanes(cand_free_all, cand_matrix_q) & ~cand_excluded;
  assign merge_dest_o = lowest(cand_lanes);
  assign dest_mask = lanes_t'(1) << merge_dest_o;
  assign merge_src_o = lowest(cand_lanes & ~dest_mask);
  assign cand_ready = two_or_more(cand_lanes);
  assign merge_o = cand_valid_q && cand_ready && active_i && live_i[cand_slot_q] && !prod_add_o;
  assign merge_slot_o = cand_slot_q;
  assign merge_matrix_o = cand_matrix_q;

  // STATE UPDATE
  // Each operation is reduced to a lane mask per matrix, and each slot
  // applies the masks of the operations whose decoded slot it is. A product
  // add and a merge never issue together, so the operation entering the loop
  // has one slot and one mask. The source lane of a merge is empty once it has
  // been read, so only the destination stays busy. No set and clear ever meet
  // on one lane, because a product or a merge takes only lanes out of the loop
  // and a write-back only a busy one.
  logic [Slots-1:0] loop_hit;
  table_t [NumMatrices-1:0] valid_d;
  table_t [NumMatrices-1:0] busy_d;

  assign loop_hit = prod_add_o ? prod_hit : cand_hit;

  for (genvar m = 0; m < NumMatrices; m++) begin : gen_update
    logic   prod_here;
    logic   merge_here;
    logic   wb_here;
    lanes_t direct_set;
    lanes_t loop_set;
    lanes_t src_clear;
    lanes_t wb_clear;

    assign prod_here = prod_matrix_i == matrix_e'(m);
    assign merge_here = merge_o && merge_matrix_o == matrix_e'(m);
    assign wb_here = wb_valid_i && wb_matrix_i == matrix_e'(m);
    assign direct_set = (prod_direct_o && prod_here) ? lanes_t'(1) << prod_lane_o : '0;
    assign loop_set   = (prod_add_o && prod_here) ? lanes_t'(1) << prod_lane_o
                      : merge_here ? lanes_t'(1) << merge_dest_o : '0;
    assign src_clear = merge_here ? lanes_t'(1) << merge_src_o : '0;
    assign wb_clear = wb_here ? lanes_t'(1) << wb_lane_i : '0;

    for (genvar s = 0; s < Slots; s++) begin : gen_slot
      assign valid_d[m][s] = {Lanes{!open_hit[s]}}
                           & ((valid_q[m][s] & ~({Lanes{cand_hit[s]}} & src_clear))
                              | ({Lanes{prod_hit[s]}} & direct_set));
      assign busy_d[m][s]  = {Lanes{!open_hit[s]}}
                           & ((busy_q[m][s] & ~({Lanes{wb_hit[s]}} & wb_clear))
                              | ({Lanes{loop_hit[s]}} & loop_set));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      busy_q  <= '0;
    end else begin
      valid_q <= valid_d;
      busy_q  <= busy_d;
    end
  end

  // SETTLED SLOTS
  for (genvar s = 0; s < Slots; s++) begin : gen_settled
    logic [NumMatrices-1:0] matrix_settled;
    for (genvar m = 0; m < NumMatrices; m++) begin : gen_matrix
      assign matrix_settled[m] = !two_or_more(valid_q[m][s]) && (busy_q[m][s] == '0);
    end
    assign settled_o[s] = &matrix_settled;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_product_always_placed;
    @(posedge clk_i) disable iff (!rst_ni) prod_valid_i |-> prod_add_o || prod_direct_o;
  endproperty
  assert property (p_product_always_placed);

  property p_one_adder_op;
    @(posedge clk_i) disable iff (!rst_ni) !(prod_add_o && merge_o);
  endproperty
  assert property (p_one_adder_op);

  property p_merge_distinct_lanes;
    @(posedge clk_i) disable iff (!rst_ni) merge_o |-> merge_dest_o != merge_src_o;
  endproperty
  assert property (p_merge_distinct_lanes);

  property p_merge_not_product_row;
    @(posedge clk_i) disable iff (!rst_ni)
      merge_o && prod_direct_o |-> !(merge_slot_o == prod_slot_i && merge_matrix_o == prod_matrix_i);
  endproperty
  assert property (p_merge_not_product_row);

  property p_wb_lane_busy;
    @(posedge clk_i) disable iff (!rst_ni) wb_valid_i |-> busy_q[wb_matrix_i][wb_slot_i][wb_lane_i];
  endproperty
  assert property (p_wb_lane_busy);

  property p_release_settled;
    @(posedge clk_i) disable iff (!rst_ni) release_go_o |-> settled_o[head_slot_i];
  endproperty
  assert property (p_release_settled);

  property p_busy_within_valid;
    @(posedge clk_i) disable iff (!rst_ni) (busy_q & ~valid_q) == '0;
  endproperty
  assert property (p_busy_within_valid);

  property p_no_open_in_loop;
    @(posedge clk_i) disable iff (!rst_ni)
      open_i |-> !(busy_q[MatA][open_slot_i] != '0 || busy_q[MatB][open_slot_i] != '0
                   || busy_q[MatC][open_slot_i] != '0);
  endproperty
  assert property (p_no_open_in_loop);

  initial begin
    assert (Lanes >= 4 && (Lanes & (Lanes - 1)) == 0)
    else $fatal(1, "ksv_acc_lanes needs a power-of-two lane count of at least the loop latency");
    assert (Slots >= Lanes)
    else $fatal(1, "ksv_acc_lanes needs at least as many slots as lanes");
  end
`endif

endmodule
