// ksv_struct built with R data of BeatBits bits.
module stop_struct_beat
  import ksv_pkg::*;
#(
    parameter int unsigned BeatBits = 1024
);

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

  ksv_struct #(
      .axi_rsp_t(beat_rsp_t)
  ) dut (
      .clk_i (1'b0),
      .rst_ni(1'b0)
  );

endmodule
