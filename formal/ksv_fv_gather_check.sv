// Gather tag checker: every tag is read once, returns once and is consumed once, within a bound.
module ksv_fv_gather_check #(
  parameter  int unsigned NumTags    = 256,
  parameter  bit          Cache      = 1'b1,
  parameter  int unsigned Bound      = 2 * NumTags,
  localparam int unsigned TagIdxBits = $clog2(NumTags),
  localparam int unsigned AgeBits    = $clog2(Bound + 2)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                  alloc_i,
  input logic [TagIdxBits-1:0] alloc_tag_i,
  input logic                  alloc_waiter_i,
  input logic [TagIdxBits-1:0] alloc_primary_i,
  input logic                  count_i,        // a lookup claims a pending primary
  input logic [TagIdxBits-1:0] count_tag_i,

  input logic         ar_fire_i,
  input logic [7:0]   ar_id_i,
  input logic         r_valid_i,
  input logic [7:0]   r_id_i,

  input logic [1:0]                 done_i,
  input logic [1:0][TagIdxBits-1:0] done_tag_i,
  input logic [1:0]                 done_waiter_i,
  input logic [1:0][TagIdxBits-1:0] done_primary_i,

  input logic [NumTags-1:0] path_i,       // 1 for a tag of the ksv_mont path
  input logic [1:0]         credit_ok_i,  // the path may dispatch in this cycle
  input logic               idle_i
);

  typedef logic [TagIdxBits-1:0] tag_idx_t;

  logic     [TagIdxBits-1:0] ar_tag;
  logic     [TagIdxBits-1:0] r_tag;

  assign ar_tag = ar_id_i[TagIdxBits-1:0];
  assign r_tag  = r_id_i[TagIdxBits-1:0];

  // SHADOW STATE
  logic     [   NumTags-1:0] owned_q;      // allocated, not yet dispatched or discarded
  logic     [   NumTags-1:0] waiter_q;     // allocated as a waiter on a pending primary
  logic     [   NumTags-1:0] read_q;       // read issued for this allocation
  logic     [   NumTags-1:0] in_flight_q;  // read issued, not yet returned
  logic     [   NumTags-1:0] returned_q;   // own read returned, own entry not yet done
  logic     [   NumTags-1:0] data_q;       // read returned for this allocation
  tag_idx_t                  primary_q  [NumTags];
  logic     [TagIdxBits:0]   links_q    [NumTags];  // waiters claimed and not yet done
  logic     [   AgeBits-1:0] age_q      [NumTags];  // credited cycles since the return

  function automatic logic is_done(logic [1:0] done, logic [1:0][TagIdxBits-1:0] tag, int t);
    return (done[0] && tag[0] == TagIdxBits'(t)) || (done[1] && tag[1] == TagIdxBits'(t));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q     <= '0;
      waiter_q    <= '0;
      read_q      <= '0;
      in_flight_q <= '0;
      returned_q  <= '0;
      data_q      <= '0;
      for (int t = 0; t < NumTags; t++) begin
        primary_q[t] <= '0;
        links_q[t]   <= '0;
        age_q[t]     <= '0;
      end
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        logic alloc_here;
        logic done_here;
        logic [TagIdxBits:0] links;

        alloc_here = alloc_i && alloc_tag_i == TagIdxBits'(t);
        done_here  = is_done(done_i, done_tag_i, t);

        if (alloc_here) begin
          owned_q[t]   <= 1'b1;
          waiter_q[t]  <= alloc_waiter_i;
          primary_q[t] <= alloc_primary_i;
          read_q[t]    <= 1'b0;
          data_q[t]    <= 1'b0;
        end else if (done_here) begin
          owned_q[t] <= 1'b0;
        end

        if (ar_fire_i && ar_tag == TagIdxBits'(t)) begin
          read_q[t]      <= 1'b1;
          in_flight_q[t] <= 1'b1;
        end else if (r_valid_i && r_tag == TagIdxBits'(t)) begin
          in_flight_q[t] <= 1'b0;
        end

        if (r_valid_i && r_tag == TagIdxBits'(t)) begin
          returned_q[t] <= 1'b1;
          data_q[t]     <= 1'b1;
        end else if (done_here) begin
          returned_q[t] <= 1'b0;
        end

        links = links_q[t];
        if (count_i && count_tag_i == TagIdxBits'(t)) begin
          links = links + 1'b1;
        end
        for (int d = 0; d < 2; d++) begin
          if (done_i[d] && done_waiter_i[d] && done_primary_i[d] == TagIdxBits'(t)) begin
            links = links - 1'b1;
          end
        end
        links_q[t] <= links;

        if (done_here || !returned_q[t]) begin
          age_q[t] <= '0;
        end else if (credit_ok_i[path_i[t]] && age_q[t] != '1) begin
          age_q[t] <= age_q[t] + 1'b1;
        end
      end
    end
  end

  // CHECKS
  // Each check is written twice: as an immediate assertion for the Yosys
  // front end, and as a concurrent property for Verilator.
  logic [NumTags-1:0] age_ok;
  logic               link_held;

  assign link_held = !waiter_q[alloc_primary_i] &&
                     (links_q[alloc_primary_i] != '0 || (count_i && count_tag_i == alloc_primary_i));

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      age_ok[t] = age_q[t] <= AgeBits'(Bound);
    end
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      // allocation only of a free tag
      assert (!alloc_i || (!owned_q[alloc_tag_i] && links_q[alloc_tag_i] == '0));
      // a waiter links to a primary that its lookup claimed
      assert (!count_i || (!waiter_q[count_tag_i] && (owned_q[count_tag_i] || links_q[count_tag_i] != '0)));
      assert (!(alloc_i && alloc_waiter_i) || link_held);
      // one read per allocation, never for a waiter
      assert (!ar_fire_i || 32'(ar_id_i) < NumTags);
      assert (!ar_fire_i || (owned_q[ar_tag] && !waiter_q[ar_tag] && !read_q[ar_tag]));
      // own entry consumed once, after its own return
      for (int d = 0; d < 2; d++) begin
        assert (!(done_i[d] && !done_waiter_i[d]) ||
                (owned_q[done_tag_i[d]] && !waiter_q[done_tag_i[d]] && returned_q[done_tag_i[d]]));
        assert (!(done_i[d] && done_waiter_i[d]) ||
                (owned_q[done_tag_i[d]] && waiter_q[done_tag_i[d]] &&
                 primary_q[done_tag_i[d]] == done_primary_i[d] && data_q[done_primary_i[d]]));
      end
      assert (!(&done_i) || done_tag_i[0] != done_tag_i[1]);
      assert ((in_flight_q & ~owned_q) == '0);
      assert (!idle_i || (owned_q == '0 && in_flight_q == '0));
      // a returned tag is consumed within the bound
      assert (&age_ok);
    end
  end
`else
  property p_alloc_free;
    @(posedge clk_i) disable iff (!rst_ni)
      alloc_i |-> !owned_q[alloc_tag_i] && links_q[alloc_tag_i] == '0;
  endproperty
  assert property (p_alloc_free);

  property p_claim_primary;
    @(posedge clk_i) disable iff (!rst_ni)
      count_i |-> !waiter_q[count_tag_i] && (owned_q[count_tag_i] || links_q[count_tag_i] != '0);
  endproperty
  assert property (p_claim_primary);

  property p_link_to_claimed;
    @(posedge clk_i) disable iff (!rst_ni) alloc_i && alloc_waiter_i |-> link_held;
  endproperty
  assert property (p_link_to_claimed);

  property p_read_in_range;
    @(posedge clk_i) disable iff (!rst_ni) ar_fire_i |-> 32'(ar_id_i) < NumTags;
  endproperty
  assert property (p_read_in_range);

  property p_read_once;
    @(posedge clk_i) disable iff (!rst_ni)
      ar_fire_i |-> owned_q[ar_tag] && !waiter_q[ar_tag] && !read_q[ar_tag];
  endproperty
  assert property (p_read_once);

  for (genvar d = 0; d < 2; d++) begin : gen_path
    property p_consumed_once;
      @(posedge clk_i) disable iff (!rst_ni)
        done_i[d] && !done_waiter_i[d] |->
          owned_q[done_tag_i[d]] && !waiter_q[done_tag_i[d]] && returned_q[done_tag_i[d]];
    endproperty
    assert property (p_consumed_once);

    property p_waiter_consumed_once;
      @(posedge clk_i) disable iff (!rst_ni)
        done_i[d] && done_waiter_i[d] |->
          owned_q[done_tag_i[d]] && waiter_q[done_tag_i[d]] &&
          primary_q[done_tag_i[d]] == done_primary_i[d] && data_q[done_primary_i[d]];
    endproperty
    assert property (p_waiter_consumed_once);
  end

  property p_done_distinct;
    @(posedge clk_i) disable iff (!rst_ni) &done_i |-> done_tag_i[0] != done_tag_i[1];
  endproperty
  assert property (p_done_distinct);

  property p_in_flight_owned;
    @(posedge clk_i) disable iff (!rst_ni) (in_flight_q & ~owned_q) == '0;
  endproperty
  assert property (p_in_flight_owned);

  property p_idle_owns_nothing;
    @(posedge clk_i) disable iff (!rst_ni) idle_i |-> owned_q == '0 && in_flight_q == '0;
  endproperty
  assert property (p_idle_owns_nothing);

  property p_return_consumed_in_bound;
    @(posedge clk_i) disable iff (!rst_ni) &age_ok;
  endproperty
  assert property (p_return_consumed_in_bound);
`endif

endmodule
