// Signed 31-bit by field element product with Barrett reduction, one pair per cycle.
module ksv_small
  import ksv_pkg::*;
#(
    parameter int unsigned ElemWidth = 256,
    parameter type         meta_t    = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        in_valid_i,
    input small_coef_t                 coef_i,
    input logic        [ElemWidth-1:0] elem_i,
    input meta_t                       meta_i,

    input  logic [ElemWidth-1:0] modulus_i,
    input  logic [   MuBits-1:0] barrett_mu_i,
    input  logic [NBitsBits-1:0] nbits_i,

    output logic                  out_valid_o,
    output logic  [ElemWidth-1:0] result_o,
    output meta_t                 meta_o
);

  // PIPELINE STAGES
  // Every stage is named for the assertions and the design note, so not every name is used.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned StageAbs = 1;  // |s| and sign
  localparam int unsigned StageMul = 2;  // |s| * w in carry-save form
  localparam int unsigned StageProdAdd = 3;  // piece sums of x
  localparam int unsigned StageProd = 4;  // x
  localparam int unsigned StageShift = 5;  // q1 = x >> (n - 1)
  localparam int unsigned StageMuMul = 6;  // q1 * mu in carry-save form
  localparam int unsigned StageQuot = 7;  // qhat
  localparam int unsigned StageQuotMul = 8;  // qhat * p in carry-save form
  localparam int unsigned StageRemCsa = 9;  // x - qhat * p in carry-save form
  localparam int unsigned StageRemAdd = 10;  // piece sums of r
  localparam int unsigned StageRem = 11;  // r below 3p
  localparam int unsigned StageSubAdd = 12;  // piece sums of r - p and r - 2p
  localparam int unsigned StageReduced = 13;  // m = r mod p
  localparam int unsigned StageNegAdd = 14;  // piece sums of p - m, zero test
  localparam int unsigned StageOut = 15;
  localparam int unsigned Latency = StageOut;
  /* verilator lint_on UNUSEDPARAM */

  // WIDTHS
  localparam int unsigned DigitBits = 16;
  localparam int unsigned PieceBits = 64;
  localparam int unsigned NumDigits = (ElemWidth + DigitBits - 1) / DigitBits;
  localparam int unsigned ProdWidth = NumDigits * DigitBits + 2 * DigitBits;
  localparam int unsigned NumPieces = (ProdWidth + PieceBits - 1) / PieceBits;
  localparam int unsigned AddWidth = NumPieces * PieceBits;
  localparam int unsigned XWidth = ElemWidth + SmallBits;  // x below 2^30 * p
  localparam int unsigned RemWidth = ElemWidth + 2;  // r below 3p, sign of r - 2p
  localparam int unsigned SignBit = RemWidth - 1;
  localparam int unsigned MuProdBits = SmallBits + MuBits;
  localparam int unsigned HighBits = SmallBits - DigitBits;

  typedef logic [PieceBits-1:0] piece_t;
  typedef logic [AddWidth-1:0] wide_t;

  // Piece sums of a carry-propagate add, resolved in the next stage
  typedef struct packed {
    piece_t [NumPieces-1:0] sums;
    logic [NumPieces-1:0]   carries;
  } add_part_t;

  function automatic add_part_t add_pieces(wide_t a, wide_t b, logic carry_in);
    add_part_t               part;
    logic      [PieceBits:0] piece;
    for (int k = 0; k < NumPieces; k++) begin
      piece = {1'b0, a[k*PieceBits+:PieceBits]} + {1'b0, b[k*PieceBits+:PieceBits]}
            + (PieceBits + 1)'((k == 0) ? carry_in : 1'b0);
      part.sums[k] = piece[PieceBits-1:0];
      part.carries[k] = piece[PieceBits];
    end
    return part;
  endfunction

  function automatic wide_t resolve(add_part_t part);
    wide_t result;
    logic  carry;
    carry = 1'b0;
    for (int k = 0; k < NumPieces; k++) begin
      result[k*PieceBits+:PieceBits] = part.sums[k] + PieceBits'(carry);
      carry = part.carries[k] | ((&part.sums[k]) & carry);
    end
    return result;
  endfunction

  // CONTEXT
  // The context is constant while a job runs, so a register on it costs only one cycle of setup.
  logic [ElemWidth-1:0] modulus_q;
  logic [   MuBits-1:0] mu_q;
  logic [NBitsBits-1:0] shift_q;   // n - 1

  always_ff @(posedge clk_i) begin
    modulus_q <= modulus_i;
    mu_q      <= barrett_mu_i;
    shift_q   <= nbits_i - NBitsBits'(1);
  end

  // CONTROL PIPELINE
  logic  [    Latency:1] valid_q;
  logic  [StageNegAdd:1] negative_q;
  meta_t                 meta_q     [1:Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    negative_q <= {negative_q[StageNegAdd-1:1], coef_i[SmallBits-1]};
    meta_q[1]  <= meta_i;
    for (int k = 2; k <= Latency; k++) begin
      meta_q[k] <= meta_q[k-1];
    end
  end

  // STAGE 1: MAGNITUDE
  // The magnitude of -2^30 is 2^30, which still fits the unsigned 31 bits.
  logic [SmallBits-1:0] coef_bits;
  logic [SmallBits-1:0] magnitude_d;
  logic [SmallBits-1:0] magnitude_q;
  logic [ElemWidth-1:0] elem_q;

  assign coef_bits   = coef_i;
  assign magnitude_d = coef_bits[SmallBits-1] ? (~coef_bits + SmallBits'(1)) : coef_bits;

  always_ff @(posedge clk_i) begin
    magnitude_q <= magnitude_d;
    elem_q      <= elem_i;
  end

  // STAGE 2: |s| * w
  wide_t prod_sum_d;
  wide_t prod_carry_d;
  wide_t prod_sum_q;
  wide_t prod_carry_q;

  ksv_small_mul #(
      .Width   (ElemWidth),
      .OutWidth(AddWidth)
  ) u_mul_elem (
      .a_i    (magnitude_q),
      .b_i    (elem_q),
      .sum_o  (prod_sum_d),
      .carry_o(prod_carry_d)
  );

  always_ff @(posedge clk_i) begin
    prod_sum_q   <= prod_sum_d;
    prod_carry_q <= prod_carry_d;
  end

  // STAGES 3 AND 4: x
  add_part_t              prod_part_q;
  // x is below 2^(ElemWidth+31), so the top of the sum is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t                  prod_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [XWidth-1:0] x_q;

  assign prod_full = resolve(prod_part_q);

  always_ff @(posedge clk_i) begin
    prod_part_q <= add_pieces(prod_sum_q, prod_carry_q, 1'b0);
    x_q         <= prod_full[XWidth-1:0];
  end

  // X DELAY LINE
  // Only the low RemWidth bits of x take part in r = x - qhat * p.
  logic [RemWidth-1:0] x_delay_q[StageShift:StageQuotMul];

  always_ff @(posedge clk_i) begin
    x_delay_q[StageShift] <= x_q[RemWidth-1:0];
    for (int k = StageShift + 1; k <= StageQuotMul; k++) begin
      x_delay_q[k] <= x_delay_q[k-1];
    end
  end

  // STAGE 5: q1 = x >> (n - 1)
  // q1 is below 2^31.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [XWidth-1:0]    x_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SmallBits-1:0] q1_q;

  assign x_shifted = x_q >> shift_q;

  always_ff @(posedge clk_i) begin
    q1_q <= x_shifted[SmallBits-1:0];
  end

  // STAGE 6: q1 * mu
  // Rows of 64 bits: {q1h*mu1, q0*mu0}, q0*mu1 << 16, q1h*mu0 << 16 and the top bit of mu.
  logic [ DigitBits-1:0] q1_low;
  logic [  HighBits-1:0] q1_high;
  logic [ DigitBits-1:0] mu_low;
  logic [ DigitBits-1:0] mu_mid;
  logic                  mu_top;
  logic [MuProdBits-1:0] mu_row             [4];
  logic [MuProdBits-1:0] mu_first_sum;
  logic [MuProdBits-2:0] mu_first_majority;
  logic [MuProdBits-1:0] mu_first_carry;
  logic [MuProdBits-2:0] mu_second_majority;
  logic [MuProdBits-1:0] mu_sum_q;
  logic [MuProdBits-1:0] mu_carry_q;

  assign q1_low = q1_q[DigitBits-1:0];
  assign q1_high = q1_q[SmallBits-1:DigitBits];
  assign mu_low = mu_q[DigitBits-1:0];
  assign mu_mid = mu_q[2*DigitBits-1:DigitBits];
  assign mu_top = mu_q[MuBits-1];

  assign mu_row[0] = {
    (2 * DigitBits)'(q1_high) * (2 * DigitBits)'(mu_mid),
    (2 * DigitBits)'(q1_low) * (2 * DigitBits)'(mu_low)
  };
  assign mu_row[1] = MuProdBits'((2 * DigitBits)'(q1_low) * (2 * DigitBits)'(mu_mid)) << DigitBits;
  assign mu_row[2] = MuProdBits'((2 * DigitBits)'(q1_high) * (2 * DigitBits)'(mu_low)) << DigitBits;
  assign mu_row[3] = {
    1'b0, q1_high & {HighBits{mu_top}}, q1_low & {DigitBits{mu_top}}, (2 * DigitBits)'(0)
  };

  assign mu_first_sum = mu_row[0] ^ mu_row[1] ^ mu_row[2];
  assign mu_first_majority  = (mu_row[0][MuProdBits-2:0] & mu_row[1][MuProdBits-2:0])
                            | (mu_row[0][MuProdBits-2:0] & mu_row[2][MuProdBits-2:0])
                            | (mu_row[1][MuProdBits-2:0] & mu_row[2][MuProdBits-2:0]);
  assign mu_first_carry = {mu_first_majority, 1'b0};
  assign mu_second_majority = (mu_first_sum[MuProdBits-2:0] & mu_first_carry[MuProdBits-2:0])
                            | (mu_first_sum[MuProdBits-2:0] & mu_row[3][MuProdBits-2:0])
                            | (mu_first_carry[MuProdBits-2:0] & mu_row[3][MuProdBits-2:0]);

  always_ff @(posedge clk_i) begin
    mu_sum_q   <= mu_first_sum ^ mu_first_carry ^ mu_row[3];
    mu_carry_q <= {mu_second_majority, 1'b0};
  end

  // STAGE 7: qhat = (q1 * mu) >> 33
  // The low 33 bits only feed carries into qhat.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MuProdBits-1:0] mu_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ SmallBits-1:0] quot_q;

  assign mu_prod = mu_sum_q + mu_carry_q;

  always_ff @(posedge clk_i) begin
    quot_q <= mu_prod[MuProdBits-1:MuBits];
  end

  // STAGE 8: qhat * p
  wide_t quot_sum_d;
  wide_t quot_carry_d;
  wide_t quot_sum_q;
  wide_t quot_carry_q;

  ksv_small_mul #(
      .Width   (ElemWidth),
      .OutWidth(AddWidth)
  ) u_mul_quot (
      .a_i    (quot_q),
      .b_i    (modulus_q),
      .sum_o  (quot_sum_d),
      .carry_o(quot_carry_d)
  );

  always_ff @(posedge clk_i) begin
    quot_sum_q   <= quot_sum_d;
    quot_carry_q <= quot_carry_d;
  end

  // STAGE 9: x - qhat * p IN CARRY-SAVE FORM
  // x + ~S + ~C + 2: one +1 goes into the free bit of the carry row, the other is the carry in.
  wide_t x_wide;
  wide_t quot_sum_inv;
  wide_t quot_carry_inv;
  logic [AddWidth-2:0] rem_majority;
  wide_t rem_sum_q;
  wide_t rem_carry_q;

  assign x_wide = AddWidth'(x_delay_q[StageQuotMul]);
  assign quot_sum_inv = ~quot_sum_q;
  assign quot_carry_inv = ~quot_carry_q;
  assign rem_majority   = (x_wide[AddWidth-2:0] & quot_sum_inv[AddWidth-2:0])
                        | (x_wide[AddWidth-2:0] & quot_carry_inv[AddWidth-2:0])
                        | (quot_sum_inv[AddWidth-2:0] & quot_carry_inv[AddWidth-2:0]);

  always_ff @(posedge clk_i) begin
    rem_sum_q   <= x_wide ^ quot_sum_inv ^ quot_carry_inv;
    rem_carry_q <= {rem_majority, 1'b1};
  end

  // STAGES 10 AND 11: r
  add_part_t                rem_part_q;
  // r is below 2^RemWidth.
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t                    rem_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [RemWidth-1:0] rem_q;

  assign rem_full = resolve(rem_part_q);

  always_ff @(posedge clk_i) begin
    rem_part_q <= add_pieces(rem_sum_q, rem_carry_q, 1'b1);
    rem_q      <= rem_full[RemWidth-1:0];
  end

  // STAGES 12 AND 13: CONDITIONAL SUBTRACTIONS
  wide_t                     sub_once_full;
  wide_t                     sub_twice_full;
  add_part_t                 sub_once_part_q;
  add_part_t                 sub_twice_part_q;
  // r is taken unchanged only when it is already below p.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [ RemWidth-1:0] rem_delay_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ElemWidth-1:0] reduced_d;
  logic      [ElemWidth-1:0] reduced_q;

  always_ff @(posedge clk_i) begin
    sub_once_part_q  <= add_pieces(AddWidth'(rem_q), ~AddWidth'(modulus_q), 1'b1);
    sub_twice_part_q <= add_pieces(AddWidth'(rem_q), ~AddWidth'({modulus_q, 1'b0}), 1'b1);
    rem_delay_q      <= rem_q;
  end

  assign sub_once_full  = resolve(sub_once_part_q);
  assign sub_twice_full = resolve(sub_twice_part_q);

  always_comb begin
    if (!sub_twice_full[SignBit]) begin
      reduced_d = sub_twice_full[ElemWidth-1:0];
    end else if (!sub_once_full[SignBit]) begin
      reduced_d = sub_once_full[ElemWidth-1:0];
    end else begin
      reduced_d = rem_delay_q[ElemWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    reduced_q <= reduced_d;
  end

  // STAGES 14 AND 15: NEGATION
  // A negative coefficient gives p - m, except that m = 0 stays 0 and never becomes p.
  add_part_t                 neg_part_q;
  // p - m is below p.
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t                     neg_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ElemWidth-1:0] reduced_delay_q;
  logic                      reduced_zero_q;
  logic      [ElemWidth-1:0] result_q;

  always_ff @(posedge clk_i) begin
    neg_part_q      <= add_pieces(AddWidth'(modulus_q), ~AddWidth'(reduced_q), 1'b1);
    reduced_delay_q <= reduced_q;
    reduced_zero_q  <= (reduced_q == '0);
  end

  assign neg_full = resolve(neg_part_q);

  always_ff @(posedge clk_i) begin
    if (negative_q[StageNegAdd] && !reduced_zero_q) begin
      result_q <= neg_full[ElemWidth-1:0];
    end else begin
      result_q <= reduced_delay_q;
    end
  end

  assign out_valid_o = valid_q[Latency];
  assign result_o    = result_q;
  assign meta_o      = meta_q[Latency];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [   Latency:1] contract_q;
  logic [RemWidth-1:0] modulus_triple;

  always_ff @(posedge clk_i) begin
    contract_q <= {contract_q[Latency-1:1], elem_i < modulus_i};
  end

  assign modulus_triple = RemWidth'(modulus_q) + RemWidth'({modulus_q, 1'b0});

  property p_result_below_modulus;
    @(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && contract_q[Latency] |-> result_o < modulus_q;
  endproperty
  assert property (p_result_below_modulus);

  // Barrett bound: qhat is at most two below the true quotient
  property p_rem_below_triple;
    @(posedge clk_i) disable iff (!rst_ni)
      valid_q[StageRem] && contract_q[StageRem] |-> rem_q < modulus_triple;
  endproperty
  assert property (p_rem_below_triple);

  property p_fixed_latency;
    @(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##Latency out_valid_o;
  endproperty
  assert property (p_fixed_latency);

  property p_no_spurious_output;
    // verilator lint_off TICKCOUNT
    // The check needs the whole pipeline depth of history, which is cheap in a unit test.
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> $past(
        in_valid_i, Latency
    );
  // verilator lint_on TICKCOUNT
  endproperty
  assert property (p_no_spurious_output);

  initial begin
    assert (ElemWidth >= 2 * DigitBits && Latency <= 24)
    else $fatal(1, "ksv_small needs ElemWidth of at least 32 and a latency within 24");
  end
`endif

endmodule
