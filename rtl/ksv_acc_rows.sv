// Open-row ring of the accumulator: per-slot counts, completion and in-order release.
module ksv_acc_rows
  import ksv_pkg::*;
#(
    parameter  int unsigned Slots       = 128,
    parameter  int unsigned PendingBits = 12,
    localparam int unsigned SlotBits    = $clog2(Slots),
    localparam int unsigned OccBits     = $clog2(Slots + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic job_start_i,
    input row_t num_rows_i,
    input row_t kill_row_i,
    input logic abort_i,
    input row_t released_i,   // first row not yet taken by ksv_out

    input  ksv_row_open_t row_open_i,
    input  logic          row_open_valid_i,
    output logic          row_open_ready_o,

    input ksv_count_t count_i,
    input logic       count_valid_i,

    input logic                   issue_i,
    input logic    [SlotBits-1:0] issue_slot_i,
    input matrix_e                issue_matrix_i,
    input logic    [   Slots-1:0] settled_i,

    input  logic                out_space_i,
    output logic                release_req_o,
    input  logic                release_go_i,
    output logic [SlotBits-1:0] head_slot_o,
    output row_t                head_o,

    output logic                    open_o,
    output logic     [SlotBits-1:0] open_slot_o,
    output logic     [   Slots-1:0] live_o,
    output logic                    active_o,
    output logic                    ring_idle_o,
    output logic                    aborted_o,
    output ksv_err_t                err_o
);

  localparam logic signed [PendingBits-1:0] PendingMax = {1'b0, {(PendingBits - 1) {1'b1}}};

  // RING POINTERS
  row_t                    head_q;
  row_t                    opened_q;
  logic     [ OccBits-1:0] occupancy_q;
  logic     [   Slots-1:0] live_q;
  logic     [   Slots-1:0] complete_q;
  logic     [   Slots-1:0] complete_d;
  logic                    aborted_q;
  logic                    stopped_q;
  ksv_err_t                err_q;
  logic     [SlotBits-1:0] count_slot;
  logic                    head_below_limit;
  logic                    open_killed;

  // An open at or above kill_row is taken and dropped, even with the ring
  // full. After an abort or an error at the head row nothing more is
  // released, so a held open would otherwise wait for a slot forever.
  assign head_slot_o      = head_q[SlotBits-1:0];
  assign count_slot       = count_i.row[SlotBits-1:0];
  assign open_killed      = (row_open_i.row >= kill_row_i);
  assign row_open_ready_o = (occupancy_q != OccBits'(Slots)) || open_killed;
  assign open_o           = row_open_valid_i && row_open_ready_o && !open_killed;
  assign open_slot_o      = row_open_i.row[SlotBits-1:0];
  assign head_below_limit = (head_q < num_rows_i) && (head_q < kill_row_i);
  assign active_o         = head_below_limit && !aborted_q && !stopped_q;

  // Once the head reaches the limit the job releases nothing more. The flag
  // holds that through the cycle before the next job start, in which the job
  // registers already show the next job.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else if (job_start_i) begin
      stopped_q <= 1'b0;
    end else if (!head_below_limit || aborted_q) begin
      stopped_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      opened_q    <= '0;
      occupancy_q <= '0;
      live_q      <= '0;
    end else if (job_start_i) begin
      head_q      <= '0;
      opened_q    <= '0;
      occupancy_q <= '0;
      live_q      <= '0;
    end else begin
      if (release_go_i) begin
        head_q <= head_q + 1'b1;
      end
      if (open_o) begin
        opened_q <= opened_q + 1'b1;
      end
      occupancy_q <= occupancy_q + OccBits'(open_o) - OccBits'(release_go_i);
      for (int s = 0; s < Slots; s++) begin
        if (open_o && open_slot_o == SlotBits'(s)) begin
          live_q[s] <= 1'b1;
        end else if (release_go_i && head_slot_o == SlotBits'(s)) begin
          live_q[s] <= 1'b0;
        end
      end
    end
  end

  // One increment or decrement per counter, written as toggles. Bit i flips
  // when every bit below it is one (up) or zero (down), which costs three
  // gates a bit instead of an incrementer and a decrementer per slot.
  function automatic logic signed [PendingBits-1:0] step(logic signed [PendingBits-1:0] value,
                                                         logic down);
    logic signed [PendingBits-1:0] next;
    logic                          carry;
    carry = 1'b1;
    for (int b = 0; b < PendingBits; b++) begin
      next[b] = value[b] ^ carry;
      carry   = carry & (value[b] ^ down);
    end
    return next;
  endfunction

  // PENDING COUNTS AND CLOSED FLAGS
  // Kept in flops, one array per matrix, because any slot can see a count,
  // a product and an open in the same cycle.
  logic [Slots-1:0] matrix_done[NumMatrices];

  for (genvar m = 0; m < NumMatrices; m++) begin : gen_matrix
    logic signed [PendingBits-1:0] pending_q  [Slots];
    logic        [      Slots-1:0] closed_q;
    logic                          count_here;
    logic                          issue_here;
    logic        [      Slots-1:0] count_hit;
    logic        [      Slots-1:0] issue_hit;

    assign count_here = count_valid_i && (count_i.matrix == matrix_e'(m));
    assign issue_here = issue_i && (issue_matrix_i == matrix_e'(m));

    always_comb begin
      for (int s = 0; s < Slots; s++) begin
        count_hit[s] = count_here && (count_slot == SlotBits'(s));
        issue_hit[s] = issue_here && (issue_slot_i == SlotBits'(s));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int s = 0; s < Slots; s++) begin
          pending_q[s] <= '0;
        end
        closed_q <= '0;
      end else begin
        for (int s = 0; s < Slots; s++) begin
          if (open_o && open_slot_o == SlotBits'(s)) begin
            pending_q[s] <= '0;
            closed_q[s]  <= row_open_i.empty[m];
          end else begin
            if (count_hit[s] != issue_hit[s]) begin
              pending_q[s] <= step(pending_q[s], issue_hit[s]);
            end
            if (count_hit[s] && count_i.last) begin
              closed_q[s] <= 1'b1;
            end
          end
        end
      end
    end

    for (genvar s = 0; s < Slots; s++) begin : gen_slot
      assign matrix_done[m][s] = closed_q[s] && (pending_q[s] == '0);
    end

    // ASSERTIONS
`ifndef SYNTHESIS
    property p_pending_never_negative;
      @(posedge clk_i) disable iff (!rst_ni)
        issue_here && !(count_here && count_slot == issue_slot_i) |-> pending_q[issue_slot_i] > 0;
    endproperty
    assert property (p_pending_never_negative);

    property p_pending_no_wrap;
      @(posedge clk_i) disable iff (!rst_ni)
        count_here && !(issue_here && count_slot == issue_slot_i) |->
          pending_q[count_slot] != PendingMax;
    endproperty
    assert property (p_pending_no_wrap);

    property p_no_count_after_close;
      @(posedge clk_i) disable iff (!rst_ni) count_here |-> !closed_q[count_slot];
    endproperty
    assert property (p_no_count_after_close);
`endif
  end

  // COMPLETION
  // A slot that is released or cleared in this cycle must not look complete
  // in the next one, because its stale bit could release a reopened row.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      complete_d[s] = live_q[s] && settled_i[s]
                    && matrix_done[MatA][s] && matrix_done[MatB][s] && matrix_done[MatC][s]
                    && !(release_go_i && head_slot_o == SlotBits'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q <= '0;
    end else if (job_start_i) begin
      complete_q <= '0;
    end else begin
      complete_q <= complete_d;
    end
  end

  // RELEASE
  assign release_req_o = complete_q[head_slot_o] && active_o && out_space_i && !abort_i;
  assign head_o        = head_q;
  assign live_o        = live_q;
  assign ring_idle_o   = (occupancy_q == '0) || !active_o;

  // ABORT
  // The report names the first row that ksv_out has not taken. Rows between
  // it and the head are dropped from the output buffer in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
      err_q     <= '0;
    end else begin
      err_q.valid <= 1'b0;
      if (job_start_i) begin
        aborted_q <= 1'b0;
      end else if (abort_i && !aborted_q) begin
        aborted_q   <= 1'b1;
        err_q.valid <= 1'b1;
        err_q.row   <= released_i;
        err_q.code  <= StatusAbort;
      end
    end
  end

  assign aborted_o = aborted_q;
  assign err_o     = err_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_open_in_order;
    @(posedge clk_i) disable iff (!rst_ni) open_o |-> row_open_i.row == opened_q;
  endproperty
  assert property (p_open_in_order);

  property p_open_in_job;
    @(posedge clk_i) disable iff (!rst_ni) open_o |-> row_open_i.row < num_rows_i;
  endproperty
  assert property (p_open_in_job);

  property p_open_free_slot;
    @(posedge clk_i) disable iff (!rst_ni) open_o |-> !live_q[open_slot_o];
  endproperty
  assert property (p_open_free_slot);

  property p_ring_bound;
    @(posedge clk_i) disable iff (!rst_ni)
      occupancy_q <= OccBits'(Slots) && row_t'(opened_q - head_q) == row_t'(occupancy_q);
  endproperty
  assert property (p_ring_bound);

  property p_count_in_ring;
    @(posedge clk_i) disable iff (!rst_ni)
      count_valid_i |-> row_t'(count_i.row - head_q) < row_t'(occupancy_q) && live_q[count_slot];
  endproperty
  assert property (p_count_in_ring);

  property p_release_in_ring;
    @(posedge clk_i) disable iff (!rst_ni)
      release_go_i |-> release_req_o && live_q[head_slot_o] && occupancy_q != '0;
  endproperty
  assert property (p_release_in_ring);

  property p_release_below_limit;
    @(posedge clk_i) disable iff (!rst_ni)
      release_go_i |-> head_q < num_rows_i && head_q < kill_row_i && !aborted_q && !stopped_q;
  endproperty
  assert property (p_release_below_limit);

  property p_issue_live;
    @(posedge clk_i) disable iff (!rst_ni) issue_i |-> live_q[issue_slot_i];
  endproperty
  assert property (p_issue_live);

  initial begin
    assert (Slots >= 2 && (Slots & (Slots - 1)) == 0)
    else $fatal(1, "ksv_acc_rows needs a power-of-two ring of at least two slots");
  end
`endif

endmodule
