// Formal harness of the burst walk: bursts cover every segment once, in order, inside 1 KiB blocks.
module ksv_fv_bursts
  import ksv_ntt_pkg::*;
#(
  parameter bit Strengthen = 1'b1  // assertions that only serve the induction
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,

  input ksv_ntt_xfer_cmd_t cmd_i,
  input logic              cmd_valid_i,
  input logic              burst_ready_i
);

  // DUT
  logic                    cmd_ready;
  ksv_ntt_xfer_cmd_t       burst_cmd;
  addr_t                   burst_addr;
  logic                    burst_over;
  logic              [3:0] burst_len;
  count_t                  burst_seg;
  count_t                  burst_beat;
  vector_t                 burst_vector;
  logic                    burst_last;
  logic                    burst_valid;
  logic                    idle;

  ksv_ntt_bursts u_bursts (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_i),
    .cmd_i         (cmd_i),
    .cmd_valid_i   (cmd_valid_i),
    .cmd_ready_o   (cmd_ready),
    .burst_cmd_o   (burst_cmd),
    .burst_addr_o  (burst_addr),
    .burst_over_o  (burst_over),
    .burst_len_o   (burst_len),
    .burst_seg_o   (burst_seg),
    .burst_beat_o  (burst_beat),
    .burst_vector_o(burst_vector),
    .burst_last_o  (burst_last),
    .burst_valid_o (burst_valid),
    .burst_ready_i (burst_ready_i),
    .idle_o        (idle)
  );

  // CHECKER
  ksv_fv_bursts_check #(
    .Held (3),
    .Bound(2)
  ) u_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_i),
    .accept_i      (cmd_valid_i && cmd_ready),
    .cmd_i         (cmd_i),
    .burst_cmd_i   (burst_cmd),
    .burst_addr_i  (burst_addr),
    .burst_over_i  (burst_over),
    .burst_len_i   (burst_len),
    .burst_seg_i   (burst_seg),
    .burst_beat_i  (burst_beat),
    .burst_vector_i(burst_vector),
    .burst_last_i  (burst_last),
    .burst_valid_i (burst_valid),
    .burst_ready_i (burst_ready_i),
    .idle_i        (idle)
  );

  // RESET
  // The run starts in reset and never returns to it. A clear stands for
  // the abandon of a job under traffic.
`ifdef FORMAL
  logic started_q;

  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ENVIRONMENT
  // Commands have the shape of p_cmd_shape and nothing more, so segment
  // counts, segment sizes, addresses, strides and the carry are free.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (cmd_i.num_segs != '0 && cmd_i.seg_log != '0);
      assume (cmd_i.seg_addr[5:0] == '0 && cmd_i.seg_stride[5:0] == '0);
    end
  end

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni && !clear_i) begin
      // the whole bound spent before a burst is offered
      cover (32'(u_check.age_q) == 2);
      // a 32-beat segment off a block boundary takes three bursts
      cover (burst_valid && burst_ready_i && burst_beat == 16'd26 && burst_len == 4'd5);
      // the third command is held while the first still issues
      cover (u_check.count_q == 2'd3 && burst_valid);
      // a burst of the last segment of a command after a carry past 2^64
      cover (burst_valid && burst_over && burst_seg == 16'd2 && !burst_cmd.addr_carry);
      // a full 16-beat burst, and the last burst of a command
      cover (burst_valid && burst_len == 4'd15 && burst_last);
    end
    if (rst_ni) begin
      cover (clear_i && u_check.count_q == 2'd2);
    end
  end
`endif

  // STRENGTHENING
  // The split stage holds the walk position of the oldest command. The
  // segment stage holds the segment after it, or segment 0 of the next
  // command once the split stage has the last segment, and the command
  // register holds the newest command.
`ifdef FORMAL
  localparam int unsigned HalfBits = AddrBits / 2;

  typedef logic [AddrBits:0] wide_addr_t;

  function automatic logic shape_ok(ksv_ntt_xfer_cmd_t cmd);
    return cmd.num_segs != '0 && cmd.seg_log != '0 && cmd.seg_addr[5:0] == '0 &&
           cmd.seg_stride[5:0] == '0;
  endfunction

  logic              split_valid;
  logic              gen_valid;
  logic              gen_is_head;  // the segment stage walks the oldest command
  ksv_ntt_xfer_cmd_t gen_owner;
  wide_addr_t        gen_expect;
  count_t            gen_seg;
  vector_t           gen_vector;
  wide_addr_t        gen_addr;
  wide_addr_t        split_step;
  logic [HalfBits:0] gen_low_expect;
  logic [       1:0] held;

  assign split_valid    = u_bursts.split_valid_q;
  assign gen_valid      = u_bursts.gen_valid_q;
  assign gen_is_head    = !split_valid || !u_bursts.split_seg_last_q;
  assign gen_owner      = gen_is_head ? u_check.held_q[0] : u_check.held_q[1];
  assign split_step     = {u_check.base_over_q, u_check.base_q}
                        + {1'b0, u_check.held_q[0].seg_stride};
  assign gen_addr       = {u_bursts.seg_high_q, u_bursts.seg_low_q};
  assign gen_low_expect = {1'b0, u_bursts.seg_low_q} + {1'b0, gen_owner.seg_stride[HalfBits-1:0]};
  assign held           = 2'(split_valid) + 2'(gen_valid && gen_is_head && !split_valid)
                        + 2'(gen_valid && !gen_is_head) + 2'(u_bursts.cmd_valid_q);

  always_comb begin
    if (!gen_is_head) begin
      gen_seg    = '0;
      gen_vector = gen_owner.vector;
      gen_expect = {gen_owner.addr_carry, gen_owner.seg_addr};
    end else if (split_valid) begin
      gen_seg    = u_check.seg_q + 1'b1;
      gen_vector = u_check.vector_q + vector_t'(gen_owner.per_vector);
      gen_expect = {split_step[AddrBits] | u_check.base_over_q, split_step[AddrBits-1:0]};
    end else begin
      gen_seg    = u_check.seg_q;
      gen_vector = u_check.vector_q;
      gen_expect = {u_check.base_over_q, u_check.base_q};
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && Strengthen) begin
      assert (u_check.count_q == held);
      for (int i = 0; i < 3; i++) begin
        assert (32'(i) >= 32'(u_check.count_q) || shape_ok(u_check.held_q[i]));
      end
      if (u_check.count_q != '0) begin
        assert (u_check.seg_q < u_check.held_q[0].num_segs);
        assert (u_check.beat_q < u_check.seg_beats);
        assert (u_check.base_q[5:0] == '0);
      end
      if (split_valid) begin
        assert (u_bursts.split_cmd_q == u_check.held_q[0]);
        assert (u_bursts.split_seg_q == u_check.seg_q);
        assert (u_bursts.split_beat_q == u_check.beat_q);
        assert (u_bursts.split_left_q == u_check.seg_beats - u_check.beat_q);
        assert ({u_bursts.split_over_q, u_bursts.split_addr_q} ==
                {u_check.base_over_q | u_check.expect_addr[AddrBits], u_check.expect_addr[AddrBits-1:0]});
        assert (u_bursts.split_vector_q == u_check.vector_q);
        assert (u_bursts.split_seg_last_q == (u_check.seg_q == u_check.held_q[0].num_segs - 1'b1));
        assert (u_bursts.split_seg_last_q || gen_valid);
      end
      if (gen_valid) begin
        assert (u_bursts.gen_cmd_q == gen_owner);
        assert (u_bursts.seg_index_q == gen_seg);
        assert (u_bursts.segs_left_q == gen_owner.num_segs - 1'b1 - gen_seg);
        assert (u_bursts.seg_vector_q == gen_vector);
        assert (gen_addr == gen_expect);
        assert ({u_bursts.gen_carry_q, u_bursts.gen_low_q} == gen_low_expect);
      end
      if (u_bursts.cmd_valid_q) begin
        assert (u_bursts.cmd_q == u_check.held_q[u_check.count_q-1'b1]);
      end
      if (!split_valid) begin
        assert (32'(u_check.age_q) <= (gen_valid ? 1 : 0));
      end
    end
  end
`endif

endmodule
