// Gather fill buffer: table fill results, tags waiting on them and their wake-up.
module ksv_gather_fill
  import ksv_pkg::*;
#(
    parameter  int unsigned NumTags    = 256,
    parameter  int unsigned ElemWidth  = ElemBits,
    localparam int unsigned TagIdxBits = $clog2(NumTags)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic job_start_i,

    // Results from ksv_coef
    // verilator lint_off UNUSEDSIGNAL
    // Value bits above ElemWidth are zero in a reduced build.
    input ksv_fill_result_t fill_result_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic             fill_result_valid_i,

    // Return of a pending tag whose witness read succeeded
    input  logic                       ret_i,
    input  logic      [TagIdxBits-1:0] ret_tag_i,
    input  fill_idx_t                  ret_fill_i,
    input  logic                       ret_gen_i,
    output logic                       ret_ready_o,

    // Fill of every tag
    input fill_idx_t [NumTags-1:0] tag_fill_i,
    input logic      [NumTags-1:0] tag_gen_i,

    // Woken tags, to the ksv_mont dispatcher
    output logic                  woken_valid_o,
    output logic [TagIdxBits-1:0] woken_tag_o,
    input  logic                  woken_pop_i,

    // Buffer contents
    output logic [NumCoefFills-1:0]                buf_valid_o,
    output logic [NumCoefFills-1:0]                buf_gen_o,
    output logic [NumCoefFills-1:0]                buf_failed_o,
    output logic [NumCoefFills-1:0][ElemWidth-1:0] buf_value_o,

    output logic idle_o
);

  // ARRIVAL REGISTER
  typedef struct packed {
    fill_idx_t            fill;
    logic                 gen;
    logic                 failed;
    logic [ElemWidth-1:0] value;
  } arrival_t;

  logic     arrive_q;
  arrival_t arrival_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q <= 1'b0;
    end else begin
      arrive_q <= fill_result_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_result_valid_i) begin
      arrival_q <= '{
          fill: fill_result_i.fill,
          gen: fill_result_i.gen,
          failed: fill_result_i.failed,
          value: fill_result_i.value[ElemWidth-1:0]
      };
    end
  end

  // BUFFER
  logic [NumCoefFills-1:0]                buf_valid_q;
  logic [NumCoefFills-1:0]                buf_gen_q;
  logic [NumCoefFills-1:0]                buf_failed_q;
  logic [NumCoefFills-1:0][ElemWidth-1:0] buf_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q  <= '0;
      buf_gen_q    <= '0;
      buf_failed_q <= '0;
    end else if (job_start_i) begin
      buf_valid_q <= '0;
    end else if (arrive_q) begin
      buf_valid_q[arrival_q.fill]  <= 1'b1;
      buf_gen_q[arrival_q.fill]    <= arrival_q.gen;
      buf_failed_q[arrival_q.fill] <= arrival_q.failed;
    end
  end

  // The value is only read while its valid bit is set
  always_ff @(posedge clk_i) begin
    if (arrive_q) begin
      buf_value_q[arrival_q.fill] <= arrival_q.value;
    end
  end

  assign buf_valid_o  = buf_valid_q;
  assign buf_gen_o    = buf_gen_q;
  assign buf_failed_o = buf_failed_q;
  assign buf_value_o  = buf_value_q;

  // RETURN CHECK
  // The return reads the buffer and links its tag in the same cycle. The
  // arrival being written in that cycle is not in the buffer yet, so it is
  // compared here, or the tag would wait on a fill that has already come.
  logic buffered;
  logic arriving;

  assign buffered = buf_valid_q[ret_fill_i] && (buf_gen_q[ret_fill_i] == ret_gen_i);
  assign arriving = arrive_q && (arrival_q.fill == ret_fill_i) && (arrival_q.gen == ret_gen_i);
  assign ret_ready_o = buffered || arriving;

  // WAITING AND WOKEN TAGS
  logic [   NumTags-1:0] wait_q;
  logic [   NumTags-1:0] woken_q;
  logic [   NumTags-1:0] match;
  logic                  head_valid_q;
  logic [TagIdxBits-1:0] head_q;
  logic                  load_head;
  logic [   NumTags-1:0] after_q;  // tags past the last pick, searched first
  logic [   NumTags-1:0] woken_after;
  logic                  after_found;
  logic [   NumTags-1:0] after_onehot;
  logic [   NumTags-1:0] after_above;
  logic [TagIdxBits-1:0] after_tag;
  logic                  first_found;
  logic [   NumTags-1:0] first_onehot;
  logic [   NumTags-1:0] first_above;
  logic [TagIdxBits-1:0] first_tag;
  logic                  next_found;
  logic [   NumTags-1:0] next_onehot;
  logic [   NumTags-1:0] next_above;
  logic [TagIdxBits-1:0] next_tag;

  always_comb begin
    for (int i = 0; i < NumTags; i++) begin
      match[i] = arrive_q && wait_q[i] && (tag_fill_i[i] == arrival_q.fill) &&
                 (tag_gen_i[i] == arrival_q.gen);
    end
  end

  // Woken tags are picked round robin, so a tag is taken within NumTags
  // picks however often lower tags are woken
  assign woken_after = woken_q & after_q;

  ksv_pick_first #(
      .Width(NumTags)
  ) u_pick_after (
      .req_i   (woken_after),
      .found_o (after_found),
      .onehot_o(after_onehot),
      .above_o (after_above),
      .index_o (after_tag)
  );

  ksv_pick_first #(
      .Width(NumTags)
  ) u_pick_first (
      .req_i   (woken_q),
      .found_o (first_found),
      .onehot_o(first_onehot),
      .above_o (first_above),
      .index_o (first_tag)
  );

  assign next_found  = first_found;
  assign next_tag    = after_found ? after_tag : first_tag;
  assign next_onehot = after_found ? after_onehot : first_onehot;
  assign next_above  = after_found ? after_above : first_above;

  assign load_head  = !head_valid_q || woken_pop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      woken_q      <= '0;
      head_valid_q <= 1'b0;
      head_q       <= '0;
      after_q      <= '1;
    end else begin
      wait_q  <= wait_q & ~match;
      woken_q <= (woken_q | match) & ~(load_head ? next_onehot : '0);
      if (load_head) begin
        head_valid_q <= next_found;
        head_q       <= next_tag;
        if (next_found) begin
          after_q <= next_above;
        end
      end
      if (ret_i && !ret_ready_o) begin
        wait_q[ret_tag_i] <= 1'b1;
      end
    end
  end

  assign woken_valid_o = head_valid_q;
  assign woken_tag_o   = head_q;
  assign idle_o        = !arrive_q && (wait_q == '0) && (woken_q == '0) && !head_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_link_once;
    @(posedge clk_i) disable iff (!rst_ni)
      ret_i |-> !wait_q[ret_tag_i] && !woken_q[ret_tag_i] &&
                !(head_valid_q && head_q == ret_tag_i);
  endproperty
  assert property (p_link_once);

  // A waiting tag is matched only by its own number and generation, so an
  // arrival for its number always carries its generation.
  property p_wait_own_fill;
    @(posedge clk_i) disable iff (!rst_ni) arrive_q |-> ((wait_q & ~match) & fill_vector(
        arrival_q.fill
    )) == '0;
  endproperty
  assert property (p_wait_own_fill);

  property p_wake_once;
    @(posedge clk_i) disable iff (!rst_ni) (match & woken_q) == '0 && (wait_q & woken_q) == '0;
  endproperty
  assert property (p_wake_once);

  property p_head_not_woken;
    @(posedge clk_i) disable iff (!rst_ni) head_valid_q |-> !woken_q[head_q] && !wait_q[head_q];
  endproperty
  assert property (p_head_not_woken);

  property p_pop_head;
    @(posedge clk_i) disable iff (!rst_ni) woken_pop_i |-> head_valid_q;
  endproperty
  assert property (p_pop_head);

  property p_result_new_generation;
    @(posedge clk_i) disable iff (!rst_ni)
      arrive_q |-> !(buf_valid_q[arrival_q.fill] && buf_gen_q[arrival_q.fill] == arrival_q.gen);
  endproperty
  assert property (p_result_new_generation);

  property p_start_quiet;
    @(posedge clk_i) disable iff (!rst_ni) job_start_i |-> idle_o && !fill_result_valid_i;
  endproperty
  assert property (p_start_quiet);

  function automatic logic [NumTags-1:0] fill_vector(fill_idx_t fill);
    logic [NumTags-1:0] vector;
    for (int i = 0; i < NumTags; i++) begin
      vector[i] = (tag_fill_i[i] == fill);
    end
    return vector;
  endfunction
`endif

endmodule
