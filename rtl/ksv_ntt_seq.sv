// Job control, tile schedule, buffer phases and event handling of the NTT engine.
module ksv_ntt_seq
  import ksv_ntt_pkg::*;
#(
    parameter ksv_ntt_cfg_t Cfg = KsvNttCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input  ksv_ntt_job_t    job_i,
    input  logic            job_valid_i,
    output logic            job_ready_o,
    input  logic            abort_i,
    output ksv_ntt_record_t record_o,
    output logic            record_valid_o,

    output ksv_ntt_job_t  job_o,
    output ksv_ntt_plan_t plan_o,
    output logic          job_start_o,

    output buf_phase_e [NumBuffers-1:0] buf_phase_o,
    output shape_t     [NumBuffers-1:0] buf_log_cols_o,

    output ksv_ntt_xfer_cmd_t ld_cmd_o,
    output logic              ld_cmd_valid_o,
    input  logic              ld_cmd_ready_i,
    input  logic              ld_done_i,
    input  buf_idx_t          ld_done_buffer_i,
    input  ksv_ntt_event_t    ld_event_i,
    input  logic              ld_idle_i,

    output ksv_ntt_bfly_cmd_t bf_cmd_o,
    output logic              bf_cmd_valid_o,
    input  logic              bf_cmd_ready_i,
    input  logic              bf_done_i,
    input  buf_idx_t          bf_done_buffer_i,
    input  logic              bf_idle_i,

    output ksv_ntt_xfer_cmd_t st_cmd_o,
    output logic              st_cmd_valid_o,
    input  logic              st_cmd_ready_i,
    input  logic              st_read_done_i,
    input  buf_idx_t          st_read_done_buffer_i,
    input  logic              st_aw_done_i,
    input  logic              st_acked_i,
    input  ksv_ntt_event_t    st_event_i,
    input  logic              st_idle_i,

    output ksv_ntt_factor_cmd_t tw_ld_cmd_o,
    output logic                tw_ld_cmd_valid_o,
    input  logic                tw_ld_cmd_ready_i,
    output ksv_ntt_factor_cmd_t tw_st_cmd_o,
    output logic                tw_st_cmd_valid_o,
    input  logic                tw_st_cmd_ready_i,
    input  logic                tw_table_ready_i,
    input  logic                tw_idle_i,
    input  logic                scale_idle_i,
    output logic                abandon_o,
    output logic                perf_tile_wait_o
);

  localparam int unsigned TileLog = Cfg.TileLog;
  localparam int unsigned TileBits = (Cfg.MaxLog > Cfg.TileLog) ? Cfg.MaxLog - Cfg.TileLog : 1;
  localparam int unsigned OpenBits = 12;  // loaded tiles not yet acknowledged

  typedef logic [OpenBits-1:0] open_t;
  typedef logic [PassBits+VectorBits-1:0] rank_t;

  // CONFIGURATION CHECKS
  if (Cfg.TileLog < 3 || Cfg.TileLog > MaxTileLog) begin : gen_bad_tile_log
    $error("TileLog must lie from 3 to %0d", MaxTileLog);
  end
  if ((Cfg.MaxLog + Cfg.TileLog - 2) / (Cfg.TileLog - 1) > MaxPasses) begin : gen_bad_max_log
    $error("MaxLog %0d needs more than %0d passes", Cfg.MaxLog, MaxPasses);
  end
  if (Cfg.MaxLog >= (1 << LogBits)) begin : gen_bad_log_bits
    $error("MaxLog does not fit the log_n field");
  end

  typedef enum logic [1:0] {
    StIdle,
    StCheck,
    StRun,
    StRecord
  } state_e;

  // SPLIT TABLE
  typedef ksv_ntt_split_t [Cfg.MaxLog:0] split_table_t;

  function automatic split_table_t build_split_table();
    split_table_t table_out;
    for (int unsigned k = 0; k <= Cfg.MaxLog; k++) begin
      table_out[k] = ntt_split(k, TileLog);
    end
    return table_out;
  endfunction

  localparam split_table_t SplitTable = build_split_table();

  // JOB REGISTERS
  state_e        state_q;
  ksv_ntt_job_t  job_q;
  ksv_ntt_plan_t plan_q;
  logic          start_q;
  logic          take_job;
  logic          live;
  logic          record_now;
  logic          bad_desc;
  logic          log_in_range;
  log_t          log_n;
  logic          single;

  assign take_job = (state_q == StIdle) && job_valid_i;
  assign live = (state_q == StRun) && !start_q;
  assign log_n = job_q.desc.log_n;
  assign log_in_range = (log_n != '0) && (32'(log_n) <= Cfg.MaxLog);
  assign single = (32'(log_n) <= TileLog);

  assign bad_desc = !log_in_range || (job_q.desc.num_vectors == '0)
      || (job_q.desc.src_base[5:0] != '0) || (job_q.desc.dst_base[5:0] != '0)
      || (job_q.desc.scratch_base[5:0] != '0) || (job_q.desc.stride[5:0] != '0)
      || (32'(job_q.desc.context_idx) >= Cfg.NumContexts);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (take_job) begin
      job_q <= job_i;
    end
  end

  // TILE ORDER CONSTANTS
  vector_t vector_step_q;
  logic [TileBits-1:0] tile_last_q;
  open_t barrier_open_q;  // loaded tiles that may lack their ack at a barrier
  logic [LogBits-1:0] extra_log;
  logic [TileBits:0] tiles_per_vector;
  logic [VectorBits+TileBits-1:0] barrier_span;

  assign extra_log        = single ? '0 : log_n - LogBits'(TileLog);
  assign tiles_per_vector = (TileBits + 1)'(1) << extra_log;
  assign barrier_span     = (VectorBits + TileBits)'(job_q.desc.num_vectors - 1'b1) << extra_log;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q         <= '0;
      vector_step_q  <= '0;
      tile_last_q    <= '0;
      barrier_open_q <= '0;
    end else if (state_q == StCheck) begin
      plan_q.log_n        <= log_n;
      plan_q.split        <= log_in_range ? SplitTable[log_n] : '0;
      plan_q.num_vectors  <= job_q.desc.num_vectors;
      plan_q.prescale_en  <= job_q.desc.prescale_en;
      plan_q.postscale_en <= job_q.desc.postscale_en;
      vector_step_q       <= single ? vector_t'(1) << (LogBits'(TileLog) - log_n) : vector_t'(1);
      tile_last_q         <= TileBits'(tiles_per_vector - 1'b1);
      barrier_open_q      <= (barrier_span >> OpenBits) != '0 ? '1 : open_t'(barrier_span);
    end
  end

  // TILE GENERATOR
  logic                gen_valid;
  logic                gen_take;
  ksv_ntt_xfer_cmd_t   gen_ld;
  ksv_ntt_xfer_cmd_t   gen_st;
  ksv_ntt_bfly_cmd_t   gen_bf;
  logic                gen_ld_factor;
  ksv_ntt_factor_cmd_t gen_ld_factor_cmd;
  logic                gen_st_factor;
  ksv_ntt_factor_cmd_t gen_st_factor_cmd;
  logic                gen_barrier;
  logic                gen_end;

  ksv_ntt_seq_gen #(
      .Cfg(Cfg)
  ) u_gen (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_i          (job_q),
      .plan_i         (plan_q),
      .start_i        (start_q),
      .stop_i         (record_now),
      .vector_step_i  (vector_step_q),
      .tile_last_i    (tile_last_q),
      .tile_valid_o   (gen_valid),
      .tile_take_i    (gen_take),
      .ld_cmd_o       (gen_ld),
      .st_cmd_o       (gen_st),
      .bf_cmd_o       (gen_bf),
      .ld_factor_o    (gen_ld_factor),
      .ld_factor_cmd_o(gen_ld_factor_cmd),
      .st_factor_o    (gen_st_factor),
      .st_factor_cmd_o(gen_st_factor_cmd),
      .barrier_o      (gen_barrier),
      .end_o          (gen_end)
  );

  // STORED TILES
  pass_t   stored_pass;
  vector_t stored_vector;
  logic    all_stored;

  /* verilator lint_off PINCONNECTEMPTY */
  ksv_ntt_seq_order #(
      .TileBits(TileBits)
  ) u_stored (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_q),
      .advance_i    (st_aw_done_i && (state_q == StRun)),
      .num_passes_i (plan_q.split.num_passes),
      .num_vectors_i(plan_q.num_vectors),
      .vector_step_i(vector_step_q),
      .tile_last_i  (tile_last_q),
      .pass_o       (stored_pass),
      .vector_o     (stored_vector),
      .tile_o       (),
      .group_o      (),
      .vector_last_o(),
      .pass_last_o  (),
      .job_last_o   (),
      .end_o        (all_stored)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // EVENTS
  // abort_i comes in its event cycle and the unit events one cycle later, so the abort is
  // delayed to meet them. An abort before the job is live is held until it is.
  logic            abort_q;
  logic            abort_hold_q;
  logic            event_seen_q;
  logic            ld_candidate;
  logic            st_candidate;
  logic            abort_candidate;
  rank_t           ld_rank;
  rank_t           st_rank;
  rank_t           abort_rank;
  logic            pick_ld;
  logic            pick_st;
  logic            pick_abort;
  logic            event_now;
  ksv_ntt_record_t event_record;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q      <= 1'b0;
      abort_hold_q <= 1'b0;
    end else begin
      abort_q      <= abort_i && ((state_q == StCheck) || (state_q == StRun));
      abort_hold_q <= (abort_q || abort_hold_q) && ((state_q == StCheck) || start_q);
    end
  end

  assign ld_candidate = ld_event_i.valid;
  assign st_candidate = st_event_i.valid;
  assign abort_candidate = (abort_q || abort_hold_q) && live && !all_stored;
  assign ld_rank = {ld_event_i.pass, ld_event_i.vector};
  assign st_rank = {st_event_i.pass, st_event_i.vector};
  assign abort_rank = {stored_pass, stored_vector};

  // Rank by pass and vector, then read, write, abort
  assign pick_ld    = ld_candidate && (!st_candidate || (ld_rank <= st_rank))
                   && (!abort_candidate || (ld_rank <= abort_rank));
  assign pick_st = st_candidate && !pick_ld && (!abort_candidate || (st_rank <= abort_rank));
  assign pick_abort = abort_candidate && !pick_ld && !pick_st;
  assign event_now = live && !event_seen_q && (pick_ld || pick_st || pick_abort);

  always_comb begin
    event_record        = '0;
    event_record.job_id = job_q.desc.job_id;
    if (pick_ld) begin
      event_record.status = ld_event_i.code;
      event_record.resp   = ld_event_i.resp;
      event_record.pass   = ld_event_i.pass;
      event_record.vector = ld_event_i.vector;
    end else if (pick_st) begin
      event_record.status = st_event_i.code;
      event_record.resp   = st_event_i.resp;
      event_record.pass   = st_event_i.pass;
      event_record.vector = st_event_i.vector;
    end else begin
      event_record.status = NttStatusAborted;
      event_record.pass   = stored_pass;
      event_record.vector = stored_vector;
    end
  end

  // BUFFER PHASES
  buf_phase_e [NumBuffers-1:0] phase_q;
  shape_t     [NumBuffers-1:0] log_cols_q;
  logic       [NumBuffers-1:0] bf_sent_q;  // compute command issued, lanes not done
  logic       [NumBuffers-1:0] st_sent_q;  // store command issued, reads not done
  buf_idx_t                    load_ptr_q;
  buf_idx_t                    compute_ptr_q;
  buf_idx_t                    store_ptr_q;
  logic                        can_issue;
  logic                        ld_issue;
  logic                        bf_issue;
  logic                        st_issue;
  logic                        barrier_clear;
  open_t                       open_q;

  function automatic buf_idx_t next_buffer(buf_idx_t index);
    return (index == buf_idx_t'(NumBuffers - 1)) ? '0 : index + 1'b1;
  endfunction

  assign can_issue = live && !event_seen_q && !event_now;
  assign barrier_clear = !gen_barrier || (open_q <= barrier_open_q);
  assign ld_issue      = can_issue && gen_valid && (phase_q[load_ptr_q] == BufFree)
                      && !ld_cmd_valid_o && !tw_ld_cmd_valid_o && barrier_clear;
  // A unit may take the commands of all three buffers before its first done, so a pointer can
  // come back to a buffer whose command has gone. The sent flags hold it there.
  assign bf_issue      = can_issue && (phase_q[compute_ptr_q] == BufCompute)
                      && !bf_sent_q[compute_ptr_q] && !bf_cmd_valid_o && tw_table_ready_i;
  assign st_issue      = can_issue && (phase_q[store_ptr_q] == BufStore)
                      && !st_sent_q[store_ptr_q] && !st_cmd_valid_o && !tw_st_cmd_valid_o;
  assign gen_take = ld_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q    <= {NumBuffers{BufFree}};
      log_cols_q <= '0;
      bf_sent_q  <= '0;
      st_sent_q  <= '0;
    end else if (record_now || start_q) begin
      phase_q   <= {NumBuffers{BufFree}};
      bf_sent_q <= '0;
      st_sent_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        if (bf_issue && (compute_ptr_q == buf_idx_t'(b))) begin
          bf_sent_q[b] <= 1'b1;
        end else if (phase_q[b] != BufCompute) begin
          bf_sent_q[b] <= 1'b0;
        end
        if (st_issue && (store_ptr_q == buf_idx_t'(b))) begin
          st_sent_q[b] <= 1'b1;
        end else if (phase_q[b] != BufStore) begin
          st_sent_q[b] <= 1'b0;
        end

        if (ld_issue && (load_ptr_q == buf_idx_t'(b))) begin
          phase_q[b]    <= BufLoad;
          log_cols_q[b] <= gen_ld.log_cols;
        end else if (ld_done_i && (ld_done_buffer_i == buf_idx_t'(b))
                     && (phase_q[b] == BufLoad)) begin
          phase_q[b] <= BufCompute;
        end else if (bf_done_i && (bf_done_buffer_i == buf_idx_t'(b))
                     && (phase_q[b] == BufCompute)) begin
          phase_q[b] <= BufStore;
        end else if (st_read_done_i && (st_read_done_buffer_i == buf_idx_t'(b))
                     && (phase_q[b] == BufStore)) begin
          phase_q[b] <= BufFree;
        end
      end
    end
  end

  assign buf_phase_o    = phase_q;
  assign buf_log_cols_o = log_cols_q;

  // TILE DATA PER BUFFER
  ksv_ntt_bfly_cmd_t   [NumBuffers-1:0] tile_bf_q;
  ksv_ntt_xfer_cmd_t   [NumBuffers-1:0] tile_st_q;
  logic                [NumBuffers-1:0] tile_st_factor_q;
  ksv_ntt_factor_cmd_t [NumBuffers-1:0] tile_st_factor_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_bf_q            <= '0;
      tile_st_q            <= '0;
      tile_st_factor_q     <= '0;
      tile_st_factor_cmd_q <= '0;
    end else if (ld_issue) begin
      tile_bf_q[load_ptr_q]            <= gen_bf;
      tile_bf_q[load_ptr_q].buffer     <= load_ptr_q;
      tile_st_q[load_ptr_q]            <= gen_st;
      tile_st_q[load_ptr_q].buffer     <= load_ptr_q;
      tile_st_factor_q[load_ptr_q]     <= gen_st_factor;
      tile_st_factor_cmd_q[load_ptr_q] <= gen_st_factor_cmd;
    end
  end

  // COMMANDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_cmd_o          <= '0;
      ld_cmd_valid_o    <= 1'b0;
      tw_ld_cmd_o       <= '0;
      tw_ld_cmd_valid_o <= 1'b0;
      bf_cmd_o          <= '0;
      bf_cmd_valid_o    <= 1'b0;
      st_cmd_o          <= '0;
      st_cmd_valid_o    <= 1'b0;
      tw_st_cmd_o       <= '0;
      tw_st_cmd_valid_o <= 1'b0;
    end else if (event_now || (state_q != StRun)) begin
      ld_cmd_valid_o    <= 1'b0;
      tw_ld_cmd_valid_o <= 1'b0;
      bf_cmd_valid_o    <= 1'b0;
      st_cmd_valid_o    <= 1'b0;
      tw_st_cmd_valid_o <= 1'b0;
    end else begin
      if (ld_issue) begin
        ld_cmd_o          <= gen_ld;
        ld_cmd_o.buffer   <= load_ptr_q;
        ld_cmd_valid_o    <= 1'b1;
        tw_ld_cmd_o       <= gen_ld_factor_cmd;
        tw_ld_cmd_valid_o <= gen_ld_factor;
      end else begin
        if (ld_cmd_ready_i) begin
          ld_cmd_valid_o <= 1'b0;
        end
        if (tw_ld_cmd_ready_i) begin
          tw_ld_cmd_valid_o <= 1'b0;
        end
      end

      if (bf_issue) begin
        bf_cmd_o       <= tile_bf_q[compute_ptr_q];
        bf_cmd_valid_o <= 1'b1;
      end else if (bf_cmd_ready_i) begin
        bf_cmd_valid_o <= 1'b0;
      end

      if (st_issue) begin
        st_cmd_o          <= tile_st_q[store_ptr_q];
        st_cmd_valid_o    <= 1'b1;
        tw_st_cmd_o       <= tile_st_factor_cmd_q[store_ptr_q];
        tw_st_cmd_valid_o <= tile_st_factor_q[store_ptr_q];
      end else begin
        if (st_cmd_ready_i) begin
          st_cmd_valid_o <= 1'b0;
        end
        if (tw_st_cmd_ready_i) begin
          tw_st_cmd_valid_o <= 1'b0;
        end
      end
    end
  end

  // TILE COUNTS
  logic [1:0] lane_tiles_q;
  logic       bf_take;

  assign bf_take = bf_cmd_valid_o && bf_cmd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_ptr_q    <= '0;
      compute_ptr_q <= '0;
      store_ptr_q   <= '0;
      open_q        <= '0;
      lane_tiles_q  <= '0;
    end else if (start_q || record_now) begin
      load_ptr_q    <= '0;
      compute_ptr_q <= '0;
      store_ptr_q   <= '0;
      open_q        <= '0;
      lane_tiles_q  <= '0;
    end else begin
      if (ld_issue) begin
        load_ptr_q <= next_buffer(load_ptr_q);
      end
      if (bf_issue) begin
        compute_ptr_q <= next_buffer(compute_ptr_q);
      end
      if (st_issue) begin
        store_ptr_q <= next_buffer(store_ptr_q);
      end
      open_q       <= open_q + open_t'(ld_issue) - open_t'(st_acked_i);
      lane_tiles_q <= lane_tiles_q + 2'(bf_take) - 2'(bf_done_i);
    end
  end

  // COMPLETION
  // The record waits for two idle cycles in a row, so an event of the last cycle of work
  // has reached the ranking before it.
  logic            all_idle;
  logic            finished;
  logic            idle_run_q;
  ksv_ntt_record_t record_q;
  logic            all_acked;

  assign all_idle   = ld_idle_i && bf_idle_i && st_idle_i && tw_idle_i && scale_idle_i;
  assign all_acked  = gen_end && (open_q == '0);
  assign finished   = event_seen_q || all_acked;
  assign record_now = live && finished && all_idle && idle_run_q && !event_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_run_q <= 1'b0;
    end else begin
      idle_run_q <= live && finished && all_idle && !record_now;
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      start_q      <= 1'b0;
      event_seen_q <= 1'b0;
      record_q     <= '0;
    end else begin
      start_q <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (take_job) begin
            state_q <= StCheck;
          end
        end
        StCheck: begin
          record_q        <= '0;
          record_q.job_id <= job_q.desc.job_id;
          event_seen_q    <= 1'b0;
          if (bad_desc) begin
            record_q.status <= NttStatusBadDescriptor;
            state_q         <= StRecord;
          end else begin
            start_q <= 1'b1;
            state_q <= StRun;
          end
        end
        StRun: begin
          if (event_now) begin
            event_seen_q <= 1'b1;
            record_q     <= event_record;
          end
          if (record_now) begin
            state_q <= StRecord;
          end
        end
        StRecord: begin
          event_seen_q <= 1'b0;
          state_q      <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // OUTPUTS
  logic job_cycle;
  logic lanes_empty;  // a done follows the tile's last write, so its cycle holds no tile

  assign job_cycle        = take_job || (state_q != StIdle);
  assign job_ready_o      = (state_q == StIdle);
  assign record_o         = record_q;
  assign record_valid_o   = (state_q == StRecord);
  assign job_o            = job_q;
  assign plan_o           = plan_q;
  assign job_start_o      = start_q;
  assign abandon_o        = event_seen_q;
  assign lanes_empty      = (lane_tiles_q == 2'(bf_done_i));
  assign perf_tile_wait_o = job_cycle && (lanes_empty || (event_seen_q && bf_idle_i));

  // ASSERTIONS
`ifndef SYNTHESIS
  // Commands hold until taken
  property p_hold(logic valid, logic ready, logic [$bits(
ksv_ntt_xfer_cmd_t
)-1:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready && !event_now |=> valid && $stable(
        payload
    );
  endproperty
  assert property (p_hold(ld_cmd_valid_o, ld_cmd_ready_i, $bits(ksv_ntt_xfer_cmd_t)'(ld_cmd_o)));
  assert property (p_hold(st_cmd_valid_o, st_cmd_ready_i, $bits(ksv_ntt_xfer_cmd_t)'(st_cmd_o)));
  assert property (p_hold(bf_cmd_valid_o, bf_cmd_ready_i, $bits(ksv_ntt_xfer_cmd_t)'(bf_cmd_o)));
  assert property (p_hold(
      tw_ld_cmd_valid_o, tw_ld_cmd_ready_i, $bits(ksv_ntt_xfer_cmd_t)'(tw_ld_cmd_o)
  ));
  assert property (p_hold(
      tw_st_cmd_valid_o, tw_st_cmd_ready_i, $bits(ksv_ntt_xfer_cmd_t)'(tw_st_cmd_o)
  ));

  property p_job_hold;
    @(posedge clk_i) disable iff (!rst_ni) job_valid_i && !job_ready_o |=> job_valid_i;
  endproperty
  assert property (p_job_hold);

  // Commands follow buffer phases
  property p_ld_phase;
    @(posedge clk_i) disable iff (!rst_ni) ld_cmd_valid_o |-> phase_q[ld_cmd_o.buffer] == BufLoad;
  endproperty
  assert property (p_ld_phase);

  property p_bf_phase;
    @(posedge clk_i) disable iff (!rst_ni)
        bf_cmd_valid_o |-> phase_q[bf_cmd_o.buffer] == BufCompute;
  endproperty
  assert property (p_bf_phase);

  property p_st_phase;
    @(posedge clk_i) disable iff (!rst_ni) st_cmd_valid_o |-> phase_q[st_cmd_o.buffer] == BufStore;
  endproperty
  assert property (p_st_phase);

  // Done reports follow buffer phases
  property p_ld_done_phase;
    @(posedge clk_i) disable iff (!rst_ni) ld_done_i |-> phase_q[ld_done_buffer_i] == BufLoad;
  endproperty
  assert property (p_ld_done_phase);

  property p_bf_done_phase;
    @(posedge clk_i) disable iff (!rst_ni) bf_done_i |-> phase_q[bf_done_buffer_i] == BufCompute;
  endproperty
  assert property (p_bf_done_phase);

  property p_st_done_phase;
    @(posedge clk_i) disable iff (!rst_ni)
        st_read_done_i |-> phase_q[st_read_done_buffer_i] == BufStore;
  endproperty
  assert property (p_st_done_phase);

  // Phases step forward or free
  for (genvar b = 0; b < NumBuffers; b++) begin : gen_phase_check
    property p_phase_step;
      @(posedge clk_i) disable iff (!rst_ni) phase_q[b] != $past(
          phase_q[b]
      ) |-> (phase_q[b] == BufFree) || (phase_q[b] == buf_phase_e'($past(
          phase_q[b]
      ) + 2'd1));
    endproperty
    assert property (p_phase_step);

    property p_phase_known;
      @(posedge clk_i) disable iff (!rst_ni) !$isunknown(
          phase_q[b]
      );
    endproperty
    assert property (p_phase_known);
  end

  // Barrier on the acked tile count
  longint unsigned acked_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acked_total <= 0;
    end else if (start_q) begin
      acked_total <= 0;
    end else if (st_acked_i) begin
      acked_total <= acked_total + 1;
    end
  end

  property p_barrier;
    @(posedge clk_i) disable iff (!rst_ni) ld_issue && gen_barrier |->
        acked_total >= (longint'(gen_ld.pass) - 1) * longint'(plan_q.num_vectors)
        * (longint'(tile_last_q) + 1) + (longint'(gen_ld.vector) + 1) * (longint'(tile_last_q) + 1);
  endproperty
  assert property (p_barrier);

  // Quiet after the first event
  property p_quiet_after_event;
    @(posedge clk_i) disable iff (!rst_ni) abandon_o |->
        !ld_cmd_valid_o && !bf_cmd_valid_o && !st_cmd_valid_o && !tw_ld_cmd_valid_o
        && !tw_st_cmd_valid_o;
  endproperty
  assert property (p_quiet_after_event);

  property p_start_idle;
    @(posedge clk_i) disable iff (!rst_ni) job_start_o |-> all_idle && (phase_q == '0);
  endproperty
  assert property (p_start_idle);

  property p_record_idle;
    @(posedge clk_i) disable iff (!rst_ni) record_valid_o |-> all_idle && !ld_cmd_valid_o
        && !bf_cmd_valid_o && !st_cmd_valid_o;
  endproperty
  assert property (p_record_idle);

  // Buffers free at a normal end
  property p_record_free;
    @(posedge clk_i) disable iff (!rst_ni) record_now && !event_seen_q |-> (phase_q == '0);
  endproperty
  assert property (p_record_free);

  property p_open_no_wrap;
    @(posedge clk_i) disable iff (!rst_ni) (state_q == StRun) |->
        !(st_acked_i && !ld_issue && (open_q == '0)) && !(ld_issue && (open_q == '1));
  endproperty
  assert property (p_open_no_wrap);

  property p_lanes_no_wrap;
    @(posedge clk_i) disable iff (!rst_ni)
        !(bf_done_i && !bf_take && (lane_tiles_q == '0)) && !(bf_take && (lane_tiles_q == '1));
  endproperty
  assert property (p_lanes_no_wrap);

  // Abort only during a job
  property p_abort_in_job;
    @(posedge clk_i) disable iff (!rst_ni) abort_i |-> (state_q != StIdle);
  endproperty
  assert property (p_abort_in_job);
`endif

endmodule
