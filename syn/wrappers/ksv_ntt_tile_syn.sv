// Synthesis wrapper of ksv_ntt_tile in the shipped or the test configuration.
module ksv_ntt_tile_syn
  import ksv_ntt_pkg::*;
#(
    parameter bit Test = 1'b0,

    localparam ksv_ntt_cfg_t Cfg      = Test ? KsvNttTestCfg : KsvNttCfg,
    localparam int unsigned  T        = Cfg.TileLog,
    localparam int unsigned  W        = Cfg.ElemWidth,
    localparam int unsigned  NumPorts = 2 * Cfg.NumLanes
) (
    input logic clk_i,
    input logic rst_ni,
    input buf_phase_e [NumBuffers-1:0] buf_phase_i,
    input shape_t [NumBuffers-1:0] buf_log_cols_i,
    input buf_idx_t ld_wr_buffer_i,
    input logic [1:0] ld_wr_en_i,
    input logic [1:0][T-1:0] ld_wr_addr_i,
    input logic [1:0][W-1:0] ld_wr_data_i,
    input buf_idx_t st_rd_buffer_i,
    input logic [1:0] st_rd_en_i,
    input logic [1:0][T-1:0] st_rd_addr_i,
    output logic [1:0][W-1:0] st_rd_data_o,
    input buf_idx_t ln_rd_buffer_i,
    input logic [NumPorts-1:0] ln_rd_en_i,
    input logic [NumPorts-1:0][T-1:0] ln_rd_addr_i,
    output logic [NumPorts-1:0][W-1:0] ln_rd_data_o,
    input buf_idx_t ln_wr_buffer_i,
    input logic [NumPorts-1:0] ln_wr_en_i,
    input logic [NumPorts-1:0][T-1:0] ln_wr_addr_i,
    input logic [NumPorts-1:0][W-1:0] ln_wr_data_i
);

  ksv_ntt_tile #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .buf_phase_i(buf_phase_i),
      .buf_log_cols_i(buf_log_cols_i),
      .ld_wr_buffer_i(ld_wr_buffer_i),
      .ld_wr_en_i(ld_wr_en_i),
      .ld_wr_addr_i(ld_wr_addr_i),
      .ld_wr_data_i(ld_wr_data_i),
      .st_rd_buffer_i(st_rd_buffer_i),
      .st_rd_en_i(st_rd_en_i),
      .st_rd_addr_i(st_rd_addr_i),
      .st_rd_data_o(st_rd_data_o),
      .ln_rd_buffer_i(ln_rd_buffer_i),
      .ln_rd_en_i(ln_rd_en_i),
      .ln_rd_addr_i(ln_rd_addr_i),
      .ln_rd_data_o(ln_rd_data_o),
      .ln_wr_buffer_i(ln_wr_buffer_i),
      .ln_wr_en_i(ln_wr_en_i),
      .ln_wr_addr_i(ln_wr_addr_i),
      .ln_wr_data_i(ln_wr_data_i)
  );

endmodule
