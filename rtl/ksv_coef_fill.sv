// Fill registers of the coefficient cache: misses, merging, port 0 reads and results.
module ksv_coef_fill
  import ksv_pkg::*;
  import ksv_coef_pkg::*;
#(
    parameter int unsigned HoldMax = 320,
    parameter int unsigned ElemWidth = ElemBits,
    parameter int unsigned BeatBits = AxiDataBits,
    parameter int unsigned NumFills = NumCoefFills,  // fill registers in use, at most 16
    localparam int unsigned HoldBits = $clog2(HoldMax + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                       miss_valid_i,
    input  logic                       miss_any_i,
    input  table_idx_t                 miss_index_i,
    input  row_t                       miss_row_i,
    input  addr_t                      miss_addr_i,
    output logic                       bypass_o,
    output logic       [ElemWidth-1:0] bypass_data_o,
    output logic                       pending_o,
    output fill_id_t                   pending_id_o,
    output logic                       pending_gen_o,
    output logic                       drop_o,
    output logic                       stall_o,

    input logic       s1_table_i,
    input table_idx_t s1_index_i,
    input logic       s2_table_i,
    input table_idx_t s2_index_i,

    input  fill_id_t head_fill_i,
    output logic     head_failed_o,
    input  logic     give_back_i,
    input  fill_id_t give_back_id_i,

    input logic     [1:0] release_i,
    input fill_id_t [1:0] release_id_i,

    output ksv_fill_result_t result_o,
    output logic             result_valid_o,

    output logic                       wr_req_o,
    output table_idx_t                 wr_index_o,
    output logic       [ElemWidth-1:0] wr_data_o,
    input  logic                       wr_done_i,

    output axi_ar_t                 ar_o,
    output logic                    ar_valid_o,
    input  logic                    ar_ready_i,
    input  logic    [AxiIdBits-1:0] r_id_i,
    input  logic    [ BeatBits-1:0] r_data_i,
    input  logic    [          1:0] r_resp_i,
    input  logic                    r_last_i,
    input  logic                    r_valid_i,

    output logic    busy_o,
    output logic    err_valid_o,
    output row_t    err_row_o,
    output status_e err_code_o
);

  // ELEMENT LANES
  // The element sits in the beat at its byte offset, in a slot of its read size
  localparam int unsigned ElemShift = elem_shift(ElemWidth);
  localparam int unsigned ElemSlot = 8 << ElemShift;
  localparam int unsigned LaneBits = $clog2(BeatBits / ElemSlot);
  localparam int unsigned LaneWidth = (LaneBits > 0) ? LaneBits : 1;

  typedef logic [ElemWidth-1:0] coef_t;
  typedef logic [LaneWidth-1:0] lane_t;

  // FILL REGISTERS
  fill_state_e                state_q        [NumFills];
  table_idx_t                 index_q        [NumFills];
  coef_t                      data_q         [NumFills];
  lane_t                      lane_q         [NumFills];
  logic                       gen_q          [NumFills];
  row_t                       min_row_q      [NumFills];
  logic        [HoldBits-1:0] count_q        [NumFills];  // entries holding the number
  logic                       write_pending_q[NumFills];
  logic                       decerr_q       [NumFills];

  // RETURN STAGE
  // The beat is registered first. Its data is written into the fill register at
  // the end of the return cycle and reaches a matching lookup in S2 directly.
  logic                       ret_valid_q;
  fill_id_t                   ret_id_q;
  logic                       ret_err_q;
  logic                       ret_decerr_q;
  coef_t                      ret_data_q;
  fill_id_t                   r_fill;
  lane_t                      miss_lane;

  assign r_fill = r_id_i[FillBits-1:0];

  if (LaneBits > 0) begin : gen_lanes
    assign miss_lane = miss_addr_i[ElemShift+:LaneBits];
  end else begin : gen_one_lane
    assign miss_lane = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= r_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      ret_id_q     <= r_fill;
      ret_err_q    <= r_resp_i[1];
      ret_decerr_q <= (r_resp_i == AxiRespDecerr);
      ret_data_q   <= r_data_i[ElemSlot*lane_q[r_fill]+:ElemWidth];
    end
  end

  // LOOKUP MATCH
  logic     [NumFills-1:0] match;
  logic                    matched;
  fill_id_t                match_id;
  logic                    match_returning;
  logic                    match_data;
  logic                    match_failed;
  logic                    match_pending;
  logic     [NumFills-1:0] idle;
  logic                    have_idle;
  fill_id_t                alloc_id;
  logic                    alloc;
  logic                    join_fill;

  // At most one register holds an index, so the match is encoded with OR trees
  always_comb begin
    match    = '0;
    match_id = '0;
    idle     = '0;
    for (int fill = 0; fill < NumFills; fill++) begin
      match[fill] = (state_q[fill] != FillIdle) && (index_q[fill] == miss_index_i);
      idle[fill]  = (state_q[fill] == FillIdle);
      match_id |= match[fill] ? FillBits'(fill) : '0;
    end
  end

  // Lowest idle register
  logic [NumFills-1:0] alloc_onehot;

  assign alloc_onehot = idle & (~idle + 1'b1);
  assign have_idle    = (idle != '0);

  always_comb begin
    alloc_id = '0;
    for (int fill = 0; fill < NumFills; fill++) begin
      alloc_id |= alloc_onehot[fill] ? FillBits'(fill) : '0;
    end
  end

  assign matched         = (match != '0);
  assign match_returning = ret_valid_q && (ret_id_q == match_id);
  assign match_data      = (state_q[match_id] == FillReady) || (match_returning && !ret_err_q);
  assign match_failed    = (state_q[match_id] == FillFailed) || (match_returning && ret_err_q);
  assign match_pending   = (state_q[match_id] == FillPending) && !match_returning;

  assign bypass_o        = miss_any_i && matched && match_data;
  assign bypass_data_o   = (state_q[match_id] == FillReady) ? data_q[match_id] : ret_data_q;
  assign join_fill       = miss_valid_i && matched && match_pending;
  assign alloc           = miss_valid_i && !matched && have_idle;
  // The stall ignores kill_row, to keep the row compare off the S0 accept path.
  // A killed miss waits for a free register like any other and is then dropped.
  assign stall_o         = miss_any_i && !matched && !have_idle;
  assign drop_o          = miss_valid_i && matched && match_failed;
  assign pending_o       = join_fill || alloc;
  assign pending_id_o    = alloc ? alloc_id : match_id;
  assign pending_gen_o   = alloc ? !gen_q[alloc_id] : gen_q[match_id];

  // HOLD COUNTS
  // One number is assigned per cycle. Two releases and one give-back from the
  // output head can land in the same cycle.
  logic [NumFills-1:0] count_up;
  logic [         1:0] count_down[NumFills];
  logic [HoldBits-1:0] count_next[NumFills];

  always_comb begin
    for (int fill = 0; fill < NumFills; fill++) begin
      count_up[fill] = pending_o && (pending_id_o == FillBits'(fill));
      count_down[fill] = 2'(release_i[0] && (release_id_i[0] == FillBits'(fill)))
                       + 2'(release_i[1] && (release_id_i[1] == FillBits'(fill)))
                       + 2'(give_back_i && (give_back_id_i == FillBits'(fill)));
      count_next[fill] = count_q[fill] + HoldBits'(count_up[fill]) - HoldBits'(count_down[fill]);
    end
  end

  // READ ISSUE
  axi_ar_t ar_new;
  axi_ar_t ar_queued;
  logic    ar_queued_valid;
  logic    ar_queued_ready;
  logic    ar_fifo_ready;

  always_comb begin
    ar_new       = '0;
    ar_new.id    = AxiIdBits'(CoefIdBase) + AxiIdBits'(alloc_id);
    ar_new.addr  = miss_addr_i;
    ar_new.len   = 8'd0;
    ar_new.size  = 3'(ElemShift);
    ar_new.burst = AxiBurstIncr;
  end

  // One entry per fill register, so the queue never refuses a push
  ksv_fifo #(
      .T    (axi_ar_t),
      .Depth(NumFills)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_i       (ar_new),
      .in_valid_i (alloc),
      .in_ready_o (ar_fifo_ready),
      .out_o      (ar_queued),
      .out_valid_o(ar_queued_valid),
      .out_ready_i(ar_queued_ready),
      // verilator lint_off PINCONNECTEMPTY
      // The queue is as deep as the fill registers, so its count is not needed.
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  ksv_reg_slice #(
      .T(axi_ar_t)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_i       (ar_queued),
      .in_valid_i (ar_queued_valid),
      .in_ready_o (ar_queued_ready),
      .out_o      (ar_o),
      .out_valid_o(ar_valid_o),
      .out_ready_i(ar_ready_i)
  );

  // CACHE WRITE
  logic     [NumFills-1:0] wr_pending;
  logic     [NumFills-1:0] wr_onehot;
  logic                    wr_any;
  fill_id_t                wr_id;

  always_comb begin
    for (int fill = 0; fill < NumFills; fill++) begin
      wr_pending[fill] = (state_q[fill] == FillReady) && write_pending_q[fill];
    end
  end

  assign wr_onehot = wr_pending & (~wr_pending + 1'b1);
  assign wr_any    = (wr_pending != '0);

  always_comb begin
    wr_id = '0;
    for (int fill = 0; fill < NumFills; fill++) begin
      wr_id |= wr_onehot[fill] ? FillBits'(fill) : '0;
    end
  end

  assign wr_req_o   = wr_any;
  assign wr_index_o = index_q[wr_id];
  assign wr_data_o  = data_q[wr_id];

  // FREE
  // A lookup in S1 or S2 may have read the cache before the line was written,
  // so a register also waits until no lookup in flight carries its index.
  logic [NumFills-1:0] lookup_holds;
  logic [NumFills-1:0] free_fill;

  always_comb begin
    for (int fill = 0; fill < NumFills; fill++) begin
      lookup_holds[fill] = (s1_table_i && (s1_index_i == index_q[fill]))
                        || (s2_table_i && (s2_index_i == index_q[fill]));
      free_fill[fill] = (((state_q[fill] == FillReady) && !write_pending_q[fill])
                      || (state_q[fill] == FillFailed))
                     && (count_q[fill] == '0) && !lookup_holds[fill];
    end
  end

  // STATE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int fill = 0; fill < NumFills; fill++) begin
        state_q[fill]         <= FillIdle;
        index_q[fill]         <= '0;
        lane_q[fill]          <= '0;
        gen_q[fill]           <= 1'b0;
        min_row_q[fill]       <= '0;
        count_q[fill]         <= '0;
        write_pending_q[fill] <= 1'b0;
        decerr_q[fill]        <= 1'b0;
      end
    end else begin
      for (int fill = 0; fill < NumFills; fill++) begin
        count_q[fill] <= count_next[fill];

        unique case (state_q[fill])
          FillIdle: begin
            if (alloc && (alloc_id == FillBits'(fill))) begin
              state_q[fill]   <= FillPending;
              index_q[fill]   <= miss_index_i;
              lane_q[fill]    <= miss_lane;
              gen_q[fill]     <= !gen_q[fill];
              min_row_q[fill] <= miss_row_i;
            end
          end
          FillPending: begin
            if (ret_valid_q && (ret_id_q == FillBits'(fill))) begin
              if (ret_err_q) begin
                state_q[fill]  <= FillFailed;
                decerr_q[fill] <= ret_decerr_q;
              end else begin
                state_q[fill]         <= FillReady;
                write_pending_q[fill] <= 1'b1;
              end
            end else if (join_fill && (match_id == FillBits'(fill))
                         && (miss_row_i < min_row_q[fill])) begin
              min_row_q[fill] <= miss_row_i;
            end
          end
          FillReady: begin
            if (wr_done_i && (wr_id == FillBits'(fill))) begin
              write_pending_q[fill] <= 1'b0;
            end
            if (free_fill[fill]) begin
              state_q[fill] <= FillIdle;
            end
          end
          FillFailed: begin
            if (free_fill[fill]) begin
              state_q[fill] <= FillIdle;
            end
          end
          default: begin
            state_q[fill] <= FillIdle;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ret_valid_q && !ret_err_q) begin
      data_q[ret_id_q] <= ret_data_q;
    end
  end

  // OUTPUT HEAD
  assign head_failed_o = (state_q[head_fill_i] == FillFailed)
                      || (ret_valid_q && ret_err_q && (ret_id_q == head_fill_i));

  // FILL RESULT
  ksv_fill_result_t result_q;
  logic             result_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= ret_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ret_valid_q) begin
      result_q <= '{
          fill: ret_id_q,
          gen: gen_q[ret_id_q],
          failed: ret_err_q,
          value: ElemBits'(ret_data_q)
      };
    end
  end

  assign result_o = result_q;
  assign result_valid_o = result_valid_q;

  assign busy_o = (idle != '1) || ret_valid_q || result_valid_q || ar_queued_valid || ar_valid_o;

  // ERROR REPORT
  // A failed return reports the lowest row that took the number, which is the
  // allocating row when rows arrive in order, counting a lookup that meets the
  // return in S2. A later lookup on a failed register reports its own row.
  logic    ret_fail;
  row_t    ret_fail_row;
  logic    drop_other;
  logic    err_valid_q;
  row_t    err_row_q;
  status_e err_code_q;
  row_t    err_row;
  status_e err_code;

  assign ret_fail   = ret_valid_q && ret_err_q;
  assign drop_other = drop_o && !match_returning;

  always_comb begin
    ret_fail_row = min_row_q[ret_id_q];
    if (drop_o && match_returning && (miss_row_i < ret_fail_row)) begin
      ret_fail_row = miss_row_i;
    end
  end

  always_comb begin
    err_row  = ret_fail_row;
    err_code = ret_decerr_q ? StatusTableDecerr : StatusTableSlverr;
    if (drop_other && (!ret_fail || (miss_row_i < ret_fail_row))) begin
      err_row  = miss_row_i;
      err_code = decerr_q[match_id] ? StatusTableDecerr : StatusTableSlverr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_row_q   <= '0;
      err_code_q  <= StatusOk;
    end else begin
      err_valid_q <= ret_fail || drop_other;
      err_row_q   <= err_row;
      err_code_q  <= err_code;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_row_o   = err_row_q;
  assign err_code_o  = err_code_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumFills-1:0] in_flight_q;
  logic [NumFills-1:0] result_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q   <= '0;
      result_sent_q <= '0;
    end else begin
      for (int fill = 0; fill < NumFills; fill++) begin
        if (ar_valid_o && ar_ready_i && (ar_o.id[FillBits-1:0] == FillBits'(fill))) begin
          in_flight_q[fill] <= 1'b1;
        end
        if (r_valid_i && (r_fill == FillBits'(fill))) begin
          in_flight_q[fill] <= 1'b0;
        end
        if (result_valid_q && (result_q.fill == FillBits'(fill))) begin
          result_sent_q[fill] <= 1'b1;
        end
        if (alloc && (alloc_id == FillBits'(fill))) begin
          result_sent_q[fill] <= 1'b0;
        end
      end
    end
  end

  property p_ar_stable;
    @(posedge clk_i) disable iff (!rst_ni) ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
        ar_o
    );
  endproperty
  assert property (p_ar_stable);

  property p_ar_id_unique;
    @(posedge clk_i) disable iff (!rst_ni) ar_valid_o && ar_ready_i |-> !in_flight_q[ar_o.id[FillBits-1:0]];
  endproperty
  assert property (p_ar_id_unique);

  property p_ar_id_range;
    @(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o |-> (ar_o.id >= AxiIdBits'(CoefIdBase))
                  && (ar_o.id < AxiIdBits'(CoefIdBase + NumFills));
  endproperty
  assert property (p_ar_id_range);

  property p_r_expected;
    @(posedge clk_i) disable iff (!rst_ni)
      r_valid_i |-> in_flight_q[r_fill] && (state_q[r_fill] == FillPending)
                 && (r_id_i >= AxiIdBits'(CoefIdBase))
                 && (r_id_i < AxiIdBits'(CoefIdBase + NumFills)) && r_last_i;
  endproperty
  assert property (p_r_expected);

  property p_ar_queue_room;
    @(posedge clk_i) disable iff (!rst_ni) alloc |-> ar_fifo_ready;
  endproperty
  assert property (p_ar_queue_room);

  property p_match_unique;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        match
    );
  endproperty
  assert property (p_match_unique);

  property p_miss_one_outcome;
    @(posedge clk_i) disable iff (!rst_ni) miss_valid_i |-> $onehot(
        {bypass_o, pending_o, drop_o, stall_o}
    );
  endproperty
  assert property (p_miss_one_outcome);

  // A failed fill never reaches the cache
  property p_write_from_ready;
    @(posedge clk_i) disable iff (!rst_ni) wr_req_o |-> (state_q[wr_id] == FillReady);
  endproperty
  assert property (p_write_from_ready);

  // One result per allocation, sent before the register is freed
  property p_one_result;
    @(posedge clk_i) disable iff (!rst_ni)
      result_valid_q |-> !result_sent_q[result_q.fill] && (result_q.gen == gen_q[result_q.fill]);
  endproperty
  assert property (p_one_result);

  for (genvar fill = 0; fill < NumFills; fill++) begin : gen_fill_checks
    logic freeable;
    logic freeable_q;

    assign freeable = (count_q[fill] == '0) && !lookup_holds[fill]
                   && ((state_q[fill] == FillFailed)
                       || ((state_q[fill] == FillReady) && !write_pending_q[fill]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        freeable_q <= 1'b0;
      end else begin
        freeable_q <= freeable;
      end
    end

    // Freed only once returned, with no entry holding the number and no lookup in flight
    property p_free_rule;
      @(posedge clk_i) disable iff (!rst_ni)
        (state_q[fill] != FillIdle) |=> (state_q[fill] != FillIdle) || freeable_q;
    endproperty
    assert property (p_free_rule);

    property p_free_after_result;
      @(posedge clk_i) disable iff (!rst_ni)
        (state_q[fill] != FillIdle) ##1 (state_q[fill] == FillIdle)
          |-> result_sent_q[fill] || (result_valid_q && (result_q.fill == FillBits'(fill)));
    endproperty
    assert property (p_free_after_result);

    // The count never wraps either way and never passes its bound
    property p_count_no_underflow;
      @(posedge clk_i) disable iff (!rst_ni)
        32'(count_q[fill]) + 32'(count_up[fill]) >= 32'(count_down[fill]);
    endproperty
    assert property (p_count_no_underflow);

    property p_count_bound;
      @(posedge clk_i) disable iff (!rst_ni)
        32'(count_q[fill]) + 32'(count_up[fill]) <= 32'(count_down[fill]) + HoldMax;
    endproperty
    assert property (p_count_bound);

    property p_idle_unheld;
      @(posedge clk_i) disable iff (!rst_ni) (state_q[fill] == FillIdle) |-> (count_q[fill] == '0);
    endproperty
    assert property (p_idle_unheld);

    property p_read_in_flight;
      @(posedge clk_i) disable iff (!rst_ni) (state_q[fill] == FillIdle) |-> !in_flight_q[fill];
    endproperty
    assert property (p_read_in_flight);
  end
`endif

endmodule
