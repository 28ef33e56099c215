// Two-stage modular subtractor for operands below the modulus.
module ksv_modsub #(
    parameter int unsigned Width  = 256,
    parameter type         meta_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              in_valid_i,
    input logic  [Width-1:0] a_i,
    input logic  [Width-1:0] b_i,
    input logic  [Width-1:0] modulus_i,
    input meta_t             meta_i,

    output logic              out_valid_o,
    output logic  [Width-1:0] diff_o,
    output meta_t             meta_o
);

  // Two bits above Width hold the borrow of a - b and the carry of a - b + p.
  localparam int unsigned PieceBits = 32;  // stage 1 also holds the bank read
  localparam int unsigned NumPieces = (Width + 2 + PieceBits - 1) / PieceBits;
  localparam int unsigned PadWidth = NumPieces * PieceBits;
  localparam int unsigned SignBit = PadWidth - 1;

  typedef logic [PieceBits-1:0] piece_t;

  typedef struct packed {
    logic   carry;
    piece_t sum;
  } piece_sum_t;

  typedef struct packed {
    piece_sum_t carry_clear;  // carry in 0
    piece_sum_t carry_set;    // carry in 1
  } piece_pair_t;

  // STAGE 1: CARRY-SELECT PIECES
  logic        [PadWidth-1:0] a_pad;
  logic        [PadWidth-1:0] b_inv;
  logic        [PadWidth-1:0] modulus_pad;
  logic        [PadWidth-1:0] csa_sum;
  logic        [PadWidth-2:0] csa_majority;
  logic        [PadWidth-1:0] csa_carry;
  piece_pair_t                sub_piece_d  [NumPieces];
  piece_pair_t                wrap_piece_d [NumPieces];
  piece_pair_t                sub_piece_q  [NumPieces];
  piece_pair_t                wrap_piece_q [NumPieces];
  logic                       valid_q;
  meta_t                      meta_q;

  assign a_pad = PadWidth'(a_i);
  assign b_inv = ~PadWidth'(b_i);
  assign modulus_pad = PadWidth'(modulus_i);

  // a + ~b + p + 1 as two rows, with the +1 in the free bit of the carry row
  assign csa_sum = a_pad ^ b_inv ^ modulus_pad;
  assign csa_majority = (a_pad[PadWidth-2:0] & b_inv[PadWidth-2:0])
                      | (a_pad[PadWidth-2:0] & modulus_pad[PadWidth-2:0])
                      | (b_inv[PadWidth-2:0] & modulus_pad[PadWidth-2:0]);
  assign csa_carry = {csa_majority, 1'b1};

  always_comb begin
    for (int k = 0; k < NumPieces; k++) begin
      sub_piece_d[k].carry_clear  = {1'b0, a_pad[k*PieceBits+:PieceBits]}
                                  + {1'b0, b_inv[k*PieceBits+:PieceBits]};
      sub_piece_d[k].carry_set    = {1'b0, a_pad[k*PieceBits+:PieceBits]}
                                  + {1'b0, b_inv[k*PieceBits+:PieceBits]} + 1'b1;
      wrap_piece_d[k].carry_clear = {1'b0, csa_sum[k*PieceBits+:PieceBits]}
                                  + {1'b0, csa_carry[k*PieceBits+:PieceBits]};
      wrap_piece_d[k].carry_set   = {1'b0, csa_sum[k*PieceBits+:PieceBits]}
                                  + {1'b0, csa_carry[k*PieceBits+:PieceBits]} + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sub_piece_q  <= sub_piece_d;
    wrap_piece_q <= wrap_piece_d;
    meta_q       <= meta_i;
  end

  // STAGE 2: CARRY CHAIN AND SELECT
  logic  [PadWidth-1:0] sub_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [PadWidth-1:0] wrap_full;
  logic                 sub_carry;
  logic                 wrap_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [   Width-1:0] diff_d;
  logic                 out_valid_q;
  logic  [   Width-1:0] diff_q;
  meta_t                meta_out_q;

  always_comb begin
    sub_carry  = 1'b1;
    wrap_carry = 1'b0;
    for (int k = 0; k < NumPieces; k++) begin
      if (sub_carry) begin
        sub_full[k*PieceBits+:PieceBits] = sub_piece_q[k].carry_set.sum;
        sub_carry                        = sub_piece_q[k].carry_set.carry;
      end else begin
        sub_full[k*PieceBits+:PieceBits] = sub_piece_q[k].carry_clear.sum;
        sub_carry                        = sub_piece_q[k].carry_clear.carry;
      end
      if (wrap_carry) begin
        wrap_full[k*PieceBits+:PieceBits] = wrap_piece_q[k].carry_set.sum;
        wrap_carry                        = wrap_piece_q[k].carry_set.carry;
      end else begin
        wrap_full[k*PieceBits+:PieceBits] = wrap_piece_q[k].carry_clear.sum;
        wrap_carry                        = wrap_piece_q[k].carry_clear.carry;
      end
    end
  end

  // Wrap a negative difference
  assign diff_d = sub_full[SignBit] ? wrap_full[Width-1:0] : sub_full[Width-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    diff_q     <= diff_d;
    meta_out_q <= meta_q;
  end

  assign out_valid_o = out_valid_q;
  assign diff_o      = diff_q;
  assign meta_o      = meta_out_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic             contract_d;
  logic [      1:0] contract_q;
  logic [Width-1:0] modulus_q  [2];
  logic [  Width:0] expect_sum;
  logic [Width-1:0] expect_d;
  logic [Width-1:0] expect_q   [2];

  assign contract_d = (a_i < modulus_i) && (b_i < modulus_i);
  assign expect_sum = {1'b0, a_i} + {1'b0, modulus_i - b_i};
  assign expect_d   = (expect_sum >= {1'b0, modulus_i}) ? Width'(expect_sum - {1'b0, modulus_i})
                                                        : Width'(expect_sum);

  always_ff @(posedge clk_i) begin
    contract_q   <= {contract_q[0], contract_d};
    modulus_q[0] <= modulus_i;
    modulus_q[1] <= modulus_q[0];
    expect_q[0]  <= expect_d;
    expect_q[1]  <= expect_q[0];
  end

  property p_diff_below_modulus;
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o && contract_q[1] |-> diff_o < modulus_q[1];
  endproperty
  assert property (p_diff_below_modulus);

  property p_diff_value;
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o && contract_q[1] |-> diff_o == expect_q[1];
  endproperty
  assert property (p_diff_value);

  property p_fixed_latency;
    @(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##2 out_valid_o;
  endproperty
  assert property (p_fixed_latency);

  property p_no_spurious_output;
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(
        in_valid_i, 2
    );
  endproperty
  assert property (p_no_spurious_output);

  initial begin
    assert (Width >= 2)
    else $fatal(1, "ksv_modsub needs Width of at least 2");
  end
`endif

endmodule
