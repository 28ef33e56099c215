// Top level of the NTT engine.
module ksv_ntt_top
  import ksv_ntt_pkg::*;
#(
    parameter ksv_ntt_cfg_t Cfg          = KsvNttCfg,
    parameter type          apb_req_t    = ksv_pkg::apb_req_t,
    parameter type          apb_rsp_t    = ksv_pkg::apb_rsp_t,
    parameter type          axi_rd_req_t = ksv_pkg::axi_rd_req_t,
    parameter type          axi_rd_rsp_t = ksv_pkg::axi_rd_rsp_t,
    parameter type          axi_wr_req_t = ksv_ntt_pkg::axi_wr_req_t,
    parameter type          axi_wr_rsp_t = ksv_ntt_pkg::axi_wr_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    output axi_rd_req_t axi_rd_req_o,
    input  axi_rd_rsp_t axi_rd_rsp_i,

    output axi_wr_req_t axi_wr_req_o,
    input  axi_wr_rsp_t axi_wr_rsp_i
);

  localparam int unsigned T = Cfg.TileLog;
  localparam int unsigned W = Cfg.ElemWidth;
  localparam int unsigned NumLanes = Cfg.NumLanes;
  localparam int unsigned NumPorts = 2 * NumLanes;

  // RESET
  logic rst_n;

  ksv_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // REGISTERS AND SEQUENCER
  ksv_ntt_job_t    regs_job;
  logic            regs_job_valid;
  logic            seq_job_ready;
  logic            abort;
  ksv_ntt_record_t record;
  logic            record_valid;
  ksv_ntt_perf_t   perf;

  ksv_ntt_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .irq_o         (irq_o),
      .job_o         (regs_job),
      .job_valid_o   (regs_job_valid),
      .job_ready_i   (seq_job_ready),
      .abort_o       (abort),
      .record_i      (record),
      .record_valid_i(record_valid),
      .perf_i        (perf)
  );

  ksv_ntt_job_t                         job;
  ksv_ntt_plan_t                        plan;
  logic                                 job_start;
  /* verilator lint_off UNUSEDSIGNAL */  // STATUS.BUSY comes from the hand-off state
  logic                                 seq_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  buf_phase_e          [NumBuffers-1:0] buf_phase;
  shape_t              [NumBuffers-1:0] buf_log_cols;
  logic                                 abandon;

  ksv_ntt_xfer_cmd_t                    ld_cmd;
  logic                                 ld_cmd_valid;
  logic                                 ld_cmd_ready;
  logic                                 ld_done;
  buf_idx_t                             ld_done_buffer;
  ksv_ntt_event_t                       ld_event;
  logic                                 ld_idle;

  ksv_ntt_bfly_cmd_t                    bf_cmd;
  logic                                 bf_cmd_valid;
  logic                                 bf_cmd_ready;
  logic                                 bf_done;
  buf_idx_t                             bf_done_buffer;
  logic                                 bf_idle;

  ksv_ntt_xfer_cmd_t                    st_cmd;
  logic                                 st_cmd_valid;
  logic                                 st_cmd_ready;
  logic                                 st_read_done;
  buf_idx_t                             st_read_done_buffer;
  logic                                 st_aw_done;
  logic                                 st_acked;
  ksv_ntt_event_t                       st_event;
  logic                                 st_idle;

  ksv_ntt_factor_cmd_t                  tw_ld_cmd;
  logic                                 tw_ld_cmd_valid;
  logic                                 tw_ld_cmd_ready;
  ksv_ntt_factor_cmd_t                  tw_st_cmd;
  logic                                 tw_st_cmd_valid;
  logic                                 tw_st_cmd_ready;
  logic                                 tw_table_ready;
  logic                                 tw_idle;
  logic                                 sc_idle;
  logic                                 tile_wait;

  ksv_ntt_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .job_i                (regs_job),
      .job_valid_i          (regs_job_valid),
      .job_ready_o          (seq_job_ready),
      .abort_i              (abort),
      .record_o             (record),
      .record_valid_o       (record_valid),
      .busy_o               (seq_busy),
      .job_o                (job),
      .plan_o               (plan),
      .job_start_o          (job_start),
      .buf_phase_o          (buf_phase),
      .buf_log_cols_o       (buf_log_cols),
      .ld_cmd_o             (ld_cmd),
      .ld_cmd_valid_o       (ld_cmd_valid),
      .ld_cmd_ready_i       (ld_cmd_ready),
      .ld_done_i            (ld_done),
      .ld_done_buffer_i     (ld_done_buffer),
      .ld_event_i           (ld_event),
      .ld_idle_i            (ld_idle),
      .bf_cmd_o             (bf_cmd),
      .bf_cmd_valid_o       (bf_cmd_valid),
      .bf_cmd_ready_i       (bf_cmd_ready),
      .bf_done_i            (bf_done),
      .bf_done_buffer_i     (bf_done_buffer),
      .bf_idle_i            (bf_idle),
      .st_cmd_o             (st_cmd),
      .st_cmd_valid_o       (st_cmd_valid),
      .st_cmd_ready_i       (st_cmd_ready),
      .st_read_done_i       (st_read_done),
      .st_read_done_buffer_i(st_read_done_buffer),
      .st_aw_done_i         (st_aw_done),
      .st_acked_i           (st_acked),
      .st_event_i           (st_event),
      .st_idle_i            (st_idle),
      .tw_ld_cmd_o          (tw_ld_cmd),
      .tw_ld_cmd_valid_o    (tw_ld_cmd_valid),
      .tw_ld_cmd_ready_i    (tw_ld_cmd_ready),
      .tw_st_cmd_o          (tw_st_cmd),
      .tw_st_cmd_valid_o    (tw_st_cmd_valid),
      .tw_st_cmd_ready_i    (tw_st_cmd_ready),
      .tw_table_ready_i     (tw_table_ready),
      .tw_idle_i            (tw_idle),
      .sc_idle_i            (sc_idle),
      .abandon_o            (abandon),
      .perf_tile_wait_o     (tile_wait)
  );

  // Job constants of the datapath
  logic [       W-1:0] modulus;
  logic [NinvBits-1:0] ninv;

  assign modulus = job.ctx.modulus[W-1:0];
  assign ninv    = job.ctx.mont_ninv;

  // TILE BUFFERS
  buf_idx_t                       ld_wr_buffer;
  logic     [         1:0]        ld_wr_en;
  logic     [         1:0][T-1:0] ld_wr_addr;
  logic     [         1:0][W-1:0] ld_wr_data;
  buf_idx_t                       st_rd_buffer;
  logic     [         1:0]        st_rd_en;
  logic     [         1:0][T-1:0] st_rd_addr;
  logic     [         1:0][W-1:0] st_rd_data;
  buf_idx_t                       ln_rd_buffer;
  logic     [NumPorts-1:0]        ln_rd_en;
  logic     [NumPorts-1:0][T-1:0] ln_rd_addr;
  logic     [NumPorts-1:0][W-1:0] ln_rd_data;
  buf_idx_t                       ln_wr_buffer;
  logic     [NumPorts-1:0]        ln_wr_en;
  logic     [NumPorts-1:0][T-1:0] ln_wr_addr;
  logic     [NumPorts-1:0][W-1:0] ln_wr_data;

  ksv_ntt_tile #(
      .Cfg(Cfg)
  ) u_tile (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .buf_phase_i   (buf_phase),
      .buf_log_cols_i(buf_log_cols),
      .ld_wr_buffer_i(ld_wr_buffer),
      .ld_wr_en_i    (ld_wr_en),
      .ld_wr_addr_i  (ld_wr_addr),
      .ld_wr_data_i  (ld_wr_data),
      .st_rd_buffer_i(st_rd_buffer),
      .st_rd_en_i    (st_rd_en),
      .st_rd_addr_i  (st_rd_addr),
      .st_rd_data_o  (st_rd_data),
      .ln_rd_buffer_i(ln_rd_buffer),
      .ln_rd_en_i    (ln_rd_en),
      .ln_rd_addr_i  (ln_rd_addr),
      .ln_rd_data_o  (ln_rd_data),
      .ln_wr_buffer_i(ln_wr_buffer),
      .ln_wr_en_i    (ln_wr_en),
      .ln_wr_addr_i  (ln_wr_addr),
      .ln_wr_data_i  (ln_wr_data)
  );

  // LANES
  logic [NumLanes-1:0]        tw_rd_en;
  logic [NumLanes-1:0][T-2:0] tw_rd_addr;
  logic [NumLanes-1:0][W-1:0] tw_rd_data;
  logic [         1:0]        butterflies;

  ksv_ntt_bfly #(
      .Cfg(Cfg)
  ) u_bfly (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .modulus_i         (modulus),
      .ninv_i            (ninv),
      .cmd_i             (bf_cmd),
      .cmd_valid_i       (bf_cmd_valid),
      .cmd_ready_o       (bf_cmd_ready),
      .done_o            (bf_done),
      .done_buffer_o     (bf_done_buffer),
      .abandon_i         (abandon),
      .idle_o            (bf_idle),
      .ln_rd_buffer_o    (ln_rd_buffer),
      .ln_rd_en_o        (ln_rd_en),
      .ln_rd_addr_o      (ln_rd_addr),
      .ln_rd_data_i      (ln_rd_data),
      .ln_wr_buffer_o    (ln_wr_buffer),
      .ln_wr_en_o        (ln_wr_en),
      .ln_wr_addr_o      (ln_wr_addr),
      .ln_wr_data_o      (ln_wr_data),
      .tw_rd_en_o        (tw_rd_en),
      .tw_rd_addr_o      (tw_rd_addr),
      .tw_rd_data_i      (tw_rd_data),
      .perf_butterflies_o(butterflies)
  );

  // TWIDDLES AND FACTORS
  logic [W-1:0] ld_factor;
  logic         ld_factor_valid;
  logic         ld_factor_ready;
  logic [W-1:0] st_factor;
  logic         st_factor_valid;
  logic         st_factor_ready;

  ksv_ntt_twiddle #(
      .Cfg(Cfg)
  ) u_twiddle (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .job_start_i      (job_start),
      .job_i            (job),
      .plan_i           (plan),
      .table_ready_o    (tw_table_ready),
      .tw_rd_en_i       (tw_rd_en),
      .tw_rd_addr_i     (tw_rd_addr),
      .tw_rd_data_o     (tw_rd_data),
      .ld_cmd_i         (tw_ld_cmd),
      .ld_cmd_valid_i   (tw_ld_cmd_valid),
      .ld_cmd_ready_o   (tw_ld_cmd_ready),
      .ld_factor_o      (ld_factor),
      .ld_factor_valid_o(ld_factor_valid),
      .ld_factor_ready_i(ld_factor_ready),
      .st_cmd_i         (tw_st_cmd),
      .st_cmd_valid_i   (tw_st_cmd_valid),
      .st_cmd_ready_o   (tw_st_cmd_ready),
      .st_factor_o      (st_factor),
      .st_factor_valid_o(st_factor_valid),
      .st_factor_ready_i(st_factor_ready),
      .abandon_i        (abandon),
      .idle_o           (tw_idle)
  );

  logic             [W-1:0] ld_sc_elem;
  ksv_ntt_ld_meta_t         ld_sc_meta;
  logic                     ld_sc_valid;
  logic                     ld_sc_ready;
  logic             [W-1:0] ld_sc_result;
  ksv_ntt_ld_meta_t         ld_sc_result_meta;
  logic                     ld_sc_result_valid;
  logic                     ld_sc_result_ready;
  logic             [W-1:0] st_sc_elem;
  ksv_ntt_st_meta_t         st_sc_meta;
  logic                     st_sc_valid;
  logic                     st_sc_ready;
  logic             [W-1:0] st_sc_result;
  ksv_ntt_st_meta_t         st_sc_result_meta;
  logic                     st_sc_result_valid;
  logic                     st_sc_result_ready;

  ksv_ntt_scale #(
      .Cfg      (Cfg),
      .ld_meta_t(ksv_ntt_ld_meta_t),
      .st_meta_t(ksv_ntt_st_meta_t)
  ) u_scale (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .modulus_i        (modulus),
      .ninv_i           (ninv),
      .ld_elem_i        (ld_sc_elem),
      .ld_meta_i        (ld_sc_meta),
      .ld_elem_valid_i  (ld_sc_valid),
      .ld_elem_ready_o  (ld_sc_ready),
      .ld_factor_i      (ld_factor),
      .ld_factor_valid_i(ld_factor_valid),
      .ld_factor_ready_o(ld_factor_ready),
      .ld_result_o      (ld_sc_result),
      .ld_result_meta_o (ld_sc_result_meta),
      .ld_result_valid_o(ld_sc_result_valid),
      .ld_result_ready_i(ld_sc_result_ready),
      .st_elem_i        (st_sc_elem),
      .st_meta_i        (st_sc_meta),
      .st_elem_valid_i  (st_sc_valid),
      .st_elem_ready_o  (st_sc_ready),
      .st_factor_i      (st_factor),
      .st_factor_valid_i(st_factor_valid),
      .st_factor_ready_o(st_factor_ready),
      .st_result_o      (st_sc_result),
      .st_result_meta_o (st_sc_result_meta),
      .st_result_valid_o(st_sc_result_valid),
      .st_result_ready_i(st_sc_result_ready),
      .abandon_i        (abandon),
      .idle_o           (sc_idle)
  );

  // MEMORY SIDES
  ksv_ntt_load #(
      .Cfg      (Cfg),
      .axi_req_t(axi_rd_req_t),
      .axi_rsp_t(axi_rd_rsp_t)
  ) u_load (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cmd_i            (ld_cmd),
      .cmd_valid_i      (ld_cmd_valid),
      .cmd_ready_o      (ld_cmd_ready),
      .axi_req_o        (axi_rd_req_o),
      .axi_rsp_i        (axi_rd_rsp_i),
      .wr_buffer_o      (ld_wr_buffer),
      .wr_en_o          (ld_wr_en),
      .wr_addr_o        (ld_wr_addr),
      .wr_data_o        (ld_wr_data),
      .sc_elem_o        (ld_sc_elem),
      .sc_meta_o        (ld_sc_meta),
      .sc_valid_o       (ld_sc_valid),
      .sc_ready_i       (ld_sc_ready),
      .sc_result_i      (ld_sc_result),
      .sc_result_meta_i (ld_sc_result_meta),
      .sc_result_valid_i(ld_sc_result_valid),
      .sc_result_ready_o(ld_sc_result_ready),
      .done_o           (ld_done),
      .done_buffer_o    (ld_done_buffer),
      .event_o          (ld_event),
      .abandon_i        (abandon),
      .idle_o           (ld_idle)
  );

  ksv_ntt_store #(
      .Cfg      (Cfg),
      .axi_req_t(axi_wr_req_t),
      .axi_rsp_t(axi_wr_rsp_t)
  ) u_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cmd_i             (st_cmd),
      .cmd_valid_i       (st_cmd_valid),
      .cmd_ready_o       (st_cmd_ready),
      .rd_buffer_o       (st_rd_buffer),
      .rd_en_o           (st_rd_en),
      .rd_addr_o         (st_rd_addr),
      .rd_data_i         (st_rd_data),
      .sc_elem_o         (st_sc_elem),
      .sc_meta_o         (st_sc_meta),
      .sc_valid_o        (st_sc_valid),
      .sc_ready_i        (st_sc_ready),
      .sc_result_i       (st_sc_result),
      .sc_result_meta_i  (st_sc_result_meta),
      .sc_result_valid_i (st_sc_result_valid),
      .sc_result_ready_o (st_sc_result_ready),
      .axi_req_o         (axi_wr_req_o),
      .axi_rsp_i         (axi_wr_rsp_i),
      .read_done_o       (st_read_done),
      .read_done_buffer_o(st_read_done_buffer),
      .aw_done_o         (st_aw_done),
      .acked_o           (st_acked),
      .event_o           (st_event),
      .abandon_i         (abandon),
      .idle_o            (st_idle)
  );

  // COUNTER EVENTS
  assign perf.butterflies = butterflies;
  assign perf.read_beat = axi_rd_rsp_i.r_valid && axi_rd_req_o.r_ready;
  assign perf.write_beat = axi_wr_req_o.w_valid && axi_wr_rsp_i.w_ready;
  assign perf.tile_wait = tile_wait;
  assign perf.port_stall  = (axi_rd_req_o.ar_valid && !axi_rd_rsp_i.ar_ready) ||
                            (axi_wr_req_o.aw_valid && !axi_wr_rsp_i.aw_ready) ||
                            (axi_wr_req_o.w_valid && !axi_wr_rsp_i.w_ready);

endmodule
