// Full-throughput register slice on a valid/ready channel.
module ksv_reg_slice #(
    parameter type T = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  T     in_i,
    input  logic in_valid_i,
    output logic in_ready_o,

    output T     out_o,
    output logic out_valid_o,
    input  logic out_ready_i
);

  // Main and skid registers, so in_ready_o depends on no input
  T     main_q;
  T     skid_q;
  logic main_valid_q;
  logic skid_valid_q;

  assign in_ready_o  = !skid_valid_q;
  assign out_o       = main_q;
  assign out_valid_o = main_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (!main_valid_q || out_ready_i) begin
        main_valid_q <= skid_valid_q || in_valid_i;
        skid_valid_q <= 1'b0;
      end else if (in_valid_i && in_ready_o) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!main_valid_q || out_ready_i) begin
      main_q <= skid_valid_q ? skid_q : in_i;
    end
    if (main_valid_q && !out_ready_i && in_valid_i && in_ready_o) begin
      skid_q <= in_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_out_stable;
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o && !out_ready_i |=> out_valid_o && $stable(
        out_o
    );
  endproperty
  assert property (p_out_stable);
`endif

endmodule
