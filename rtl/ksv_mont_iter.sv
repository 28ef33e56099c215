// One radix-2^16 Montgomery digit iteration that holds each operand pair for two cycles.
module ksv_mont_iter #(
    parameter  int unsigned ElemWidth  = 256,
    localparam int unsigned DigitWidth = 16,
    localparam int unsigned NumDigits  = ElemWidth / DigitWidth,
    localparam int unsigned AccWidth   = ElemWidth + DigitWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Running sum T = sum + carry + low_carry from the previous iteration
    input logic                 in_valid_i,
    input logic [ElemWidth-1:0] sum_i,
    input logic [ElemWidth-1:0] carry_i,
    input logic                 low_carry_i,

    // Operands, held by the parent for both cycles of the pair
    input logic [ ElemWidth-1:0] a_i,
    input logic [DigitWidth-1:0] a_ninv_i,   // a[15:0] * n' mod 2^16
    input logic [DigitWidth-1:0] b_digit_i,
    input logic [ ElemWidth-1:0] modulus_i,
    input logic [DigitWidth-1:0] ninv_i,

    output logic                 out_valid_o,
    output logic [ElemWidth-1:0] sum_o,
    output logic [ElemWidth-1:0] carry_o,
    output logic                 low_carry_o
);

  // PHASE CONTROL
  logic first_q;  // pair in its first cycle: T + a * b_i
  logic second_q;  // pair in its second cycle: + m * p, then shift

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= 1'b0;
      second_q <= 1'b0;
    end else begin
      first_q  <= in_valid_i;
      second_q <= first_q;
    end
  end

  assign out_valid_o = second_q;

  // ACCUMULATOR STATE
  logic [    AccWidth-1:0] acc_sum_q;
  logic [    AccWidth-1:0] acc_carry_q;
  logic                    low_carry_q;
  logic [  DigitWidth-1:0] quotient_q;

  // SHARED MULTIPLIERS
  logic [   ElemWidth-1:0] mul_wide;
  logic [  DigitWidth-1:0] mul_digit;
  logic [2*DigitWidth-1:0] product     [NumDigits];

  assign mul_wide  = second_q ? modulus_i : a_i;
  assign mul_digit = second_q ? quotient_q : b_digit_i;

  for (genvar j = 0; j < NumDigits; j++) begin : gen_mul
    assign product[j] = mul_wide[j*DigitWidth+:DigitWidth] * mul_digit;
  end

  // Products of even and of odd digits do not overlap, so each set packs into one vector
  logic [AccWidth-1:0] product_even;
  logic [AccWidth-1:0] product_odd;

  always_comb begin
    product_even = '0;
    product_odd  = '0;
    for (int unsigned k = 0; 2 * k < NumDigits; k++) begin
      product_even[2*k*DigitWidth+:2*DigitWidth] = product[2*k];
    end
    for (int unsigned k = 0; 2 * k + 1 < NumDigits; k++) begin
      product_odd[(2*k+1)*DigitWidth+:2*DigitWidth] = product[2*k+1];
    end
  end

  // QUOTIENT DIGIT
  // m = (T + a * b_i) * n' mod 2^16 is expanded over the redundant low digits and the precomputed
  // a[15:0] * n', so the low digit of T is never resolved on this path.
  logic [DigitWidth-1:0] quotient;

  assign quotient = acc_sum_q[DigitWidth-1:0] * ninv_i
                  + acc_carry_q[DigitWidth-1:0] * ninv_i
                  + ({DigitWidth{low_carry_q}} & ninv_i)
                  + a_ninv_i * b_digit_i;

  // 4:2 COMPRESSION
  // The exact sum stays below 2^AccWidth for a < p, so the carries off the top are zero and dropped.
  logic [AccWidth-1:0] level1_sum;
  logic [AccWidth-2:0] level1_major;
  logic [AccWidth-1:0] level1_carry;
  logic [AccWidth-1:0] level2_sum;
  logic [AccWidth-2:0] level2_major;
  logic [AccWidth-1:0] level2_carry;

  assign level1_sum = acc_sum_q ^ acc_carry_q ^ product_even;
  assign level1_major = (acc_sum_q[AccWidth-2:0] & acc_carry_q[AccWidth-2:0])
                      | (acc_sum_q[AccWidth-2:0] & product_even[AccWidth-2:0])
                      | (acc_carry_q[AccWidth-2:0] & product_even[AccWidth-2:0]);
  assign level1_carry = {level1_major, first_q & low_carry_q};

  assign level2_sum = level1_sum ^ level1_carry ^ product_odd;
  assign level2_major = (level1_sum[AccWidth-2:0] & level1_carry[AccWidth-2:0])
                      | (level1_sum[AccWidth-2:0] & product_odd[AccWidth-2:0])
                      | (level1_carry[AccWidth-2:0] & product_odd[AccWidth-2:0]);
  assign level2_carry = {level2_major, 1'b0};

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      acc_sum_q   <= AccWidth'(sum_i);
      acc_carry_q <= AccWidth'(carry_i);
      low_carry_q <= low_carry_i;
    end else if (first_q) begin
      acc_sum_q   <= level2_sum;
      acc_carry_q <= level2_carry;
      quotient_q  <= quotient;
    end
  end

  // SHIFT BY ONE DIGIT
  // The low digits of sum and carry add to 0 or 2^16, so their carry is set exactly when
  // the sum digit is nonzero.
  assign sum_o       = level2_sum[AccWidth-1:DigitWidth];
  assign carry_o     = level2_carry[AccWidth-1:DigitWidth];
  assign low_carry_o = |level2_sum[DigitWidth-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [DigitWidth-1:0] low_digit;

  assign low_digit = level2_sum[DigitWidth-1:0] + level2_carry[DigitWidth-1:0];

  property p_no_overlap;
    @(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !first_q;
  endproperty
  assert property (p_no_overlap);

  property p_low_digit_cleared;
    @(posedge clk_i) disable iff (!rst_ni) second_q |-> low_digit == '0;
  endproperty
  assert property (p_low_digit_cleared);
`endif

endmodule
