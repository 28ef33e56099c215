// Row opener: walks the pointer streams, checks them and opens rows in order.
module ksv_struct_open
  import ksv_pkg::*;
  import ksv_struct_pkg::*;
#(
    parameter  int unsigned NumSlots    = 16,
    parameter  int unsigned BeatBits    = AxiDataBits,
    parameter  type         land_beat_t = port_beat_t,
    parameter  int unsigned OpenDepth   = 256,
    localparam int unsigned SlotBits    = $clog2(NumSlots),
    localparam int unsigned LaneBits    = lane_bits(BeatBits)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic enable_i,
    input row_t rows_i,

    input logic [NumMatrices-1:0][LaneBits-1:0] ptr_lane_i,   // lane of pointer 0
    input logic [NumMatrices-1:0][LaneBits-1:0] entry_lane_i, // lane of entry 0

    input  land_beat_t [NumMatrices-1:0] beat_i,
    input  logic       [NumMatrices-1:0] beat_valid_i,
    output logic       [NumMatrices-1:0] beat_pop_o,

    output ksv_row_open_t row_open_o,
    output logic          row_open_valid_o,
    input  logic          row_open_ready_i,

    output row_desc_t desc_o,
    output logic      desc_valid_o,
    input  logic      desc_room_i,
    input  logic      desc_slack_i,

    output logic                    limit_valid_o,
    output logic                    limit_start_o,
    output word_t [NumMatrices-1:0] limit_o,
    output logic  [NumMatrices-1:0] limit_grow_o,
    input  logic  [NumMatrices-1:0] entry_live_i,   // entry stream holds a slot or a reserve
    input  logic  [     SlotBits:0] slot_spare_i,
    output logic  [     SlotBits:0] admit_wait_o,

    output logic                                 lane_valid_o,
    output logic [NumMatrices-1:0][LaneBits-1:0] lane_o,

    output logic    busy_o,
    output logic    slack_o,  // both queues have slack, so more pointers are useful
    output logic    done_o,
    output logic    err_pending_o,
    output row_t    err_row_o,
    output status_e err_code_o,
    input  logic    err_taken_i
);

  localparam int unsigned HalfBits = WordBits / 2;
  localparam int unsigned BusyCycles = 4;

  typedef logic [HalfBits-1:0] half_t;
  typedef logic [LaneBits-1:0] lane_t;

  // TAKE
  logic                      prime_done_q;
  row_t                      next_row_q;
  lane_t   [NumMatrices-1:0] lane_q;
  word_t   [NumMatrices-1:0] cur_q;
  logic                      halt_q;
  logic                      rows_left;
  logic                      take;
  logic                      hold;
  logic                      credit;
  logic                      open_room;
  logic                      t_valid_q;
  logic                      s1_valid_q;
  logic                      s2_valid_q;
  word_t   [NumMatrices-1:0] word;
  logic    [NumMatrices-1:0] bad;
  logic                      any_bad;
  status_e                   bad_code;

  assign rows_left = prime_done_q ? (next_row_q < rows_i) : (rows_i != '0);
  // Rows in T, S1 and S2 are covered by the reserve of both queues
  assign credit = open_room && desc_room_i;
  assign take = enable_i && !halt_q && !hold && rows_left && (&beat_valid_i) && credit;

  always_comb begin
    any_bad  = 1'b0;
    bad_code = StatusStructSlverr;
    for (int m = NumMatrices - 1; m >= 0; m--) begin
      word[m]       = beat_i[m].data[lane_q[m]*WordBits+:WordBits];
      bad[m]        = beat_i[m].resp[1];
      beat_pop_o[m] = take && (lane_q[m] == '1);
      if (bad[m]) begin
        any_bad  = 1'b1;
        bad_code = beat_i[m].resp[0] ? StatusStructDecerr : StatusStructSlverr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prime_done_q <= 1'b0;
      next_row_q   <= '0;
      lane_q       <= '0;
    end else if (clear_i) begin
      prime_done_q <= 1'b0;
      next_row_q   <= '0;
      lane_q       <= ptr_lane_i;
    end else if (take) begin
      prime_done_q <= 1'b1;
      if (prime_done_q) begin
        next_row_q <= next_row_q + 1'b1;
      end
      for (int m = 0; m < NumMatrices; m++) begin
        lane_q[m] <= lane_q[m] + 1'b1;
      end
    end
  end

  // STAGE T: TAKEN POINTERS
  logic                      t_prime_q;
  row_t                      t_row_q;
  word_t   [NumMatrices-1:0] t_new_q;
  word_t   [NumMatrices-1:0] t_old_q;
  logic                      t_bad_q;
  status_e                   t_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q <= 1'b0;
    end else if (clear_i) begin
      t_valid_q <= 1'b0;
    end else if (!hold) begin
      t_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      t_prime_q <= !prime_done_q;
      t_row_q   <= next_row_q;
      t_new_q   <= word;
      t_old_q   <= cur_q;
      t_bad_q   <= any_bad;
      t_code_q  <= bad_code;
      cur_q     <= word;
    end
  end

  // STAGE S1: LOW HALF OF PTR[R+1] - PTR[R]
  logic                      s1_prime_q;
  row_t                      s1_row_q;
  word_t   [NumMatrices-1:0] s1_new_q;
  half_t   [NumMatrices-1:0] s1_old_high_q;
  half_t   [NumMatrices-1:0] s1_diff_low_q;
  logic    [NumMatrices-1:0] s1_borrow_q;
  logic                      s1_bad_q;
  status_e                   s1_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (clear_i) begin
      s1_valid_q <= 1'b0;
    end else if (!hold) begin
      s1_valid_q <= t_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold) begin
      s1_prime_q <= t_prime_q;
      s1_row_q   <= t_row_q;
      s1_new_q   <= t_new_q;
      s1_bad_q   <= t_bad_q;
      s1_code_q  <= t_code_q;
      for (int m = 0; m < NumMatrices; m++) begin
        s1_old_high_q[m] <= t_old_q[m][WordBits-1:HalfBits];
        {s1_borrow_q[m], s1_diff_low_q[m]} <= {1'b0, t_new_q[m][HalfBits-1:0]}
                                           - {1'b0, t_old_q[m][HalfBits-1:0]};
      end
    end
  end

  // STAGE S2: HIGH HALF AND ORDER
  logic                      s2_prime_q;
  row_t                      s2_row_q;
  word_t   [NumMatrices-1:0] s2_new_q;
  word_t   [NumMatrices-1:0] s2_len_q;
  logic    [NumMatrices-1:0] s2_low_zero_q;
  logic    [NumMatrices-1:0] s2_order_q;
  logic                      s2_bad_q;
  status_e                   s2_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (clear_i) begin
      s2_valid_q <= 1'b0;
    end else if (!hold) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hold) begin
      s2_prime_q <= s1_prime_q;
      s2_row_q   <= s1_row_q;
      s2_new_q   <= s1_new_q;
      s2_bad_q   <= s1_bad_q;
      s2_code_q  <= s1_code_q;
      for (int m = 0; m < NumMatrices; m++) begin
        {s2_order_q[m], s2_len_q[m][WordBits-1:HalfBits]} <=
          {1'b0, s1_new_q[m][WordBits-1:HalfBits]} - {1'b0, s1_old_high_q[m]}
          - (HalfBits + 1)'(s1_borrow_q[m]);
        s2_len_q[m][HalfBits-1:0] <= s1_diff_low_q[m];
        s2_low_zero_q[m] <= (s1_diff_low_q[m] == '0);
      end
    end
  end

  // DECISION
  logic                        s2_killed;
  logic                        s2_live;
  logic                        passed;
  logic      [NumMatrices-1:0] s2_empty;
  logic                        push;
  row_desc_t                   push_desc;

  always_comb begin
    for (int m = 0; m < NumMatrices; m++) begin
      s2_empty[m] = s2_low_zero_q[m] && (s2_len_q[m][WordBits-1:HalfBits] == '0);
    end
  end

  assign s2_killed = s2_prime_q ? (rows_i == '0) : (s2_row_q >= rows_i);
  assign s2_live   = s2_valid_q && !halt_q && !s2_killed;
  assign passed    = s2_live && !s2_bad_q && !s2_prime_q && (s2_order_q == '0);

  // SLOT ADMISSION
  // A row that gives entries to a stream with no slot and no reserve waits here
  // until a slot is spare, so the reserve never exceeds the free slots.
  logic [NumMatrices-1:0] need_new;
  logic [     SlotBits:0] need_count;

  assign need_new         = passed ? (~s2_empty & ~entry_live_i) : '0;
  assign need_count       = ($bits(need_count))'($countones(need_new));
  assign hold             = (need_new != '0) && (slot_spare_i <= need_count);
  assign push             = passed && !hold;
  assign admit_wait_o     = hold ? need_count : '0;
  assign limit_grow_o     = s2_prime_q ? '0 : ~s2_empty;

  assign push_desc.row    = s2_row_q;
  assign push_desc.empty  = s2_empty;
  assign push_desc.length = s2_len_q;

  assign limit_valid_o    = s2_live && !s2_bad_q && (s2_prime_q || (s2_order_q == '0)) && !hold;
  assign limit_start_o    = s2_prime_q;
  assign limit_o          = s2_new_q;
  assign lane_valid_o     = s2_live && !s2_bad_q && s2_prime_q;

  always_comb begin
    for (int m = 0; m < NumMatrices; m++) begin
      lane_o[m] = entry_lane_i[m] + lane_t'(s2_new_q[m][LaneBits-1:0]);
    end
  end

  // ERRORS
  logic    err_pending_q;
  row_t    err_row_q;
  status_e err_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q        <= 1'b0;
      err_pending_q <= 1'b0;
      err_row_q     <= '0;
      err_code_q    <= StatusOk;
    end else if (clear_i) begin
      halt_q        <= 1'b0;
      err_pending_q <= 1'b0;
      err_row_q     <= '0;
      err_code_q    <= StatusOk;
    end else begin
      if (s2_live && (s2_bad_q || (!s2_prime_q && (s2_order_q != '0)))) begin
        halt_q        <= 1'b1;
        err_pending_q <= 1'b1;
        err_row_q     <= s2_row_q;
        err_code_q    <= s2_bad_q ? s2_code_q : StatusPointerOrder;
      end else if (err_taken_i) begin
        err_pending_q <= 1'b0;
      end
    end
  end

  // OPEN QUEUE
  // Rows wait here for the ring while the emitter queue and the entry limit
  // run ahead of the opens.
  ksv_row_open_t head;
  ksv_row_open_t push_open;
  logic          head_valid;
  logic          head_pop;
  logic          head_killed;
  logic          present_q;
  logic          open_empty;
  logic          open_slack;
  logic          slack_q;
  logic          open_fire;
  logic          open_ready;

  assign push_open.row   = s2_row_q;
  assign push_open.empty = s2_empty;

  ksv_struct_rowq #(
      .T      (ksv_row_open_t),
      .Depth  (OpenDepth),
      .Reserve(4),
      .Slack  (QueueSlack)
  ) u_open_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_i       (push_open),
      .in_valid_i (push),
      .in_ready_o (open_ready),
      .out_o      (head),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .room_o     (open_room),
      .slack_o    (open_slack),
      .empty_o    (open_empty)
  );

  // A presented open stays presented even if kill_row passes it meanwhile
  assign head_killed = (head.row >= rows_i);
  assign row_open_valid_o = head_valid && (present_q || !head_killed);
  assign row_open_o = head;
  assign open_fire = row_open_valid_o && row_open_ready_i;
  assign head_pop = open_fire || (head_valid && !present_q && head_killed);
  assign desc_o = push_desc;
  assign desc_valid_o = push && (s2_empty != '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= 1'b0;
    end else if (clear_i) begin
      present_q <= 1'b0;
    end else begin
      present_q <= row_open_valid_o && !row_open_ready_i;
    end
  end

  // STATUS
  logic [BusyCycles-1:0] busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else if (clear_i) begin
      busy_q <= '0;
    end else begin
      busy_q <= {busy_q[BusyCycles-2:0], take};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slack_q <= 1'b0;
    end else begin
      slack_q <= open_slack && desc_slack_i;
    end
  end

  assign busy_o = (busy_q != '0);
  assign slack_o = slack_q;
  assign done_o = (halt_q || !rows_left) && !t_valid_q && !s1_valid_q && !s2_valid_q && open_empty;
  assign err_pending_o = err_pending_q && open_empty;
  assign err_row_o = err_row_q;
  assign err_code_o = err_code_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_push_room;
    @(posedge clk_i) disable iff (!rst_ni) push |-> open_ready;
  endproperty
  assert property (p_push_room);

  property p_open_stable;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
      row_open_valid_o && !row_open_ready_i |=> row_open_valid_o && $stable(
        row_open_o
    );
  endproperty
  assert property (p_open_stable);

  row_t push_row_q;

  always_ff @(posedge clk_i) begin
    if (push) begin
      push_row_q <= s2_row_q;
    end
  end

  property p_rows_in_order;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
      push |-> (s2_row_q == '0) || (s2_row_q == push_row_q + 1'b1);
  endproperty
  assert property (p_rows_in_order);

  property p_no_take_after_halt;
    @(posedge clk_i) disable iff (!rst_ni) halt_q |-> !take;
  endproperty
  assert property (p_no_take_after_halt);
`endif

endmodule
