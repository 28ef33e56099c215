// Gather witness read return: registers the R beat and routes its tag and data.
module ksv_gather_return
  import ksv_pkg::*;
#(
    parameter  bit          Cache      = 1'b1,
    parameter  int unsigned NumTags    = 256,
    parameter  int unsigned LineBits   = 10,
    parameter  int unsigned ElemWidth  = ElemBits,
    parameter  int unsigned SlotWidth  = ElemBits,                       // element bits in the beat
    parameter  int unsigned BeatBits   = AxiDataBits,
    localparam int unsigned TagIdxBits = $clog2(NumTags),
    localparam int unsigned SlotBits   = $clog2(BeatBits / SlotWidth),
    localparam int unsigned LineWidth  = 2 * ElemWidth,
    localparam int unsigned WitBits    = Cache ? LineWidth : ElemWidth,
    localparam int unsigned LowBits    = LineBits / 2,
    localparam int unsigned HighBits   = LineBits - LowBits
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [AxiIdBits-1:0] r_id_i,
    input logic [ BeatBits-1:0] r_data_i,
    input logic [          1:0] r_resp_i,
    input logic                 r_last_i,
    input logic                 r_valid_i,

    // State of the beat's tag, read as the beat arrives
    output logic                       beat_valid_o,
    output logic      [TagIdxBits-1:0] beat_tag_o,
    input  logic                       beat_table_i,
    input  logic      [  SlotBits-1:0] beat_slot_i,
    input  logic                       beat_primary_i,
    input  logic      [  LineBits-1:0] beat_line_i,
    input  logic                       beat_pending_i,
    input  fill_idx_t                  beat_fill_i,
    input  logic                       beat_gen_i,

    // Tag state
    output logic                       ret_o,
    output logic      [TagIdxBits-1:0] ret_tag_o,
    output logic                       ret_failed_o,
    output logic                       ret_decerr_o,
    output logic                       ret_pending_o,
    output fill_idx_t                  ret_fill_o,
    output logic                       ret_gen_o,

    // Witness RAM copies
    output logic [WitBits-1:0] wit_data_o,

    // Ready queues, index 0 to ksv_small and 1 to ksv_mont
    output logic [1:0] ready_push_o,

    // Cache line update
    output logic                     line_ret_o,
    output logic                     line_ret_ok_o,
    output logic [     LineBits-1:0] line_ret_line_o,
    output logic [(1<<HighBits)-1:0] line_ret_ok_high_o,    // upper line bits, one-hot, OKAY
    output logic [(1<<HighBits)-1:0] line_ret_fail_high_o,  // upper line bits, one-hot, error
    output logic [ (1<<LowBits)-1:0] line_ret_low_o,        // lower line bits, one-hot
    output logic [    LineWidth-1:0] line_ret_data_o,

    output logic idle_o
);

  logic                      valid_q;
  logic      [AxiIdBits-1:0] id_q;
  // verilator lint_off UNUSEDSIGNAL
  // Slot bits above ElemWidth carry no element in a reduced build.
  logic      [ BeatBits-1:0] data_q;
  // verilator lint_on UNUSEDSIGNAL
  logic      [          1:0] resp_q;
  logic                      table_q;
  logic      [ SlotBits-1:0] slot_q;
  logic                      primary_q;
  logic      [ LineBits-1:0] line_q;
  logic                      pending_q;
  fill_idx_t                 fill_q;
  logic                      gen_q;

  assign beat_valid_o = r_valid_i;
  assign beat_tag_o   = r_id_i[TagIdxBits-1:0];

  // R BEAT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      id_q      <= '0;
      resp_q    <= AxiRespOkay;
      table_q   <= 1'b0;
      slot_q    <= '0;
      primary_q <= 1'b0;
      line_q    <= '0;
      pending_q <= 1'b0;
      fill_q    <= '0;
      gen_q     <= 1'b0;
    end else begin
      valid_q <= r_valid_i;
      // The line drives the write address of every data RAM tile, so it is
      // loaded in every cycle to keep a hold mux off that net.
      line_q  <= beat_line_i;
      if (r_valid_i) begin
        id_q      <= r_id_i;
        resp_q    <= r_resp_i;
        table_q   <= beat_table_i;
        slot_q    <= beat_slot_i;
        primary_q <= beat_primary_i;
        pending_q <= beat_pending_i;
        fill_q    <= beat_fill_i;
        gen_q     <= beat_gen_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      data_q <= r_data_i;
    end
  end

  // ROUTING
  assign ret_o         = valid_q;
  assign ret_tag_o     = id_q[TagIdxBits-1:0];
  assign ret_failed_o  = resp_q[1];
  assign ret_decerr_o  = (resp_q == AxiRespDecerr);
  assign ret_pending_o = pending_q;
  assign ret_fill_o    = fill_q;
  assign ret_gen_o     = gen_q;

  // ELEMENT SELECT
  // An element sits in a slot of SlotWidth bits at its own offset in the beat,
  // and a line is two neighbouring slots.
  logic [SlotWidth-1:0] slot_data [1<<SlotBits];
  logic [LineWidth-1:0] line_data;

  for (genvar k = 0; k < (1 << SlotBits); k++) begin : gen_slot
    assign slot_data[k] = data_q[k*SlotWidth+:SlotWidth];
  end

  if (SlotBits > 1) begin : gen_line_select
    logic [SlotBits-2:0] line_slot;

    assign line_slot = slot_q[SlotBits-1:1];
    assign line_data = {
      slot_data[{line_slot, 1'b1}][ElemWidth-1:0], slot_data[{line_slot, 1'b0}][ElemWidth-1:0]
    };
  end else begin : gen_line_whole
    assign line_data = {slot_data[1][ElemWidth-1:0], slot_data[0][ElemWidth-1:0]};
  end

  if (Cache) begin : gen_beat
    assign wit_data_o = line_data;

    // verilator lint_off UNUSEDSIGNAL
    // The whole line is kept, so the half is not needed.
    logic unused_half;
    assign unused_half = slot_q[0];
    // verilator lint_on UNUSEDSIGNAL
  end else begin : gen_element
    assign wit_data_o = slot_data[slot_q][ElemWidth-1:0];
  end

  assign ready_push_o[0] = valid_q && !table_q;
  assign ready_push_o[1] = valid_q && table_q;

  assign line_ret_o      = Cache && valid_q && primary_q;
  assign line_ret_ok_o   = !resp_q[1];
  assign line_ret_line_o = line_q;
  assign line_ret_data_o = line_data;

  // LINE SELECT
  // The line of a primary's return is decoded as the beat arrives, and the
  // two one-hot halves are registered. Every line flop then needs only an
  // AND of one bit of each, which keeps the fanout of each register low.
  logic [(1<<HighBits)-1:0] ok_high_q;
  logic [(1<<HighBits)-1:0] fail_high_q;
  logic [ (1<<LowBits)-1:0] low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ok_high_q   <= '0;
      fail_high_q <= '0;
      low_q       <= '0;
    end else begin
      ok_high_q   <= '0;
      fail_high_q <= '0;
      if (Cache && r_valid_i && beat_primary_i) begin
        if (r_resp_i[1]) begin
          fail_high_q[beat_line_i[LineBits-1:LowBits]] <= 1'b1;
        end else begin
          ok_high_q[beat_line_i[LineBits-1:LowBits]] <= 1'b1;
        end
        low_q <= '0;
        low_q[beat_line_i[LowBits-1:0]] <= 1'b1;
      end
    end
  end

  assign line_ret_ok_high_o   = ok_high_q;
  assign line_ret_fail_high_o = fail_high_q;
  assign line_ret_low_o       = low_q;

  assign idle_o               = !valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_single_beat;
    @(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> r_last_i;
  endproperty
  assert property (p_single_beat);

  property p_line_select;
    @(posedge clk_i) disable iff (!rst_ni)
      line_ret_o |-> (ok_high_q | fail_high_q) == (1 << line_q[LineBits-1:LowBits]) &&
                     low_q == (1 << line_q[LowBits-1:0]) && (ok_high_q != '0) == !resp_q[1];
  endproperty
  assert property (p_line_select);

  property p_line_select_idle;
    @(posedge clk_i) disable iff (!rst_ni) !line_ret_o |-> (ok_high_q | fail_high_q) == '0;
  endproperty
  assert property (p_line_select_idle);

  property p_id_in_range;
    @(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> 32'(r_id_i) < NumTags;
  endproperty
  assert property (p_id_in_range);
`endif

endmodule
