// Miss buffer: entries parked on a fill register until its data returns.
module ksv_coef_miss
  import ksv_pkg::*;
  import ksv_coef_pkg::*;
#(
    parameter int unsigned DrainDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       park_i,
    input fill_id_t   park_id_i,
    input coef_park_t park_entry_i,

    input  logic     [ NumCoefFills-1:0] fill_ready_i,
    input  logic                         fail_i,
    input  fill_id_t                     fail_id_i,
    input  logic     [SlotCountBits-1:0] fail_count_i,
    output logic                         drain_o,
    output fill_id_t                     drain_id_o,
    output logic                         hold_o,
    output fill_id_t                     hold_id_o,
    input  elem_t                        hold_data_i,

    output ksv_centry_t out_o,
    output logic        out_valid_o,
    input  logic        out_ready_i,

    output logic [SlotCountBits-1:0] free_count_o,
    output logic                     busy_o
);

  localparam int unsigned DrainCountBits = $clog2(DrainDepth + 1);

  // SLOT STATE
  logic     [MissSlots-1:0] slot_valid_q;
  fill_id_t                 slot_fill_q  [MissSlots];
  logic     [MissSlots-1:0] slot_ready;
  logic                     have_free;
  slot_id_t                 free_slot;

  always_comb begin
    for (int slot = 0; slot < MissSlots; slot++) begin
      slot_ready[slot] = slot_valid_q[slot] && fill_ready_i[slot_fill_q[slot]];
    end
  end

  // Lowest free slot, isolated with an increment and encoded with OR trees
  logic [MissSlots-1:0] free_onehot;

  assign free_onehot = ~slot_valid_q & (slot_valid_q + 1'b1);
  assign have_free   = (slot_valid_q != '1);

  always_comb begin
    free_slot = '0;
    for (int slot = 0; slot < MissSlots; slot++) begin
      free_slot |= free_onehot[slot] ? SlotBits'(slot) : '0;
    end
  end

  // DRAIN SELECT
  logic       [     MissSlots-1:0] drain_gnt;
  logic                            drain_any;
  logic                            drain_go;
  slot_id_t                        drain_slot;
  logic                            d1_valid_q;
  fill_id_t                        d1_fill_q;
  logic       [DrainCountBits-1:0] drain_count;
  logic                            drain_room;
  coef_park_t                      d1_entry;

  ksv_rr_arb #(
      .N(MissSlots)
  ) u_drain_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (slot_ready),
      .accept_i(drain_go),
      .gnt_o   (drain_gnt),
      .valid_o (drain_any)
  );

  // The grant is one-hot, so the slot and its register are OR trees
  always_comb begin
    drain_slot = '0;
    drain_id_o = '0;
    for (int slot = 0; slot < MissSlots; slot++) begin
      drain_slot |= drain_gnt[slot] ? SlotBits'(slot) : '0;
      drain_id_o |= drain_gnt[slot] ? slot_fill_q[slot] : '0;
    end
  end

  assign drain_room = (32'(drain_count) + 32'(d1_valid_q)) < DrainDepth;
  assign drain_go   = drain_any && drain_room;
  assign drain_o    = drain_go;

  // Slot valid bits: failed fill, drain and park, in that order
  logic [MissSlots-1:0] slot_valid_next;

  always_comb begin
    slot_valid_next = slot_valid_q;
    for (int slot = 0; slot < MissSlots; slot++) begin
      if (fail_i && (slot_fill_q[slot] == fail_id_i)) begin
        slot_valid_next[slot] = 1'b0;
      end
    end
    if (drain_go) begin
      slot_valid_next = slot_valid_next & ~drain_gnt;
    end
    if (park_i) begin
      slot_valid_next = slot_valid_next | free_onehot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      for (int slot = 0; slot < MissSlots; slot++) begin
        slot_fill_q[slot] <= '0;
      end
    end else begin
      slot_valid_q <= slot_valid_next;
      if (park_i) begin
        slot_fill_q[free_slot] <= park_id_i;
      end
    end
  end

  // Free slots are counted, not summed, to keep a 64-bit popcount off the S0 accept path
  logic [SlotCountBits-1:0] free_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= SlotCountBits'(MissSlots);
    end else begin
      free_count_q <= free_count_q - SlotCountBits'(park_i) + SlotCountBits'(drain_go)
                    + (fail_i ? fail_count_i : '0);
    end
  end

  assign free_count_o = free_count_q;

  // PAYLOAD RAM
  ksv_ram_1r1w #(
      .Depth(MissSlots),
      .Width($bits(coef_park_t))
  ) u_payload_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (park_i),
      .wr_addr_i(free_slot),
      .wr_data_i(park_entry_i),
      .rd_en_i  (drain_go),
      .rd_addr_i(drain_slot),
      .rd_data_o(d1_entry)
  );

  // DRAIN STAGE
  // The element is read from the fill register in this stage. The register
  // stays allocated while hold_o names it.
  ksv_centry_t d1_out;
  logic        drain_fifo_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      d1_fill_q  <= '0;
    end else begin
      d1_valid_q <= drain_go;
      if (drain_go) begin
        d1_fill_q <= drain_id_o;
      end
    end
  end

  assign hold_o    = d1_valid_q;
  assign hold_id_o = d1_fill_q;

  always_comb begin
    d1_out          = '0;
    d1_out.row      = d1_entry.row;
    d1_out.matrix   = d1_entry.matrix;
    d1_out.column   = d1_entry.column;
    d1_out.is_table = 1'b1;
    d1_out.coef     = hold_data_i;
  end

  ksv_fifo #(
      .T    (ksv_centry_t),
      .Depth(DrainDepth)
  ) u_drain_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_i       (d1_out),
      .in_valid_i (d1_valid_q),
      .in_ready_o (drain_fifo_ready),
      .out_o      (out_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .count_o    (drain_count)
  );

  assign busy_o = (slot_valid_q != '0) || d1_valid_q || out_valid_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic int unsigned free_slots();
    int unsigned count;
    count = 0;
    for (int slot = 0; slot < MissSlots; slot++) begin
      if (!slot_valid_q[slot]) begin
        count++;
      end
    end
    return count;
  endfunction

  property p_free_count;
    @(posedge clk_i) disable iff (!rst_ni) 32'(free_count_q) == free_slots();
  endproperty
  assert property (p_free_count);

  property p_park_has_slot;
    @(posedge clk_i) disable iff (!rst_ni) park_i |-> have_free;
  endproperty
  assert property (p_park_has_slot);

  property p_drain_push;
    @(posedge clk_i) disable iff (!rst_ni) d1_valid_q |-> drain_fifo_ready;
  endproperty
  assert property (p_drain_push);

  property p_park_not_failing;
    @(posedge clk_i) disable iff (!rst_ni) park_i && fail_i |-> park_id_i != fail_id_i;
  endproperty
  assert property (p_park_not_failing);

  property p_drain_not_failing;
    @(posedge clk_i) disable iff (!rst_ni) drain_go && fail_i |-> drain_id_o != fail_id_i;
  endproperty
  assert property (p_drain_not_failing);

  property p_out_stable;
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o && !out_ready_i |=> out_valid_o && $stable(
        out_o
    );
  endproperty
  assert property (p_out_stable);
`endif

endmodule
