// Entry emitter: one entry per cycle, rows in order, A then B then C within a row.
module ksv_struct_emit
  import ksv_pkg::*;
  import ksv_struct_pkg::*;
#(
    parameter  int unsigned BeatBits    = AxiDataBits,
    parameter  type         land_beat_t = port_beat_t,
    localparam int unsigned LaneBits    = lane_bits(BeatBits)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic flush_i,
    input row_t rows_i,

    input  row_desc_t desc_i,
    input  logic      desc_valid_i,
    output logic      desc_ready_o,
    input  logic      queue_empty_i,  // nothing queued or in flight
    input  row_t      opened_i,       // rows opened so far

    input logic                                 lane_valid_i,
    input logic [NumMatrices-1:0][LaneBits-1:0] lane_i,

    input  land_beat_t [NumMatrices-1:0] beat_i,
    input  logic       [NumMatrices-1:0] beat_valid_i,
    output logic       [NumMatrices-1:0] beat_pop_o,

    output ksv_entry_t entry_o,
    output logic       entry_valid_o,
    input  logic       entry_ready_i,
    output ksv_count_t count_o,
    output logic       count_valid_o,

    output ksv_err_t err_o,
    output logic     done_o,
    output logic     entries_done_o,  // no row below the kill row is left to emit
    output logic     busy_o
);

  localparam int unsigned HalfBits = WordBits / 2;

  typedef logic [HalfBits-1:0] half_t;
  typedef logic [LaneBits-1:0] lane_t;

  // ACTIVE ROW
  logic                         act_valid_q;
  row_t                         act_row_q;
  matrix_e                      act_mat_q;
  half_t                        rem_low_q;
  half_t                        rem_high_q;
  word_t      [NumMatrices-1:0] len_q;
  logic       [NumMatrices-1:0] empty_q;
  lane_t      [NumMatrices-1:0] lane_q;
  logic                         halt_q;

  // CURRENT ENTRY
  land_beat_t                   cur_beat;
  logic                         cur_valid;
  logic                         cur_bad;
  word_t                        cur_word;
  logic                         killed;
  logic                         want;
  logic                         fire;
  logic                         bad_now;
  logic                         is_last;
  logic                         slice_ready;

  assign cur_beat  = beat_i[act_mat_q];
  assign cur_valid = beat_valid_i[act_mat_q];
  assign cur_bad   = cur_beat.resp[1];
  assign cur_word  = cur_beat.data[lane_q[act_mat_q]*WordBits+:WordBits];
  assign killed    = (act_row_q >= rows_i);
  assign want      = act_valid_q && !halt_q && !killed && cur_valid;
  assign fire      = want && !cur_bad && slice_ready;
  assign bad_now   = want && cur_bad;
  assign is_last   = (rem_high_q == '0) && (rem_low_q == half_t'(1));

  always_comb begin
    for (int m = 0; m < NumMatrices; m++) begin
      beat_pop_o[m] = fire && (act_mat_q == matrix_e'(m)) && (lane_q[m] == '1);
    end
  end

  // NEXT MATRIX OR ROW
  logic    has_b;
  logic    has_c;
  logic    has_next;
  matrix_e next_mat;
  matrix_e desc_mat;
  logic    load;

  assign has_b = (act_mat_q == MatA) && !empty_q[MatB];
  assign has_c = (act_mat_q != MatC) && !empty_q[MatC];
  assign has_next = has_b || has_c;
  assign next_mat = has_b ? MatB : MatC;
  assign desc_mat = !desc_i.empty[MatA] ? MatA : (!desc_i.empty[MatB] ? MatB : MatC);
  // A queued row may be ahead of its open, and waits for it
  logic desc_opened;
  logic desc_killed;

  assign desc_opened = (desc_i.row < opened_i);
  assign desc_killed = (desc_i.row >= rows_i);
  assign load     = desc_valid_i && desc_opened && !halt_q && !flush_i
                    && (!act_valid_q || (fire && is_last && !has_next));

  assign desc_ready_o = load || flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q <= 1'b0;
      act_row_q   <= '0;
      act_mat_q   <= MatA;
      rem_low_q   <= '0;
      rem_high_q  <= '0;
      len_q       <= '0;
      empty_q     <= '1;
    end else if (clear_i) begin
      act_valid_q <= 1'b0;
      act_row_q   <= '0;
      act_mat_q   <= MatA;
      rem_low_q   <= '0;
      rem_high_q  <= '0;
      len_q       <= '0;
      empty_q     <= '1;
    end else if (load) begin
      act_valid_q <= 1'b1;
      act_row_q   <= desc_i.row;
      act_mat_q   <= desc_mat;
      len_q       <= desc_i.length;
      empty_q     <= desc_i.empty;
      rem_low_q   <= desc_i.length[desc_mat][HalfBits-1:0];
      rem_high_q  <= desc_i.length[desc_mat][WordBits-1:HalfBits];
    end else if (fire) begin
      if (!is_last) begin
        rem_low_q <= rem_low_q - 1'b1;
        if (rem_low_q == '0) begin
          rem_high_q <= rem_high_q - 1'b1;
        end
      end else if (has_next) begin
        act_mat_q  <= next_mat;
        rem_low_q  <= len_q[next_mat][HalfBits-1:0];
        rem_high_q <= len_q[next_mat][WordBits-1:HalfBits];
      end else begin
        act_valid_q <= 1'b0;
      end
    end
  end

  // LANES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
    end else if (clear_i) begin
      lane_q <= '0;
    end else if (lane_valid_i) begin
      lane_q <= lane_i;
    end else if (fire) begin
      lane_q[act_mat_q] <= lane_q[act_mat_q] + 1'b1;
    end
  end

  // ERRORS
  ksv_err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
      err_q  <= '0;
    end else if (clear_i) begin
      halt_q <= 1'b0;
      err_q  <= '0;
    end else begin
      err_q.valid <= bad_now;
      if (bad_now) begin
        halt_q     <= 1'b1;
        err_q.row  <= act_row_q;
        err_q.code <= cur_beat.resp[0] ? StatusStructDecerr : StatusStructSlverr;
      end
    end
  end

  assign err_o = err_q;

  // OUTPUT SLICE
  emit_entry_t slice_in;
  emit_entry_t slice_out;

  assign slice_in.entry.row       = act_row_q;
  assign slice_in.entry.matrix    = act_mat_q;
  assign slice_in.entry.column    = cur_word[ColBits-1:0];
  assign slice_in.entry.coef_word = cur_word[WordBits-1:ColBits];
  assign slice_in.last            = is_last;

  ksv_reg_slice #(
      .T(emit_entry_t)
  ) u_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_i       (slice_in),
      .in_valid_i (fire),
      .in_ready_o (slice_ready),
      .out_o      (slice_out),
      .out_valid_o(entry_valid_o),
      .out_ready_i(entry_ready_i)
  );

  assign entry_o = slice_out.entry;
  assign count_valid_o = entry_valid_o && entry_ready_i;
  assign count_o.row = slice_out.entry.row;
  assign count_o.matrix = slice_out.entry.matrix;
  assign count_o.last = slice_out.last;

  assign done_o = halt_q || (act_valid_q && killed)
                  || (!act_valid_q && (queue_empty_i || (desc_valid_i && desc_killed)));
  assign busy_o = entry_valid_o;

  // KILL POINT
  // Rows reach the queue in order and a killed row is never emitted, so once the
  // active or head row is at or above the kill row no further entry is needed.
  logic entries_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_done_q <= 1'b0;
    end else if (clear_i) begin
      entries_done_q <= 1'b0;
    end else if (halt_q || (act_valid_q && killed) || (!act_valid_q && desc_valid_i && desc_killed)) begin
      entries_done_q <= 1'b1;
    end
  end

  assign entries_done_o = entries_done_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_entry_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      entry_valid_o && !entry_ready_i |=> entry_valid_o && $stable(
        entry_o
    );
  endproperty
  assert property (p_entry_stable);

  property p_active_nonempty;
    @(posedge clk_i) disable iff (!rst_ni)
      act_valid_q |-> !empty_q[act_mat_q] && !((rem_high_q == '0) && (rem_low_q == '0));
  endproperty
  assert property (p_active_nonempty);

  property p_desc_nonempty;
    @(posedge clk_i) disable iff (!rst_ni) desc_valid_i |-> desc_i.empty != '1;
  endproperty
  assert property (p_desc_nonempty);

  row_t    last_row_q;
  matrix_e last_mat_q;
  logic    seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else if (clear_i) begin
      seen_q <= 1'b0;
    end else if (fire) begin
      seen_q     <= 1'b1;
      last_row_q <= act_row_q;
      last_mat_q <= act_mat_q;
    end
  end

  property p_entries_in_order;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
      fire && seen_q |-> (act_row_q > last_row_q)
                         || (act_row_q == last_row_q && act_mat_q >= last_mat_q);
  endproperty
  assert property (p_entries_in_order);

  property p_load_when_idle_or_done;
    @(posedge clk_i) disable iff (!rst_ni) load |-> !act_valid_q || fire;
  endproperty
  assert property (p_load_when_idle_or_done);
`endif

endmodule
