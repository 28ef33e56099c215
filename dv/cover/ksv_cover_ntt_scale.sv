module ksv_cover_ntt_scale (
  input logic clk_i,
  input logic rst_ni,
  input logic abandon,
  input logic pre_element,
  input logic pre_factor,
  input logic pre_credit,
  input logic pre_result_held,
  input logic post_element,
  input logic post_factor,
  input logic post_credit,
  input logic post_result_held,
  input logic busy
);

  // PRE-SCALE STREAM
  cov_pre_wait_factor:  cover property (@(posedge clk_i) disable iff (!rst_ni)
    !abandon && pre_element && !pre_factor);
  cov_pre_wait_element: cover property (@(posedge clk_i) disable iff (!rst_ni)
    !abandon && pre_factor && !pre_element);
  cov_pre_no_credit:    cover property (@(posedge clk_i) disable iff (!rst_ni)
    !abandon && pre_element && pre_factor && !pre_credit);
  cov_pre_result_held:  cover property (@(posedge clk_i) disable iff (!rst_ni) pre_result_held);

  // POST-SCALE STREAM
  cov_post_wait_factor:  cover property (@(posedge clk_i) disable iff (!rst_ni)
    !abandon && post_element && !post_factor);
  cov_post_wait_element: cover property (@(posedge clk_i) disable iff (!rst_ni)
    !abandon && post_factor && !post_element);
  cov_post_no_credit:    cover property (@(posedge clk_i) disable iff (!rst_ni)
    !abandon && post_element && post_factor && !post_credit);
  cov_post_result_held:  cover property (@(posedge clk_i) disable iff (!rst_ni) post_result_held);

  // BOTH STREAMS
  cov_streams_meet: cover property (@(posedge clk_i) disable iff (!rst_ni)
    !abandon && pre_element && pre_factor && pre_credit
    && post_element && post_factor && post_credit);
  cov_scale_abandon_busy: cover property (@(posedge clk_i) disable iff (!rst_ni) abandon && busy);

endmodule

bind ksv_ntt_scale ksv_cover_ntt_scale u_cover (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .abandon         (abandon_i),
  .pre_element     (ld_elem_valid_i),
  .pre_factor      (ld_factor_valid_i),
  .pre_credit      (ld_credit),
  .pre_result_held (ld_result_valid_o && !ld_result_ready_i),
  .post_element    (st_elem_valid_i),
  .post_factor     (st_factor_valid_i),
  .post_credit     (st_credit),
  .post_result_held(st_result_valid_o && !st_result_ready_i),
  .busy            (!idle_o)
);
