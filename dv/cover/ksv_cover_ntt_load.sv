module ksv_cover_ntt_load (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       issue,
  input logic       segment_end,
  input logic [1:0] block,        // 1 KiB block of the burst inside its 4 KiB page
  input logic       ar_held,
  input logic       landing_full,
  input logic       range_error,
  input logic       beat,
  input logic [1:0] resp,
  input logic       dropping,
  input logic       scale_held,
  input logic       abandon_busy
);

  // BURST SPLIT
  cov_read_split_1k: cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && !segment_end && (block != 2'd3));
  cov_read_split_4k: cover property (@(posedge clk_i) disable iff (!rst_ni)
    issue && !segment_end && (block == 2'd3));

  // AR AND R
  cov_ar_held:        cover property (@(posedge clk_i) disable iff (!rst_ni) ar_held);
  cov_read_slots_full: cover property (@(posedge clk_i) disable iff (!rst_ni) landing_full);
  cov_read_range:     cover property (@(posedge clk_i) disable iff (!rst_ni) range_error);
  cov_read_slverr:    cover property (@(posedge clk_i) disable iff (!rst_ni)
    beat && !dropping && resp == 2'b10);
  cov_read_decerr:    cover property (@(posedge clk_i) disable iff (!rst_ni)
    beat && !dropping && resp == 2'b11);
  cov_read_dropped:   cover property (@(posedge clk_i) disable iff (!rst_ni) beat && dropping);

  // PRE-SCALE STREAM
  cov_prescale_held:  cover property (@(posedge clk_i) disable iff (!rst_ni) scale_held);
  cov_load_abandon_busy: cover property (@(posedge clk_i) disable iff (!rst_ni) abandon_busy);

endmodule

bind ksv_ntt_load ksv_cover_ntt_load u_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .issue       (issue),
  .segment_end (u_bursts.seg_end),
  .block       (burst_addr[11:10]),
  .ar_held     (ar_valid_q && !axi_rsp_i.ar_ready),
  .landing_full(burst_valid && !land_ready),
  .range_error (range_error),
  .beat        (r_fire),
  .resp        (axi_rsp_i.r.resp),
  .dropping    (drop_q),
  .scale_held  (sc_valid_o && !sc_ready_i),
  .abandon_busy(abandon_i && !idle_o)
);
