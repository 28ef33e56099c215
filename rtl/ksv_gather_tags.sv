// Gather tag pool with the per-tag state of every read and link.
module ksv_gather_tags
  import ksv_pkg::*;
#(
    parameter int unsigned NumTags    = 256,
    parameter int unsigned LineBits   = 10,
    parameter int unsigned SlotBits   = 1,
    localparam int unsigned TagIdxBits = $clog2(NumTags),
    localparam int unsigned RefBits    = TagIdxBits + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    output logic                       cand_valid_o,
    output logic      [TagIdxBits-1:0] cand_tag_o,
    input  logic                       alloc_i,
    input  logic                       alloc_table_i,
    input  logic      [  SlotBits-1:0] alloc_slot_i,
    input  logic                       alloc_primary_i,
    input  logic      [  LineBits-1:0] alloc_line_i,
    input  logic                       alloc_pending_i,
    input  fill_idx_t                  alloc_fill_i,
    input  logic                       alloc_gen_i,

    // Link counted by the lookup
    input logic                  count_i,
    input logic [TagIdxBits-1:0] count_tag_i,

    // State of the tag of an arriving beat
    input  logic                       beat_valid_i,
    input  logic      [TagIdxBits-1:0] beat_tag_i,
    output logic                       beat_table_o,
    output logic      [  SlotBits-1:0] beat_slot_o,
    output logic                       beat_primary_o,
    output logic      [  LineBits-1:0] beat_line_o,
    output logic                       beat_pending_o,
    output fill_idx_t                  beat_fill_o,
    output logic                       beat_gen_o,

    // Return
    input logic                  ret_i,
    input logic [TagIdxBits-1:0] ret_tag_i,
    input logic                  ret_failed_i,
    input logic                  ret_decerr_i,

    // Dispatched or discarded, one port per dispatcher
    input logic [1:0]                 done_i,
    input logic [1:0][TagIdxBits-1:0] done_tag_i,
    input logic [1:0]                 done_waiter_i,
    input logic [1:0][TagIdxBits-1:0] done_primary_i,

    // Data state of every tag
    output logic [NumTags-1:0] data_valid_o,
    output logic [NumTags-1:0] failed_o,
    output logic [NumTags-1:0] decerr_o,

    // Fill of every tag whose coefficient is pending
    output logic      [NumTags-1:0] pending_o,
    output fill_idx_t [NumTags-1:0] fill_o,
    output logic      [NumTags-1:0] gen_o,

    output logic none_used_o
);

  // STATE
  logic [NumTags-1:0] busy_q;  // reserved, including the candidate
  logic [NumTags-1:0] used_q;  // held by an entry
  logic [NumTags-1:0] own_done_q;
  logic [NumTags-1:0] data_valid_q;
  logic [NumTags-1:0] failed_q;
  logic [NumTags-1:0] decerr_q;
  logic [NumTags-1:0] table_q;
  logic [NumTags-1:0] primary_q;
  logic [NumTags-1:0] pending_q;  // coefficient follows as a fill result
  fill_idx_t [NumTags-1:0] fill_q;
  logic [NumTags-1:0] gen_q;
  logic [SlotBits-1:0] slot_q[NumTags];  // element of the beat
  logic [LineBits-1:0] line_q[NumTags];
  logic [RefBits-1:0] refs_q[NumTags];
  logic [RefBits-1:0] refs_next[NumTags];
  logic cand_valid_q;
  logic [TagIdxBits-1:0] cand_q;

  logic [NumTags-1:0] release_tag;
  logic [NumTags-1:0] free_vec;
  logic free_found;
  logic [NumTags-1:0] free_onehot;
  logic [TagIdxBits-1:0] free_first;
  logic load_cand;

  // CANDIDATE
  // One free tag is reserved ahead so the lookup sees a registered grant.
  assign free_vec = ~busy_q;

  ksv_pick_first #(
      .Width(NumTags)
  ) u_pick_free (
      .req_i   (free_vec),
      .found_o (free_found),
      .onehot_o(free_onehot),
      .index_o (free_first),
      // verilator lint_off PINCONNECTEMPTY
      // The pick always starts at tag 0, so the bits above it are not needed.
      .above_o ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign load_cand    = !cand_valid_q || alloc_i;
  assign cand_valid_o = cand_valid_q;
  assign cand_tag_o   = cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_q       <= '0;
    end else if (load_cand) begin
      cand_valid_q <= free_found;
      cand_q       <= free_first;
    end
  end

  // RELEASE
  // A tag goes back to the pool once its own entry is done and no waiter
  // or counting lookup still names it.
  always_comb begin
    for (int i = 0; i < NumTags; i++) begin
      release_tag[i] = used_q[i] && own_done_q[i] && (refs_q[i] == '0) &&
                       !(count_i && (count_tag_i == TagIdxBits'(i)));
    end
  end

  // WAITER COUNTS
  always_comb begin
    for (int i = 0; i < NumTags; i++) begin
      refs_next[i] = refs_q[i];
      if (count_i && count_tag_i == TagIdxBits'(i)) begin
        refs_next[i] = refs_next[i] + 1'b1;
      end
      for (int d = 0; d < 2; d++) begin
        if (done_i[d] && done_waiter_i[d] && done_primary_i[d] == TagIdxBits'(i)) begin
          refs_next[i] = refs_next[i] - 1'b1;
        end
      end
    end
  end

  // PER-TAG STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      used_q       <= '0;
      own_done_q   <= '0;
      data_valid_q <= '0;
      failed_q     <= '0;
      decerr_q     <= '0;
      table_q      <= '0;
      primary_q    <= '0;
      pending_q    <= '0;
      fill_q       <= '0;
      gen_q        <= '0;
      for (int i = 0; i < NumTags; i++) begin
        slot_q[i] <= '0;
        line_q[i] <= '0;
        refs_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumTags; i++) begin
        refs_q[i] <= refs_next[i];

        if (load_cand && free_onehot[i]) begin
          busy_q[i] <= 1'b1;
        end else if (release_tag[i]) begin
          busy_q[i] <= 1'b0;
        end

        if (alloc_i && cand_q == TagIdxBits'(i)) begin
          used_q[i]       <= 1'b1;
          own_done_q[i]   <= 1'b0;
          data_valid_q[i] <= 1'b0;
          failed_q[i]     <= 1'b0;
          decerr_q[i]     <= 1'b0;
          table_q[i]      <= alloc_table_i;
          slot_q[i]       <= alloc_slot_i;
          primary_q[i]    <= alloc_primary_i;
          line_q[i]       <= alloc_line_i;
          pending_q[i]    <= alloc_pending_i;
          fill_q[i]       <= alloc_fill_i;
          gen_q[i]        <= alloc_gen_i;
        end else begin
          if (release_tag[i]) begin
            used_q[i] <= 1'b0;
          end
          if (ret_i && ret_tag_i == TagIdxBits'(i)) begin
            data_valid_q[i] <= !ret_failed_i;
            failed_q[i]     <= ret_failed_i;
            decerr_q[i]     <= ret_failed_i && ret_decerr_i;
          end
          for (int d = 0; d < 2; d++) begin
            if (done_i[d] && done_tag_i[d] == TagIdxBits'(i)) begin
              own_done_q[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // OUTPUTS
  // The state of a returning tag is read as its beat arrives, a cycle ahead
  // of the return, to keep the per-tag mux off the path into the line flops.
  assign beat_table_o   = table_q[beat_tag_i];
  assign beat_slot_o    = slot_q[beat_tag_i];
  assign beat_primary_o = primary_q[beat_tag_i];
  assign beat_line_o    = line_q[beat_tag_i];
  assign beat_pending_o = pending_q[beat_tag_i];
  assign beat_fill_o    = fill_q[beat_tag_i];
  assign beat_gen_o     = gen_q[beat_tag_i];
  assign pending_o      = pending_q;
  assign fill_o         = fill_q;
  assign gen_o          = gen_q;
  assign data_valid_o   = data_valid_q;
  assign failed_o       = failed_q;
  assign decerr_o       = decerr_q;
  assign none_used_o    = (used_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_alloc_with_candidate;
    @(posedge clk_i) disable iff (!rst_ni) alloc_i |-> cand_valid_q && !used_q[cand_q];
  endproperty
  assert property (p_alloc_with_candidate);

  // The state read for an arriving beat must not change before its return
  property p_beat_state_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i |-> used_q[beat_tag_i] && !(alloc_i && cand_q == beat_tag_i);
  endproperty
  assert property (p_beat_state_stable);

  property p_return_for_used_tag;
    @(posedge clk_i) disable iff (!rst_ni) ret_i |-> used_q[ret_tag_i];
  endproperty
  assert property (p_return_for_used_tag);

  property p_single_return;
    @(posedge clk_i) disable iff (!rst_ni)
      ret_i |-> !data_valid_q[ret_tag_i] && !failed_q[ret_tag_i];
  endproperty
  assert property (p_single_return);

  property p_done_once_small;
    @(posedge clk_i) disable iff (!rst_ni)
      done_i[0] |-> used_q[done_tag_i[0]] && !own_done_q[done_tag_i[0]];
  endproperty
  assert property (p_done_once_small);

  property p_done_once_mont;
    @(posedge clk_i) disable iff (!rst_ni)
      done_i[1] |-> used_q[done_tag_i[1]] && !own_done_q[done_tag_i[1]];
  endproperty
  assert property (p_done_once_mont);

  property p_done_distinct;
    @(posedge clk_i) disable iff (!rst_ni) &done_i |-> done_tag_i[0] != done_tag_i[1];
  endproperty
  assert property (p_done_distinct);

  property p_waiter_done_small;
    @(posedge clk_i) disable iff (!rst_ni)
      done_i[0] && done_waiter_i[0] |->
        used_q[done_primary_i[0]] && primary_q[done_primary_i[0]] &&
        refs_q[done_primary_i[0]] != '0;
  endproperty
  assert property (p_waiter_done_small);

  property p_waiter_done_mont;
    @(posedge clk_i) disable iff (!rst_ni)
      done_i[1] && done_waiter_i[1] |->
        used_q[done_primary_i[1]] && primary_q[done_primary_i[1]] &&
        refs_q[done_primary_i[1]] != '0;
  endproperty
  assert property (p_waiter_done_mont);

  property p_count_on_primary;
    @(posedge clk_i) disable iff (!rst_ni)
      count_i |-> used_q[count_tag_i] && primary_q[count_tag_i] &&
                  refs_q[count_tag_i] != RefBits'(NumTags);
  endproperty
  assert property (p_count_on_primary);

  property p_used_is_busy;
    @(posedge clk_i) disable iff (!rst_ni) (used_q & ~busy_q) == '0;
  endproperty
  assert property (p_used_is_busy);

  property p_candidate_unused;
    @(posedge clk_i) disable iff (!rst_ni) cand_valid_q |-> busy_q[cand_q] && !used_q[cand_q];
  endproperty
  assert property (p_candidate_unused);
`endif

endmodule
