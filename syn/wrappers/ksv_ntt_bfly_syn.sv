// Synthesis wrapper of ksv_ntt_bfly in the shipped or the test configuration.
module ksv_ntt_bfly_syn
  import ksv_ntt_pkg::*;
#(
    parameter bit Test = 1'b0,

    localparam ksv_ntt_cfg_t Cfg      = Test ? KsvNttTestCfg : KsvNttCfg,
    localparam int unsigned  T        = Cfg.TileLog,
    localparam int unsigned  W        = Cfg.ElemWidth,
    localparam int unsigned  NumLanes = Cfg.NumLanes,
    localparam int unsigned  NumPorts = 2 * NumLanes
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [W-1:0] modulus_i,
    input logic [NinvBits-1:0] ninv_i,
    input ksv_ntt_bfly_cmd_t cmd_i,
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    output logic done_o,
    output buf_idx_t done_buffer_o,
    input logic abandon_i,
    output logic idle_o,
    output buf_idx_t ln_rd_buffer_o,
    output logic [NumPorts-1:0] ln_rd_en_o,
    output logic [NumPorts-1:0][T-1:0] ln_rd_addr_o,
    input logic [NumPorts-1:0][W-1:0] ln_rd_data_i,
    output buf_idx_t ln_wr_buffer_o,
    output logic [NumPorts-1:0] ln_wr_en_o,
    output logic [NumPorts-1:0][T-1:0] ln_wr_addr_o,
    output logic [NumPorts-1:0][W-1:0] ln_wr_data_o,
    output logic [NumLanes-1:0] tw_rd_en_o,
    output logic [NumLanes-1:0][T-2:0] tw_rd_addr_o,
    input logic [NumLanes-1:0][W-1:0] tw_rd_data_i,
    output logic [1:0] perf_butterflies_o
);

  ksv_ntt_bfly #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .modulus_i(modulus_i),
      .ninv_i(ninv_i),
      .cmd_i(cmd_i),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .done_o(done_o),
      .done_buffer_o(done_buffer_o),
      .abandon_i(abandon_i),
      .idle_o(idle_o),
      .ln_rd_buffer_o(ln_rd_buffer_o),
      .ln_rd_en_o(ln_rd_en_o),
      .ln_rd_addr_o(ln_rd_addr_o),
      .ln_rd_data_i(ln_rd_data_i),
      .ln_wr_buffer_o(ln_wr_buffer_o),
      .ln_wr_en_o(ln_wr_en_o),
      .ln_wr_addr_o(ln_wr_addr_o),
      .ln_wr_data_o(ln_wr_data_o),
      .tw_rd_en_o(tw_rd_en_o),
      .tw_rd_addr_o(tw_rd_addr_o),
      .tw_rd_data_i(tw_rd_data_i),
      .perf_butterflies_o(perf_butterflies_o)
  );

endmodule
