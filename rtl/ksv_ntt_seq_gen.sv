// Tile command generator of the NTT sequencer, one tile ahead of the load issue.
module ksv_ntt_seq_gen
  import ksv_ntt_pkg::*;
#(
    parameter ksv_ntt_cfg_t Cfg = KsvNttCfg,
    localparam int unsigned TileBits = (Cfg.MaxLog > Cfg.TileLog) ? Cfg.MaxLog - Cfg.TileLog : 1
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */  // addresses, flags and k only
    input ksv_ntt_job_t                 job_i,
    input ksv_ntt_plan_t                plan_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         start_i,
    input logic                         stop_i,         // the job has ended
    input vector_t                      vector_step_i,
    input logic          [TileBits-1:0] tile_last_i,

    output logic                tile_valid_o,
    input  logic                tile_take_i,
    output ksv_ntt_xfer_cmd_t   ld_cmd_o,
    output ksv_ntt_xfer_cmd_t   st_cmd_o,
    output ksv_ntt_bfly_cmd_t   bf_cmd_o,
    output logic                ld_factor_o,
    output ksv_ntt_factor_cmd_t ld_factor_cmd_o,
    output logic                st_factor_o,
    output ksv_ntt_factor_cmd_t st_factor_cmd_o,
    output logic                barrier_o,        // first tile of a vector after pass 0
    output logic                end_o             // every tile of the job has been taken
);

  localparam int unsigned TileLog = Cfg.TileLog;
  localparam int unsigned OffBits = Cfg.MaxLog + 1;  // element offsets, with room for 2^k
  localparam int unsigned ShiftBits = AddrBits + MaxTileLog;

  typedef logic [OffBits-1:0] offset_t;
  typedef logic [LogBits-1:0] span_t;

  function automatic shape_t ceil_log2(vector_t value);
    vector_t below;
    shape_t  result;
    below  = value - 1'b1;
    result = '0;
    for (int unsigned i = 0; i < VectorBits; i++) begin
      if (below[i]) begin
        result = shape_t'(i + 1);
      end
    end
    return result;
  endfunction

  // ORDER
  logic                   fill;
  pass_t                  pass;
  vector_t                vector;
  logic    [TileBits-1:0] tile;
  vector_t                group;
  logic                   vector_last;
  logic                   pass_last;
  logic                   job_last;
  logic                   order_end;

  ksv_ntt_seq_order #(
      .TileBits(TileBits)
  ) u_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .advance_i    (fill),
      .num_passes_i (plan_i.split.num_passes),
      .num_vectors_i(plan_i.num_vectors),
      .vector_step_i(vector_step_i),
      .tile_last_i  (tile_last_i),
      .pass_o       (pass),
      .vector_o     (vector),
      .tile_o       (tile),
      .group_o      (group),
      .vector_last_o(vector_last),
      .pass_last_o  (pass_last),
      .job_last_o   (job_last),
      .end_o        (order_end)
  );

  // JOB CONSTANTS
  // In a single pass a tile advances the vector bases by 2^(T - k) strides, which can pass 2^64.
  logic                  single;
  span_t                 pack_log;
  logic  [ShiftBits-1:0] pack_step;
  addr_t                 vec_step_q;
  logic                  vec_step_ovf_q;

  assign single    = (plan_i.split.num_passes == 3'd1);
  assign pack_log  = span_t'(TileLog) - plan_i.log_n;
  assign pack_step = ShiftBits'(job_i.desc.stride) << pack_log;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_step_q     <= '0;
      vec_step_ovf_q <= 1'b0;
    end else if (start_i) begin
      vec_step_q     <= single ? pack_step[AddrBits-1:0] : job_i.desc.stride;
      vec_step_ovf_q <= single && (pack_step[ShiftBits-1:AddrBits] != '0);
    end
  end

  // PASS CONSTANTS
  // log R_p for every p, with log R_P = 0
  span_t [MaxPasses:0] log_r;
  span_t               log_m;
  span_t               log_cols;
  logic                first_pass;
  logic                last_pass;

  always_comb begin
    log_r[MaxPasses] = '0;
    for (int p = MaxPasses - 1; p >= 0; p--) begin
      log_r[p] = log_r[p+1] + span_t'(plan_i.split.pass_log[p]);
    end
  end

  assign log_m      = span_t'(plan_i.split.pass_log[pass]);
  assign log_cols   = span_t'(TileLog) - log_m;
  assign first_pass = (pass == '0);
  assign last_pass  = (3'(pass) == plan_i.split.num_passes - 3'd1);

  logic         setup_q;
  logic         pos_valid_q;
  logic         pc_single_q;
  logic         pc_last_q;
  shape_t       pc_rows_q;
  shape_t       pc_cols_q;
  shape_t       pc_tw_shift_q;
  offset_t      pc_step0_q;
  offset_t      pc_wrap0_q;
  offset_t      pc_step1_q;
  offset_t      pc_wrap1_q;
  offset_t      pc_step2_q;
  offset_t      pc_lin_step_q;
  addr_t        pc_ld_stride_q;
  addr_t        pc_st_stride_q;
  count_t       pc_ld_segs_q;
  count_t       pc_st_segs_q;
  shape_t       pc_ld_seg_log_q;
  shape_t       pc_st_seg_log_q;
  logic         pc_ld_column_q;
  logic         pc_ld_factor_q;
  logic         pc_st_factor_q;
  factor_kind_e pc_st_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_single_q     <= 1'b0;
      pc_last_q       <= 1'b0;
      pc_rows_q       <= '0;
      pc_cols_q       <= '0;
      pc_tw_shift_q   <= '0;
      pc_step0_q      <= '0;
      pc_wrap0_q      <= '0;
      pc_step1_q      <= '0;
      pc_wrap1_q      <= '0;
      pc_step2_q      <= '0;
      pc_lin_step_q   <= '0;
      pc_ld_stride_q  <= '0;
      pc_st_stride_q  <= '0;
      pc_ld_segs_q    <= '0;
      pc_st_segs_q    <= '0;
      pc_ld_seg_log_q <= '0;
      pc_st_seg_log_q <= '0;
      pc_ld_column_q  <= 1'b0;
      pc_ld_factor_q  <= 1'b0;
      pc_st_factor_q  <= 1'b0;
      pc_st_kind_q    <= FactorPost;
    end else if (setup_q) begin
      pc_single_q    <= single;
      pc_last_q      <= last_pass;
      pc_ld_factor_q <= first_pass && plan_i.prescale_en;
      pc_step2_q     <= '0;
      pc_lin_step_q  <= '0;
      if (single) begin
        // Shapes that depend on the group come from the order counter per tile
        pc_rows_q       <= shape_t'(plan_i.log_n);
        pc_cols_q       <= '0;
        pc_tw_shift_q   <= '0;
        pc_step0_q      <= '0;
        pc_wrap0_q      <= '0;
        pc_step1_q      <= '0;
        pc_wrap1_q      <= '0;
        pc_ld_stride_q  <= job_i.desc.stride;
        pc_st_stride_q  <= job_i.desc.stride;
        pc_ld_segs_q    <= '0;
        pc_st_segs_q    <= '0;
        pc_ld_seg_log_q <= shape_t'(plan_i.log_n);
        pc_st_seg_log_q <= shape_t'(plan_i.log_n);
        pc_ld_column_q  <= 1'b1;
        pc_st_factor_q  <= plan_i.postscale_en;
        pc_st_kind_q    <= FactorPost;
      end else if (!last_pass) begin
        // Column pass: tile t is column block t mod C of sub-problem t / C
        pc_rows_q       <= shape_t'(log_m);
        pc_cols_q       <= shape_t'(log_cols);
        pc_tw_shift_q   <= shape_t'(span_t'(plan_i.split.pass_log[0]) - log_m);
        pc_step0_q      <= offset_t'(1) << log_cols;
        pc_wrap0_q      <= offset_t'(1) << log_r[pass+1];
        pc_step1_q      <= offset_t'(1) << log_r[pass];
        pc_wrap1_q      <= offset_t'(1) << plan_i.log_n;
        pc_ld_stride_q  <= addr_t'(ElemBytes) << log_r[pass+1];
        pc_st_stride_q  <= addr_t'(ElemBytes) << log_r[pass+1];
        pc_ld_segs_q    <= count_t'(1) << log_m;
        pc_st_segs_q    <= count_t'(1) << log_m;
        pc_ld_seg_log_q <= shape_t'(log_cols);
        pc_st_seg_log_q <= shape_t'(log_cols);
        pc_ld_column_q  <= 1'b0;
        pc_st_factor_q  <= 1'b1;
        pc_st_kind_q    <= FactorInter;
      end else begin
        // Last pass: tile t = q + (N_0 / B) * (k_1 + N_1 * k_2), one offset field per digit
        pc_rows_q       <= shape_t'(log_m);
        pc_cols_q       <= shape_t'(log_cols);
        pc_tw_shift_q   <= shape_t'(span_t'(plan_i.split.pass_log[0]) - log_m);
        pc_step0_q      <= offset_t'(1) << (log_r[1] + log_cols);
        pc_wrap0_q      <= offset_t'(1) << plan_i.log_n;
        pc_step1_q      <= offset_t'(1) << log_r[2];
        pc_wrap1_q      <= offset_t'(1) << log_r[1];
        pc_step2_q      <= offset_t'(1) << log_r[3];
        pc_lin_step_q   <= offset_t'(1) << log_cols;
        pc_ld_stride_q  <= addr_t'(ElemBytes) << log_r[1];
        pc_st_stride_q  <= addr_t'(ElemBytes) << (plan_i.log_n - log_m);
        pc_ld_segs_q    <= count_t'(1) << log_cols;
        pc_st_segs_q    <= count_t'(1) << log_m;
        pc_ld_seg_log_q <= shape_t'(log_m);
        pc_st_seg_log_q <= shape_t'(log_cols);
        pc_ld_column_q  <= 1'b1;
        pc_st_factor_q  <= plan_i.postscale_en;
        pc_st_kind_q    <= FactorPost;
      end
    end
  end

  // POSITION
  // Tile offsets are element offsets inside the vector's region. The digit fields occupy
  // disjoint bits, so they combine by OR.
  offset_t field0_q;
  offset_t field1_q;
  offset_t field2_q;
  offset_t linear_q;
  addr_t   ld_vec_q;
  addr_t   st_vec_q;
  logic    ld_vec_carry_q;
  logic    st_vec_carry_q;
  offset_t field0_next;
  offset_t field1_next;
  logic    wrap0;
  logic    wrap1;
  logic    ld_vec_cout;
  logic    st_vec_cout;
  addr_t   ld_vec_next;
  addr_t   st_vec_next;
  addr_t   ld_region;
  addr_t   st_region;

  assign field0_next                = field0_q + pc_step0_q;
  assign field1_next                = field1_q + pc_step1_q;
  assign wrap0                      = (field0_next & pc_wrap0_q) != '0;
  assign wrap1                      = (field1_next & pc_wrap1_q) != '0;
  assign {ld_vec_cout, ld_vec_next} = {1'b0, ld_vec_q} + {1'b0, vec_step_q};
  assign {st_vec_cout, st_vec_next} = {1'b0, st_vec_q} + {1'b0, vec_step_q};

  assign ld_region                  = first_pass ? job_i.desc.src_base : job_i.desc.scratch_base;
  assign st_region                  = last_pass ? job_i.desc.dst_base : job_i.desc.scratch_base;

  assign fill                       = pos_valid_q && (!tile_valid_o || tile_take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q        <= 1'b0;
      pos_valid_q    <= 1'b0;
      field0_q       <= '0;
      field1_q       <= '0;
      field2_q       <= '0;
      linear_q       <= '0;
      ld_vec_q       <= '0;
      st_vec_q       <= '0;
      ld_vec_carry_q <= 1'b0;
      st_vec_carry_q <= 1'b0;
    end else if (start_i) begin
      setup_q     <= 1'b1;
      pos_valid_q <= 1'b0;
    end else if (stop_i) begin
      setup_q     <= 1'b0;
      pos_valid_q <= 1'b0;
    end else if (setup_q) begin
      setup_q        <= 1'b0;
      pos_valid_q    <= 1'b1;
      field0_q       <= '0;
      field1_q       <= '0;
      field2_q       <= '0;
      linear_q       <= '0;
      ld_vec_q       <= ld_region;
      st_vec_q       <= st_region;
      ld_vec_carry_q <= 1'b0;
      st_vec_carry_q <= 1'b0;
    end else if (fill) begin
      if (job_last) begin
        pos_valid_q <= 1'b0;
      end else if (pass_last) begin
        pos_valid_q <= 1'b0;
        setup_q     <= 1'b1;
      end else if (vector_last) begin
        field0_q       <= '0;
        field1_q       <= '0;
        field2_q       <= '0;
        linear_q       <= '0;
        ld_vec_q       <= ld_vec_next;
        st_vec_q       <= st_vec_next;
        ld_vec_carry_q <= ld_vec_carry_q || ld_vec_cout || vec_step_ovf_q;
        st_vec_carry_q <= st_vec_carry_q || st_vec_cout || vec_step_ovf_q;
      end else begin
        linear_q <= linear_q + pc_lin_step_q;
        if (!wrap0) begin
          field0_q <= field0_next;
        end else begin
          field0_q <= '0;
          if (!wrap1) begin
            field1_q <= field1_next;
          end else begin
            field1_q <= '0;
            field2_q <= field2_q + pc_step2_q;
          end
        end
      end
    end
  end

  // TILE COMMANDS
  offset_t             ld_offset;
  offset_t             st_offset;
  addr_t               ld_addr;
  addr_t               st_addr;
  logic                ld_cout;
  logic                st_cout;
  count_t              group_segs;
  shape_t              group_cols;
  logic                vector_first;
  ksv_ntt_xfer_cmd_t   ld_next;
  ksv_ntt_xfer_cmd_t   st_next;
  ksv_ntt_bfly_cmd_t   bf_next;
  ksv_ntt_factor_cmd_t ld_factor_next;
  ksv_ntt_factor_cmd_t st_factor_next;

  assign ld_offset = field0_q | field1_q | field2_q;
  assign st_offset = pc_last_q ? linear_q : ld_offset;
  assign {ld_cout, ld_addr} = {1'b0, ld_vec_q} + (65'(ld_offset) << $clog2(ElemBytes));
  assign {st_cout, st_addr} = {1'b0, st_vec_q} + (65'(st_offset) << $clog2(ElemBytes));
  assign group_segs = count_t'(group);
  assign group_cols = ceil_log2(group);
  assign vector_first = (tile == '0);

  always_comb begin
    ld_next                 = '0;
    ld_next.pass            = pass;
    ld_next.vector          = vector;
    ld_next.per_vector      = pc_single_q;
    ld_next.seg_addr        = ld_addr;
    ld_next.addr_carry      = ld_vec_carry_q || ld_cout;
    ld_next.seg_stride      = pc_ld_stride_q;
    ld_next.num_segs        = pc_single_q ? group_segs : pc_ld_segs_q;
    ld_next.seg_log         = pc_ld_seg_log_q;
    ld_next.column_layout   = pc_ld_column_q;
    ld_next.log_rows        = pc_rows_q;
    ld_next.log_cols        = pc_single_q ? group_cols : pc_cols_q;
    ld_next.factor          = pc_ld_factor_q;
    ld_next.last_tile       = job_last;

    st_next                 = ld_next;
    st_next.seg_addr        = st_addr;
    st_next.addr_carry      = st_vec_carry_q || st_cout;
    st_next.seg_stride      = pc_st_stride_q;
    st_next.num_segs        = pc_single_q ? group_segs : pc_st_segs_q;
    st_next.seg_log         = pc_st_seg_log_q;
    st_next.column_layout   = pc_single_q;
    st_next.factor          = pc_st_factor_q;

    bf_next                 = '0;
    bf_next.log_rows        = pc_rows_q;
    bf_next.log_cols        = ld_next.log_cols;
    bf_next.tw_shift        = pc_tw_shift_q;

    ld_factor_next          = '0;
    ld_factor_next.kind     = FactorPre;
    ld_factor_next.pass     = pass;
    ld_factor_next.num_rows = ld_next.num_segs;
    ld_factor_next.col_log  = ld_next.seg_log;
    ld_factor_next.restart  = vector_first;

    st_factor_next          = '0;
    st_factor_next.kind     = pc_st_kind_q;
    st_factor_next.pass     = pass;
    st_factor_next.num_rows = st_next.num_segs;
    st_factor_next.col_log  = st_next.seg_log;
    st_factor_next.restart  = (pc_st_kind_q == FactorInter) ? (field0_q == '0) : vector_first;
  end

  // SLOT
  logic tile_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_valid_q    <= 1'b0;
      ld_cmd_o        <= '0;
      st_cmd_o        <= '0;
      bf_cmd_o        <= '0;
      ld_factor_o     <= 1'b0;
      ld_factor_cmd_o <= '0;
      st_factor_o     <= 1'b0;
      st_factor_cmd_o <= '0;
      barrier_o       <= 1'b0;
    end else if (start_i || stop_i) begin
      tile_valid_q <= 1'b0;
    end else if (fill) begin
      tile_valid_q    <= 1'b1;
      ld_cmd_o        <= ld_next;
      st_cmd_o        <= st_next;
      bf_cmd_o        <= bf_next;
      ld_factor_o     <= pc_ld_factor_q;
      ld_factor_cmd_o <= ld_factor_next;
      st_factor_o     <= pc_st_factor_q;
      st_factor_cmd_o <= st_factor_next;
      barrier_o       <= !pc_single_q && !first_pass && vector_first;
    end else if (tile_take_i) begin
      tile_valid_q <= 1'b0;
    end
  end

  assign tile_valid_o = tile_valid_q;
  assign end_o        = order_end && !tile_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_take_valid;
    @(posedge clk_i) disable iff (!rst_ni) tile_take_i |-> tile_valid_o;
  endproperty
  assert property (p_take_valid);

  // The digit fields never share a bit
  property p_fields_disjoint;
    @(posedge clk_i) disable iff (!rst_ni) pos_valid_q |->
        ((field0_q & field1_q) == '0) && ((field0_q & field2_q) == '0) && ((field1_q & field2_q) == '0);
  endproperty
  assert property (p_fields_disjoint);

  // Every offset stays inside the vector's N elements
  property p_offset_in_vector;
    @(posedge clk_i) disable iff (!rst_ni) pos_valid_q |->
        ((ld_offset >> plan_i.log_n) == '0) && ((st_offset >> plan_i.log_n) == '0);
  endproperty
  assert property (p_offset_in_vector);

  property p_pass_changes_at_setup;
    @(posedge clk_i) disable iff (!rst_ni) pos_valid_q && !fill && !start_i |=> $stable(
        pass
    );
  endproperty
  assert property (p_pass_changes_at_setup);
`endif

endmodule
