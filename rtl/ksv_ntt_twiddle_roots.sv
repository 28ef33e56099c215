// Squaring chains of the root and the two ratios, kept in a power RAM for the streams.
module ksv_ntt_twiddle_roots
  import ksv_ntt_pkg::*;
#(
    parameter  int unsigned ElemWidth = 256,
    parameter  int unsigned SlotBits  = 6,
    parameter  type         payload_t = logic,
    localparam int unsigned NumChains = 4,
    localparam int unsigned ChainBits = 2 + SlotBits
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 start_i,
    input logic                 abandon_i,
    input logic [ SlotBits-1:0] top_slot_i,    // last power of w, g and h that the job reads
    input logic [ElemWidth-1:0] root_i,
    input logic [ElemWidth-1:0] pre_ratio_i,
    input logic [ElemWidth-1:0] post_ratio_i,
    input logic [ElemWidth-1:0] one_i,

    output logic prop_valid_o,
    input  logic grant_i,

    output logic     [ElemWidth-1:0] op_a_o,
    output logic     [ElemWidth-1:0] op_b_o,
    output payload_t                 op_payload_o,

    input logic                     result_valid_i,
    input logic     [ElemWidth-1:0] result_i,
    // verilator lint_off UNUSEDSIGNAL
    // The chain and slot travel in the index field alone.
    input payload_t                 result_payload_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic [ChainBits-1:0] rd_addr_i,
    output logic [ElemWidth-1:0] rd_data_o,

    output logic ready_o,
    output logic idle_o
);

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [1:0] chain_t;

  // Chain 3 holds the Montgomery one alone, so a stream can name it by address
  localparam chain_t ChainOne = 2'd3;

  // CHAIN STATE
  logic                                  started_q;
  logic   [NumChains-1:0]                running_q;
  logic   [NumChains-1:0]                busy_q;
  slot_t  [NumChains-1:0]                slot_q;
  logic   [NumChains-1:0][ElemWidth-1:0] power_q;
  logic   [NumChains-1:0]                ready_chain;
  logic   [NumChains-1:0]                pick;
  chain_t                                pick_idx;
  logic                                  grant;
  chain_t                                result_chain;
  slot_t                                 result_slot;

  assign ready_chain = running_q & ~busy_q;
  assign pick        = ready_chain & (~ready_chain + 1'b1);

  always_comb begin
    pick_idx = '0;
    for (int unsigned c = 0; c < NumChains; c++) begin
      if (pick[c]) begin
        pick_idx = chain_t'(c);
      end
    end
  end

  assign prop_valid_o = (ready_chain != '0) && !abandon_i;
  assign grant        = grant_i && prop_valid_o;
  assign result_chain = chain_t'(result_payload_i.index >> SlotBits);
  assign result_slot  = slot_t'(result_payload_i.index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      running_q <= '0;
      busy_q    <= '0;
      slot_q    <= '0;
    end else if (start_i) begin
      started_q <= 1'b1;
      running_q <= '1;
      busy_q    <= '0;
      slot_q    <= '0;
    end else begin
      if (abandon_i) begin
        running_q <= '0;
      end
      if (grant) begin
        busy_q[pick_idx] <= 1'b1;
        slot_q[pick_idx] <= slot_q[pick_idx] + 1'b1;
        if (slot_q[pick_idx] == top_slot_i || pick_idx == ChainOne) begin
          running_q[pick_idx] <= 1'b0;
        end
      end
      if (result_valid_i) begin
        busy_q[result_chain] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      power_q[result_chain] <= result_i;
    end
  end

  // OPERANDS
  // Slot 0 is the given value times one, every later slot the square of the one before.
  chain_t                 issued_chain_q;
  slot_t                  issued_slot_q;
  logic   [ElemWidth-1:0] base;

  always_ff @(posedge clk_i) begin
    if (grant) begin
      issued_chain_q <= pick_idx;
      issued_slot_q  <= slot_q[pick_idx];
    end
  end

  always_comb begin
    op_payload_o       = '0;
    op_payload_o.index = count_t'({issued_chain_q, issued_slot_q});
  end

  always_comb begin
    unique case (issued_chain_q)
      2'd0:    base = root_i;
      2'd1:    base = pre_ratio_i;
      2'd2:    base = post_ratio_i;
      default: base = one_i;
    endcase
  end

  assign op_a_o = (issued_slot_q == '0) ? base : power_q[issued_chain_q];
  assign op_b_o = (issued_slot_q == '0) ? one_i : power_q[issued_chain_q];

  // POWER RAM
  ksv_ram_1r1w #(
      .Depth(2 ** ChainBits),
      .Width(ElemWidth)
  ) u_powers (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (result_valid_i),
      .wr_addr_i({result_chain, result_slot}),
      .wr_data_i(result_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(rd_addr_i),
      .rd_data_o(rd_data_o)
  );

  assign ready_o = started_q && (running_q == '0) && (busy_q == '0) && !abandon_i;
  assign idle_o  = (busy_q == '0) && (running_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_grant_proposed;
    @(posedge clk_i) disable iff (!rst_ni) grant_i |-> prop_valid_o;
  endproperty
  assert property (p_grant_proposed);

  property p_result_expected;
    @(posedge clk_i) disable iff (!rst_ni) result_valid_i |-> busy_q[result_chain];
  endproperty
  assert property (p_result_expected);

  property p_start_idle;
    @(posedge clk_i) disable iff (!rst_ni) start_i |-> busy_q == '0;
  endproperty
  assert property (p_start_idle);
`endif

endmodule
