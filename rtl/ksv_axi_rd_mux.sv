// Port 0 read mux: table fills win the AR channel, R beats are routed by ID.
module ksv_axi_rd_mux
  import ksv_pkg::*;
#(
    parameter type axi_req_t = ksv_pkg::axi_rd_req_t,
    parameter type axi_rsp_t = ksv_pkg::axi_rd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  axi_req_t struct_req_i,
    output axi_rsp_t struct_rsp_o,
    input  axi_req_t coef_req_i,
    output axi_rsp_t coef_rsp_o,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i
);

  localparam int unsigned IdLimit = CoefIdBase + NumCoefFills;

  // AR HOLD REGISTER
  // The whole request is held, but only its AR field reaches the port.
  /* verilator lint_off UNUSEDSIGNAL */
  axi_req_t hold_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     hold_valid_q;
  logic     load;
  logic     pick_coef;

  assign load      = !hold_valid_q || axi_rsp_i.ar_ready;
  assign pick_coef = coef_req_i.ar_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (load) begin
      hold_valid_q <= coef_req_i.ar_valid || struct_req_i.ar_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      hold_q <= pick_coef ? coef_req_i : struct_req_i;
    end
  end

  // R ROUTING
  logic route_coef;

  assign route_coef = (axi_rsp_i.r.id >= AxiIdBits'(CoefIdBase));

  always_comb begin
    axi_req_o          = hold_q;
    axi_req_o.ar_valid = hold_valid_q;
    axi_req_o.r_ready  = route_coef ? coef_req_i.r_ready : struct_req_i.r_ready;
  end

  always_comb begin
    struct_rsp_o          = axi_rsp_i;
    struct_rsp_o.ar_ready = load && !pick_coef;
    struct_rsp_o.r_valid  = axi_rsp_i.r_valid && !route_coef;
  end

  always_comb begin
    coef_rsp_o          = axi_rsp_i;
    coef_rsp_o.ar_ready = load;
    coef_rsp_o.r_valid  = axi_rsp_i.r_valid && route_coef;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_ar_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
        axi_req_o.ar
    );
  endproperty
  assert property (p_ar_stable);

  property p_r_id_known;
    @(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.r_valid |-> (32'(axi_rsp_i.r.id) < IdLimit);
  endproperty
  assert property (p_r_id_known);

  property p_ar_id_owner;
    @(posedge clk_i) disable iff (!rst_ni) axi_req_o.ar_valid |-> (32'(axi_req_o.ar.id) < IdLimit);
  endproperty
  assert property (p_ar_id_owner);

  property p_r_one_destination;
    @(posedge clk_i) disable iff (!rst_ni) !(struct_rsp_o.r_valid && coef_rsp_o.r_valid);
  endproperty
  assert property (p_r_one_destination);

  property p_coef_first;
    @(posedge clk_i) disable iff (!rst_ni)
      load && coef_req_i.ar_valid |=> hold_valid_q && (32'(axi_req_o.ar.id) >= CoefIdBase);
  endproperty
  assert property (p_coef_first);
`endif

endmodule
