// Formal harness of the pass barrier: no vector is read in pass p + 1 before its pass p tiles are acked.
module ksv_fv_seq
  import ksv_ntt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic       job_valid_i,
  input logic [2:0] log_n_i,
  input logic [1:0] num_vectors_i,

  input logic ld_cmd_ready_i,
  input logic ld_done_i,
  input logic bf_cmd_ready_i,
  input logic bf_done_i,
  input logic st_cmd_ready_i,
  input logic st_read_done_i,
  input logic st_aw_done_i,
  input logic st_acked_i,
  input logic tw_ld_cmd_ready_i,
  input logic tw_st_cmd_ready_i,
  input logic tw_table_ready_i
);

  // Smallest legal tile, so a two-pass job has two tiles per vector and pass
  localparam ksv_ntt_cfg_t Cfg = '{
      NumLanes: 1,
      TileLog: 3,
      MaxLog: 4,
      ElemWidth: 8,
      JobDepth: 1,
      NumContexts: 1,
      ReadBursts: 1,
      WriteBursts: 1
  };

  // STAND-INS
  // Each unit finishes its tiles in the order it took them, so its done
  // reports name the buffers round robin from buffer 0 at the job start.
  logic [3:0] ld_open_q;
  logic [3:0] bf_open_q;
  logic [3:0] st_read_open_q;
  logic [3:0] st_aw_open_q;
  logic [3:0] st_ack_open_q;
  buf_idx_t   ld_buffer_q;
  buf_idx_t   bf_buffer_q;
  buf_idx_t   st_buffer_q;
  logic [7:0] acked_q;

  ksv_ntt_job_t        job;
  logic                job_ready;
  ksv_ntt_job_t        job_out;
  ksv_ntt_plan_t       plan;
  logic                job_start;
  ksv_ntt_record_t     record;
  logic                record_valid;
  buf_phase_e [NumBuffers-1:0] buf_phase;
  shape_t     [NumBuffers-1:0] buf_log_cols;
  ksv_ntt_xfer_cmd_t   ld_cmd;
  logic                ld_cmd_valid;
  ksv_ntt_bfly_cmd_t   bf_cmd;
  logic                bf_cmd_valid;
  ksv_ntt_xfer_cmd_t   st_cmd;
  logic                st_cmd_valid;
  ksv_ntt_factor_cmd_t tw_ld_cmd;
  logic                tw_ld_cmd_valid;
  ksv_ntt_factor_cmd_t tw_st_cmd;
  logic                tw_st_cmd_valid;
  logic                abandon;
  logic                perf_tile_wait;
  logic                ld_take;
  logic                bf_take;
  logic                st_take;

  always_comb begin
    job                  = '0;
    job.desc.log_n       = log_t'(log_n_i);
    job.desc.num_vectors = vector_t'(num_vectors_i);
  end

  assign ld_take = ld_cmd_valid && ld_cmd_ready_i;
  assign bf_take = bf_cmd_valid && bf_cmd_ready_i;
  assign st_take = st_cmd_valid && st_cmd_ready_i;

  function automatic buf_idx_t next_buffer(buf_idx_t index);
    return (index == buf_idx_t'(NumBuffers - 1)) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_open_q      <= '0;
      bf_open_q      <= '0;
      st_read_open_q <= '0;
      st_aw_open_q   <= '0;
      st_ack_open_q  <= '0;
      ld_buffer_q    <= '0;
      bf_buffer_q    <= '0;
      st_buffer_q    <= '0;
      acked_q        <= '0;
    end else if (job_start) begin
      ld_buffer_q <= '0;
      bf_buffer_q <= '0;
      st_buffer_q <= '0;
      acked_q     <= '0;
    end else begin
      ld_open_q      <= ld_open_q + 4'(ld_take) - 4'(ld_done_i);
      bf_open_q      <= bf_open_q + 4'(bf_take) - 4'(bf_done_i);
      st_read_open_q <= st_read_open_q + 4'(st_take) - 4'(st_read_done_i);
      st_aw_open_q   <= st_aw_open_q + 4'(st_take) - 4'(st_aw_done_i);
      st_ack_open_q  <= st_ack_open_q + 4'(st_aw_done_i) - 4'(st_acked_i);
      if (ld_done_i) ld_buffer_q <= next_buffer(ld_buffer_q);
      if (bf_done_i) bf_buffer_q <= next_buffer(bf_buffer_q);
      if (st_read_done_i) st_buffer_q <= next_buffer(st_buffer_q);
      acked_q <= acked_q + 8'(st_acked_i);
    end
  end

  // DUT
  ksv_ntt_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .job_i                (job),
      .job_valid_i          (job_valid_i),
      .job_ready_o          (job_ready),
      .abort_i              (1'b0),
      .record_o             (record),
      .record_valid_o       (record_valid),
      .job_o                (job_out),
      .plan_o               (plan),
      .job_start_o          (job_start),
      .buf_phase_o          (buf_phase),
      .buf_log_cols_o       (buf_log_cols),
      .ld_cmd_o             (ld_cmd),
      .ld_cmd_valid_o       (ld_cmd_valid),
      .ld_cmd_ready_i       (ld_cmd_ready_i),
      .ld_done_i            (ld_done_i),
      .ld_done_buffer_i     (ld_buffer_q),
      .ld_event_i           ('0),
      .ld_idle_i            (ld_open_q == '0 && !ld_cmd_valid),
      .bf_cmd_o             (bf_cmd),
      .bf_cmd_valid_o       (bf_cmd_valid),
      .bf_cmd_ready_i       (bf_cmd_ready_i),
      .bf_done_i            (bf_done_i),
      .bf_done_buffer_i     (bf_buffer_q),
      .bf_idle_i            (bf_open_q == '0 && !bf_cmd_valid),
      .st_cmd_o             (st_cmd),
      .st_cmd_valid_o       (st_cmd_valid),
      .st_cmd_ready_i       (st_cmd_ready_i),
      .st_read_done_i       (st_read_done_i),
      .st_read_done_buffer_i(st_buffer_q),
      .st_aw_done_i         (st_aw_done_i),
      .st_acked_i           (st_acked_i),
      .st_event_i           ('0),
      .st_idle_i            (st_read_open_q == '0 && st_aw_open_q == '0 && st_ack_open_q == '0
                             && !st_cmd_valid),
      .tw_ld_cmd_o          (tw_ld_cmd),
      .tw_ld_cmd_valid_o    (tw_ld_cmd_valid),
      .tw_ld_cmd_ready_i    (tw_ld_cmd_ready_i),
      .tw_st_cmd_o          (tw_st_cmd),
      .tw_st_cmd_valid_o    (tw_st_cmd_valid),
      .tw_st_cmd_ready_i    (tw_st_cmd_ready_i),
      .tw_table_ready_i     (tw_table_ready_i),
      .tw_idle_i            (!tw_ld_cmd_valid && !tw_st_cmd_valid),
      .scale_idle_i         (1'b1),
      .abandon_o            (abandon),
      .perf_tile_wait_o     (perf_tile_wait)
  );

  // RESET
`ifdef FORMAL
  logic started_q;

  initial started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
  end

  // ENVIRONMENT
  // A unit reports a tile done only after it took the tile's command, and
  // the store acks a tile only after its AW. A job is held until taken.
  logic job_hold_q;

  always_ff @(posedge clk_i) job_hold_q <= job_valid_i && !job_ready;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!ld_done_i || ld_open_q != '0);
      assume (!bf_done_i || bf_open_q != '0);
      assume (!st_read_done_i || st_read_open_q != '0);
      assume (!st_aw_done_i || st_aw_open_q != '0);
      assume (!st_acked_i || st_ack_open_q != '0);
      assume (!job_hold_q || job_valid_i);
    end
  end

  // CHECKS
  // The first load of vector v in pass p + 1 waits for the acks of every
  // tile up to vector v of pass p, because the store acks in tile order.
  logic [7:0] tiles;
  logic [7:0] needed;

  assign tiles  = 8'(u_seq.tile_last_q) + 1'b1;
  assign needed = (8'(u_seq.gen_ld.pass) - 1'b1) * 8'(u_seq.plan_q.num_vectors) * tiles
                + (8'(u_seq.gen_ld.vector) + 1'b1) * tiles;

  always @(posedge clk_i) begin
    if (rst_ni && u_seq.ld_issue && u_seq.gen_barrier) begin
      assert (acked_q >= needed);
    end
  end

  // REACHABILITY
  always @(posedge clk_i) begin
    if (rst_ni) begin
      // the barrier loads of vectors 0 and 1 in pass 1
      cover (u_seq.ld_issue && u_seq.gen_barrier && u_seq.gen_ld.vector == 16'd0);
      cover (u_seq.ld_issue && u_seq.gen_barrier && u_seq.gen_ld.vector == 16'd1);
      // a barrier that holds a load back
      cover (u_seq.gen_valid && u_seq.gen_barrier && !u_seq.barrier_clear);
    end
  end
`endif

endmodule
