// ksv_gather built with 64-bit elements on a beat of BeatBits bits.
module stop_gather_beat
  import ksv_pkg::*;
#(
    parameter int unsigned BeatBits = 384
);

  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [BeatBits-1:0]  data;
    logic [1:0]           resp;
    logic                 last;
  } narrow_r_t;

  typedef struct packed {
    logic      ar_ready;
    narrow_r_t r;
    logic      r_valid;
  } narrow_rsp_t;

  function automatic ksv_cfg_t config_of();
    ksv_cfg_t cfg = KsvFullCfg;
    cfg.ElemWidth = 64;
    return cfg;
  endfunction

  ksv_gather #(
      .Cfg      (config_of()),
      .axi_rsp_t(narrow_rsp_t)
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
