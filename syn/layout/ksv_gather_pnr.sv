// Layout wrapper of ksv_gather in a reduced configuration of the full or lite build.
module ksv_gather_pnr
  import ksv_pkg::*;
  import ksv_layout_pkg::*;
#(
    parameter bit Lite = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input ksv_job_t job_i,
    input logic job_start_i,
    input row_t kill_row_i,
    input ksv_centry_t centry_i,
    input logic centry_valid_i,
    output logic centry_ready_o,
    input ksv_fill_result_t fill_result_i,
    input logic fill_result_valid_i,
    output logic [1:0] fill_release_o,
    output fill_idx_t [1:0] fill_release_id_o,
    output axi_rd_req_t axi_req_o,
    // verilator lint_off UNUSEDSIGNAL
    // Beat bits above the narrow beat are not read.
    input axi_rd_rsp_t axi_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic small_valid_o,
    output small_coef_t small_coef_o,
    output elem_t small_elem_o,
    output ksv_mul_meta_t small_meta_o,
    output logic mont_valid_o,
    output elem_t mont_coef_o,
    output elem_t mont_elem_o,
    output ksv_mul_meta_t mont_meta_o,
    input logic small_credit_i,
    input logic mont_credit_i,
    output ksv_err_t err_o,
    output logic idle_o,
    output logic perf_wit_read_o,
    output logic perf_cache_lookup_o,
    output logic perf_cache_hit_o,
    output logic perf_cache_merge_o
);

  localparam ksv_cfg_t Cfg = gather_layout_cfg(Lite);

  // NARROW READ BEAT
  localparam int unsigned BeatBits = GatherBeatBits;

  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [BeatBits-1:0]  data;
    logic [1:0]           resp;
    logic                 last;
  } beat_r_t;

  typedef struct packed {
    logic    ar_ready;
    beat_r_t r;
    logic    r_valid;
  } beat_rsp_t;

  beat_rsp_t beat_rsp;

  assign beat_rsp = '{
          ar_ready: axi_rsp_i.ar_ready,
          r: '{
              id: axi_rsp_i.r.id,
              data: axi_rsp_i.r.data[BeatBits-1:0],
              resp: axi_rsp_i.r.resp,
              last: axi_rsp_i.r.last
          },
          r_valid: axi_rsp_i.r_valid
      };

  ksv_gather #(
      .Cfg(Cfg),
      .RamFlopMaxBits(GatherRamFlopMaxBits),
      .axi_req_t(axi_rd_req_t),
      .axi_rsp_t(beat_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_i(job_i),
      .job_start_i(job_start_i),
      .kill_row_i(kill_row_i),
      .centry_i(centry_i),
      .centry_valid_i(centry_valid_i),
      .centry_ready_o(centry_ready_o),
      .fill_result_i(fill_result_i),
      .fill_result_valid_i(fill_result_valid_i),
      .fill_release_o(fill_release_o),
      .fill_release_id_o(fill_release_id_o),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(beat_rsp),
      .small_valid_o(small_valid_o),
      .small_coef_o(small_coef_o),
      .small_elem_o(small_elem_o),
      .small_meta_o(small_meta_o),
      .mont_valid_o(mont_valid_o),
      .mont_coef_o(mont_coef_o),
      .mont_elem_o(mont_elem_o),
      .mont_meta_o(mont_meta_o),
      .small_credit_i(small_credit_i),
      .mont_credit_i(mont_credit_i),
      .err_o(err_o),
      .idle_o(idle_o),
      .perf_wit_read_o(perf_wit_read_o),
      .perf_cache_lookup_o(perf_cache_lookup_o),
      .perf_cache_hit_o(perf_cache_hit_o),
      .perf_cache_merge_o(perf_cache_merge_o)
  );

endmodule
