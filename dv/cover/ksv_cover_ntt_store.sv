module ksv_cover_ntt_store (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       raise,
  input logic       segment_end,
  input logic [1:0] block,          // 1 KiB block of the burst inside its 4 KiB page
  input logic       wait_beats,
  input logic       wait_response_slot,
  input logic       aw_held,
  input logic       w_before_aw,
  input logic       range_error,
  input logic       response,
  input logic [1:0] resp,
  input logic       halted,
  input logic       scale_held,
  input logic       abandon_busy
);

  // BURST SPLIT
  cov_write_split_1k: cover property (@(posedge clk_i) disable iff (!rst_ni)
    raise && !segment_end && (block != 2'd3));
  cov_write_split_4k: cover property (@(posedge clk_i) disable iff (!rst_ni)
    raise && !segment_end && (block == 2'd3));

  // AW, W AND B
  cov_aw_wait_beats:    cover property (@(posedge clk_i) disable iff (!rst_ni) wait_beats);
  cov_aw_wait_response_slot: cover property (@(posedge clk_i) disable iff (!rst_ni)
    wait_response_slot);
  cov_aw_held:          cover property (@(posedge clk_i) disable iff (!rst_ni) aw_held);
  cov_w_before_aw:      cover property (@(posedge clk_i) disable iff (!rst_ni) w_before_aw);
  cov_write_range:      cover property (@(posedge clk_i) disable iff (!rst_ni) range_error);
  cov_write_slverr:     cover property (@(posedge clk_i) disable iff (!rst_ni)
    response && !halted && resp == 2'b10);
  cov_write_decerr:     cover property (@(posedge clk_i) disable iff (!rst_ni)
    response && !halted && resp == 2'b11);
  cov_response_after_event: cover property (@(posedge clk_i) disable iff (!rst_ni)
    response && halted);

  // POST-SCALE STREAM
  cov_postscale_held:   cover property (@(posedge clk_i) disable iff (!rst_ni) scale_held);
  cov_store_abandon_busy: cover property (@(posedge clk_i) disable iff (!rst_ni) abandon_busy);

endmodule

bind ksv_ntt_store ksv_cover_ntt_store u_cover (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .raise             (aw_raise),
  .segment_end       (u_bursts.seg_end),
  .block             (burst_addr[11:10]),
  .wait_beats        (burst_valid && aw_free && !halt_q && !abandon_i
                      && !(avail_q > beat_count_t'(burst_len))),
  .wait_response_slot(burst_valid && aw_free && !halt_q && !abandon_i && !resp_ready),
  .aw_held           (aw_valid_q && !axi_rsp_i.aw_ready),
  .w_before_aw       (aw_valid_q && !axi_rsp_i.aw_ready && w_fire),
  .range_error       (range_error),
  .response          (b_fire),
  .resp              (axi_rsp_i.b.resp),
  .halted            (halt_q),
  .scale_held        (sc_valid_o && !sc_ready_i),
  .abandon_busy      (abandon_i && !idle_o)
);
