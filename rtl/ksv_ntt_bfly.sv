// Radix-2 decimation-in-frequency butterfly lanes working in place on one tile buffer.
module ksv_ntt_bfly
  import ksv_ntt_pkg::*;
#(
    parameter  ksv_ntt_cfg_t Cfg      = KsvNttCfg,
    localparam int unsigned  T        = Cfg.TileLog,
    localparam int unsigned  W        = Cfg.ElemWidth,
    localparam int unsigned  NumLanes = Cfg.NumLanes,
    localparam int unsigned  NumPorts = 2 * NumLanes
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [       W-1:0] modulus_i,
    input logic [NinvBits-1:0] ninv_i,

    input  ksv_ntt_bfly_cmd_t cmd_i,
    input  logic              cmd_valid_i,
    output logic              cmd_ready_o,
    output logic              done_o,
    output buf_idx_t          done_buffer_o,
    input  logic              abandon_i,
    output logic              idle_o,

    output buf_idx_t                       ln_rd_buffer_o,
    output logic     [NumPorts-1:0]        ln_rd_en_o,
    output logic     [NumPorts-1:0][T-1:0] ln_rd_addr_o,
    input  logic     [NumPorts-1:0][W-1:0] ln_rd_data_i,

    output buf_idx_t                       ln_wr_buffer_o,
    output logic     [NumPorts-1:0]        ln_wr_en_o,
    output logic     [NumPorts-1:0][T-1:0] ln_wr_addr_o,
    output logic     [NumPorts-1:0][W-1:0] ln_wr_data_o,

    output logic [NumLanes-1:0]        tw_rd_en_o,
    output logic [NumLanes-1:0][T-2:0] tw_rd_addr_o,
    input  logic [NumLanes-1:0][W-1:0] tw_rd_data_i,

    output logic [1:0] perf_butterflies_o
);

  localparam int unsigned LaneLog = (NumLanes > 1) ? $clog2(NumLanes) : 0;
  localparam int unsigned MulLatency = mont_latency(W);
  localparam int unsigned LaneLatency = TileReadLatency + ModAddLatency + MulLatency;
  localparam int unsigned FlightBits = $clog2(LaneLatency + 2) + 1;

  // Pipeline positions, counted from the cycle of the lane reads
  localparam int unsigned TwiddleStep = TileReadLatency;  // twiddle read, with the lane data
  localparam int unsigned WriteStep = LaneLatency;

  typedef logic [T-1:0] addr_t;
  typedef logic [T-2:0] index_t;  // butterfly, group and twiddle index

  if (NumLanes != 1 && NumLanes != 2) begin : gen_lanes_check
    $error("ksv_ntt_bfly: NumLanes must be 1 or 2");
  end

  if (TwiddleReadLatency != TileReadLatency || ModAddLatency != 2) begin : gen_latency_check
    $error("ksv_ntt_bfly: the twiddle must arrive with the difference");
  end

  // TILE AND STAGE STATE
  // q is the address bit that the stage pairs. The per-stage masks and hazard thresholds are
  // registered at the stage change, so the issue cycle only compares and adds nothing.
  logic                      busy_q;
  buf_idx_t                  buffer_q;
  shape_t                    cols_q;
  stage_t                    stage_q;
  stage_t                    last_stage_q;
  index_t                    group_q;
  index_t                    last_group_q;
  shape_t                    pair_bit_q;
  addr_t                     low_mask_q;  // address bits below q
  addr_t                     pair_mask_q;  // bit q
  index_t                    hazard_mask_q;  // 2^q >> LaneLog
  addr_t                     limit_set_q;  // hazard limits with that group bit set and clear
  addr_t                     limit_clear_q;
  shape_t                    tw_shift_q;  // s + tw_shift
  logic     [  NumLanes-1:0] lanes_q;  // lanes with a butterfly in this tile
  logic     [FlightBits-1:0] in_flight_q;

  logic                      hazard_ok;
  logic                      issue;
  logic                      stage_end;
  logic                      tile_end;
  logic                      accept;
  logic                      start;
  logic                      retire;

  // Group gamma of stage s may issue once stage s - 1 has written its groups up to
  // gamma | (2^q >> LaneLog). Groups issue in order and complete in order, so that holds
  // exactly when fewer than S - (2^q >> LaneLog & ~gamma) groups are still in flight, and the
  // completed-groups count becomes a compare of the in-flight count.
  assign hazard_ok = (stage_q == '0)
                   || (addr_t'(in_flight_q) < (((group_q & hazard_mask_q) != '0) ? limit_set_q
                                                                                 : limit_clear_q));
  assign issue = busy_q && !abandon_i && hazard_ok;
  assign stage_end = (group_q == last_group_q);
  assign tile_end = issue && stage_end && (stage_q == last_stage_q);
  assign cmd_ready_o = !busy_q || tile_end;
  assign accept = cmd_valid_i && cmd_ready_o;
  assign start = accept && !abandon_i;

  // Stage constants from the pair bit
  function automatic addr_t low_mask_of(int unsigned pair_bit);
    return addr_t'((T'(1) << pair_bit) - 1'b1);
  endfunction

  function automatic index_t hazard_mask_of(int unsigned pair_bit);
    return index_t'((T'(1) << pair_bit) >> LaneLog);
  endfunction

  logic   [ShapeBits:0] start_bits;  // m + c, the address bits of the tile
  addr_t                start_groups;
  shape_t               next_pair_bit;

  always_comb begin
    start_bits   = {1'b0, cmd_i.log_rows} + {1'b0, cmd_i.log_cols};
    start_groups = addr_t'((T'(1) << (start_bits - 1'b1)) >> LaneLog);
    if (start_groups == '0) begin
      start_groups = addr_t'(1);
    end
    next_pair_bit = pair_bit_q - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      buffer_q      <= '0;
      cols_q        <= '0;
      stage_q       <= '0;
      last_stage_q  <= '0;
      group_q       <= '0;
      last_group_q  <= '0;
      pair_bit_q    <= '0;
      low_mask_q    <= '0;
      pair_mask_q   <= '0;
      hazard_mask_q <= '0;
      limit_set_q   <= '0;
      limit_clear_q <= '0;
      tw_shift_q    <= '0;
      lanes_q       <= '0;
    end else if (start) begin
      busy_q        <= 1'b1;
      buffer_q      <= cmd_i.buffer;
      cols_q        <= cmd_i.log_cols;
      stage_q       <= '0;
      last_stage_q  <= cmd_i.log_rows - 1'b1;
      group_q       <= '0;
      last_group_q  <= index_t'(start_groups - 1'b1);
      pair_bit_q    <= shape_t'(start_bits - 1'b1);
      low_mask_q    <= low_mask_of(int'(start_bits) - 1);
      pair_mask_q   <= addr_t'(T'(1) << (start_bits - 1'b1));
      hazard_mask_q <= '0;
      limit_set_q   <= start_groups;
      limit_clear_q <= start_groups;
      tw_shift_q    <= cmd_i.tw_shift;
      // Lane l has work when beta = l exists, that is when the tile has more than l butterflies
      for (int l = 0; l < NumLanes; l++) begin
        lanes_q[l] <= (l == 0) || (32'(start_bits) > LaneLog);
      end
    end else if (abandon_i || tile_end) begin
      busy_q <= 1'b0;
    end else if (issue && stage_end) begin
      stage_q       <= stage_q + 1'b1;
      group_q       <= '0;
      pair_bit_q    <= next_pair_bit;
      low_mask_q    <= low_mask_of(int'(next_pair_bit));
      pair_mask_q   <= addr_t'(T'(1) << next_pair_bit);
      hazard_mask_q <= hazard_mask_of(int'(next_pair_bit));
      limit_clear_q <= limit_set_q - addr_t'(hazard_mask_of(int'(next_pair_bit)));
      tw_shift_q    <= tw_shift_q + 1'b1;
    end else if (issue) begin
      group_q <= group_q + 1'b1;
    end
  end

  // ADDRESSES
  // Butterfly beta = gamma * NumLanes + l. Its pair is beta with a 0 and a 1 inserted at bit q,
  // and its twiddle index is the row of the upper element below q, shifted by s + tw_shift.
  addr_t  [NumLanes-1:0] upper_addr;
  addr_t  [NumLanes-1:0] lower_addr;
  index_t [NumLanes-1:0] tw_index;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      addr_t beta;
      addr_t below;
      beta          = (addr_t'(group_q) << LaneLog) | addr_t'(l);
      below         = beta & low_mask_q;
      upper_addr[l] = ((beta & ~low_mask_q) << 1) | below;
      lower_addr[l] = upper_addr[l] | pair_mask_q;
      tw_index[l]   = index_t'((below >> cols_q) << tw_shift_q);
    end
  end

  // LANE PIPELINE CONTROL
  // Entry 0 is the cycle of the lane reads and entry WriteStep the cycle of the write-back.
  typedef struct packed {
    logic [NumLanes-1:0] lanes;
    buf_idx_t            buffer;
    logic                last;    // last group of the tile
  } step_ctrl_t;

  // Packed, so that synthesis keeps the delay lines in flops instead of inferring memories
  step_ctrl_t [  WriteStep:0]                           ctrl_q;
  logic       [  WriteStep:0][NumLanes-1:0][1:0][T-1:0] step_addr_q;
  index_t     [TwiddleStep:0][NumLanes-1:0]             tw_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q[0].lanes  <= issue ? lanes_q : '0;
      ctrl_q[0].buffer <= issue ? buffer_q : ctrl_q[0].buffer;
      ctrl_q[0].last   <= tile_end;
      for (int i = 1; i <= WriteStep; i++) begin
        ctrl_q[i] <= ctrl_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      for (int l = 0; l < NumLanes; l++) begin
        step_addr_q[0][l][0] <= upper_addr[l];
        step_addr_q[0][l][1] <= lower_addr[l];
      end
      tw_index_q[0] <= tw_index;
    end
    for (int i = 1; i <= WriteStep; i++) begin
      step_addr_q[i] <= step_addr_q[i-1];
    end
    for (int i = 1; i <= TwiddleStep; i++) begin
      tw_index_q[i] <= tw_index_q[i-1];
    end
  end

  assign retire = ctrl_q[WriteStep].lanes[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (issue != retire) begin
      in_flight_q <= issue ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
    end
  end

  // LANE READS AND TWIDDLE READS
  always_comb begin
    ln_rd_buffer_o = ctrl_q[0].buffer;
    for (int l = 0; l < NumLanes; l++) begin
      ln_rd_en_o[2*l]     = ctrl_q[0].lanes[l];
      ln_rd_en_o[2*l+1]   = ctrl_q[0].lanes[l];
      ln_rd_addr_o[2*l]   = step_addr_q[0][l][0];
      ln_rd_addr_o[2*l+1] = step_addr_q[0][l][1];
      tw_rd_en_o[l]       = ctrl_q[TwiddleStep].lanes[l];
      tw_rd_addr_o[l]     = tw_index_q[TwiddleStep][l];
    end
  end

  assign perf_butterflies_o = 2'(ctrl_q[0].lanes[0]) + ((NumLanes > 1) ? 2'(ctrl_q[0].lanes[NumLanes-1]) : 2'd0);

  // LANES
  logic [NumLanes-1:0]        sum_valid;
  logic [NumLanes-1:0]        diff_valid;
  logic [NumLanes-1:0]        product_valid;
  logic [NumLanes-1:0][W-1:0] sum_delayed;
  logic [NumLanes-1:0][W-1:0] product;

  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    logic [         W-1:0]        sum;
    logic [         W-1:0]        diff;
    logic [MulLatency-1:0][W-1:0] sum_q;
    /* verilator lint_off UNUSEDSIGNAL */
    logic                         sum_meta;
    logic                         diff_meta;
    logic                         product_meta;
    /* verilator lint_on UNUSEDSIGNAL */

    ksv_modadd #(
        .Width (W),
        .meta_t(logic)
    ) u_modadd (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (ctrl_q[TileReadLatency].lanes[l]),
        .a_i        (ln_rd_data_i[2*l]),
        .b_i        (ln_rd_data_i[2*l+1]),
        .modulus_i  (modulus_i),
        .meta_i     (1'b0),
        .out_valid_o(sum_valid[l]),
        .sum_o      (sum),
        .meta_o     (sum_meta)
    );

    ksv_modsub #(
        .Width (W),
        .meta_t(logic)
    ) u_modsub (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (ctrl_q[TileReadLatency].lanes[l]),
        .a_i        (ln_rd_data_i[2*l]),
        .b_i        (ln_rd_data_i[2*l+1]),
        .modulus_i  (modulus_i),
        .meta_i     (1'b0),
        .out_valid_o(diff_valid[l]),
        .diff_o     (diff),
        .meta_o     (diff_meta)
    );

    ksv_ntt_mul #(
        .ElemWidth(W),
        .meta_t   (logic)
    ) u_mul (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (diff_valid[l]),
        .a_i        (diff),
        .b_i        (tw_rd_data_i[l]),
        .meta_i     (1'b0),
        .modulus_i  (modulus_i),
        .ninv_i     (ninv_i),
        .out_valid_o(product_valid[l]),
        .result_o   (product[l]),
        .meta_o     (product_meta)
    );

    // Sum delay, to meet the product
    always_ff @(posedge clk_i) begin
      sum_q[0] <= sum;
      for (int i = 1; i < MulLatency; i++) begin
        sum_q[i] <= sum_q[i-1];
      end
    end

    assign sum_delayed[l] = sum_q[MulLatency-1];
  end

  // WRITE-BACK
  always_comb begin
    ln_wr_buffer_o = ctrl_q[WriteStep].buffer;
    for (int l = 0; l < NumLanes; l++) begin
      ln_wr_en_o[2*l]     = ctrl_q[WriteStep].lanes[l];
      ln_wr_en_o[2*l+1]   = ctrl_q[WriteStep].lanes[l];
      ln_wr_addr_o[2*l]   = step_addr_q[WriteStep][l][0];
      ln_wr_addr_o[2*l+1] = step_addr_q[WriteStep][l][1];
      ln_wr_data_o[2*l]   = sum_delayed[l];
      ln_wr_data_o[2*l+1] = product[l];
    end
  end

  // DONE AND IDLE
  // An abandoned tile gets no done, even when its last write-back was already in the pipeline.
  logic     done_q;
  buf_idx_t done_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q        <= 1'b0;
      done_buffer_q <= '0;
    end else begin
      done_q <= retire && ctrl_q[WriteStep].last && !abandon_i;
      if (retire && ctrl_q[WriteStep].last) begin
        done_buffer_q <= ctrl_q[WriteStep].buffer;
      end
    end
  end

  assign done_o        = done_q && !abandon_i;
  assign done_buffer_o = done_buffer_q;
  assign idle_o        = !busy_q && (in_flight_q == '0) && !done_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Command handshake
  property p_cmd_held;
    @(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_o |=> abandon_i || (cmd_valid_i && $stable(
        cmd_i
    ));
  endproperty
  assert property (p_cmd_held);

  property p_cmd_shape;
    @(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i |-> cmd_i.log_rows != '0
                   && 32'(cmd_i.log_rows) + 32'(cmd_i.log_cols) <= T
                   && 32'(cmd_i.log_rows) + 32'(cmd_i.tw_shift) <= T
                   && 32'(cmd_i.buffer) < NumBuffers;
  endproperty
  assert property (p_cmd_shape);

  property p_no_issue_on_abandon;
    @(posedge clk_i) disable iff (!rst_ni) abandon_i |-> !issue && !start;
  endproperty
  assert property (p_no_issue_on_abandon);

  property p_in_flight_bound;
    @(posedge clk_i) disable iff (!rst_ni) 32'(in_flight_q) <= LaneLatency + 1;
  endproperty
  assert property (p_in_flight_bound);

  property p_no_retire_when_empty;
    @(posedge clk_i) disable iff (!rst_ni) retire |-> in_flight_q != '0;
  endproperty
  assert property (p_no_retire_when_empty);

  // Lane datapath stays aligned with the control pipeline
  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane_checks
    property p_diff_aligned;
      @(posedge clk_i) disable iff (!rst_ni)
        diff_valid[l] == ctrl_q[TileReadLatency+ModAddLatency].lanes[l]
        && sum_valid[l] == diff_valid[l];
    endproperty
    assert property (p_diff_aligned);

    property p_product_aligned;
      @(posedge clk_i) disable iff (!rst_ni) product_valid[l] == ctrl_q[WriteStep].lanes[l];
    endproperty
    assert property (p_product_aligned);
  end

  // Hazard rule in its counted form. The groups of the tile whose writes have completed must
  // exceed (s - 1) * S + (gamma | (2^(q_(s-1) - 1) >> LaneLog)) when group gamma of stage s issues.
  longint issued_total;
  longint retired_total;
  longint tile_base;
  longint groups_per_stage;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_total     <= 0;
      retired_total    <= 0;
      tile_base        <= 0;
      groups_per_stage <= 1;
    end else begin
      issued_total  <= issued_total + longint'(issue);
      retired_total <= retired_total + longint'(retire);
      if (start) begin
        tile_base        <= issued_total + longint'(issue);
        groups_per_stage <= longint'(start_groups);
      end
    end
  end

  index_t needed_group;
  longint needed_groups;

  assign needed_group  = group_q | hazard_mask_q;
  assign needed_groups = (longint'(stage_q) - 1) * groups_per_stage + longint'(needed_group) + 1;

  property p_hazard_rule;
    @(posedge clk_i) disable iff (!rst_ni)
      issue && stage_q != '0 |-> retired_total - tile_base >= needed_groups;
  endproperty
  assert property (p_hazard_rule);

  // Scoreboard of the stage that last wrote each element of each buffer, 0 after the load.
  // A lane read in stage s needs exactly s, so it follows the previous stage's write.
  int unsigned written_stage[NumBuffers][2**T];
  int unsigned stage_at_step[WriteStep+1];
  int unsigned tile_bits;
  int unsigned tile_bits_at_read;

  always_ff @(posedge clk_i) begin
    stage_at_step[0] <= int'(stage_q);
    for (int i = 1; i <= WriteStep; i++) begin
      stage_at_step[i] <= stage_at_step[i-1];
    end
    if (start) begin
      tile_bits <= int'(start_bits);
    end
    tile_bits_at_read <= tile_bits;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (ln_rd_en_o[p]) begin
          assert (written_stage[ln_rd_buffer_o][ln_rd_addr_o[p]] == stage_at_step[0])
          else
            $error(
                "ksv_ntt_bfly: stage %0d reads buffer %0d address %0d, last written by stage %0d",
                stage_at_step[0],
                ln_rd_buffer_o,
                ln_rd_addr_o[p],
                int'(written_stage[ln_rd_buffer_o][ln_rd_addr_o[p]]) - 1
            );
          assert (32'(ln_rd_addr_o[p]) < (1 << tile_bits_at_read))
          else $error("ksv_ntt_bfly: read address %0d outside the tile", ln_rd_addr_o[p]);
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (ln_wr_en_o[p]) begin
          written_stage[ln_wr_buffer_o][ln_wr_addr_o[p]] <= stage_at_step[WriteStep] + 1;
        end
      end
      if (start) begin
        for (int a = 0; a < 2 ** T; a++) begin
          written_stage[cmd_i.buffer][a] <= 0;
        end
      end
    end
  end
`endif

endmodule
