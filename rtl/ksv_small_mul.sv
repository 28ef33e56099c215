// Carry-save product of a 31-bit multiplier and a wide multiplicand from 16-bit digit products.
module ksv_small_mul
  import ksv_pkg::*;
#(
    parameter int unsigned Width    = 256,
    parameter int unsigned OutWidth = 320
) (
    input  logic [SmallBits-1:0] a_i,
    input  logic [ Width-1:0]    b_i,
    output logic [OutWidth-1:0]  sum_o,
    output logic [OutWidth-1:0]  carry_o
);

  localparam int unsigned DigitBits = 16;
  localparam int unsigned ProdBits = 2 * DigitBits;
  localparam int unsigned NumDigits = (Width + DigitBits - 1) / DigitBits;
  localparam int unsigned PadWidth = NumDigits * DigitBits;
  localparam int unsigned HighBits = SmallBits - DigitBits;
  localparam int unsigned MinOutWidth = PadWidth + ProdBits;

  // DIGIT PRODUCTS
  logic [DigitBits-1:0] a_low;
  logic [ HighBits-1:0] a_high;
  logic [ PadWidth-1:0] b_pad;
  logic [ ProdBits-1:0] prod_low [NumDigits];
  logic [ ProdBits-1:0] prod_high[NumDigits];

  assign a_low  = a_i[DigitBits-1:0];
  assign a_high = a_i[SmallBits-1:DigitBits];
  assign b_pad  = PadWidth'(b_i);

  for (genvar i = 0; i < NumDigits; i++) begin : gen_digit
    assign prod_low[i]  = ProdBits'(a_low) * ProdBits'(b_pad[i*DigitBits+:DigitBits]);
    assign prod_high[i] = ProdBits'(a_high) * ProdBits'(b_pad[i*DigitBits+:DigitBits]);
  end

  // NON-OVERLAPPING ROWS
  // Digit products of one parity sit 32 bits apart, so each row is a plain concatenation.
  logic [OutWidth-1:0] low_even;
  logic [OutWidth-1:0] low_odd;
  logic [OutWidth-1:0] high_even;
  logic [OutWidth-1:0] high_odd;

  always_comb begin
    low_even  = '0;
    low_odd   = '0;
    high_even = '0;
    high_odd  = '0;
    for (int i = 0; i < NumDigits; i++) begin
      if ((i & 1) == 0) begin
        low_even[i*DigitBits+:ProdBits]      = prod_low[i];
        high_even[(i+1)*DigitBits+:ProdBits] = prod_high[i];
      end else begin
        low_odd[i*DigitBits+:ProdBits]      = prod_low[i];
        high_odd[(i+1)*DigitBits+:ProdBits] = prod_high[i];
      end
    end
  end

  // 4:2 COMPRESSION
  // The top majority bit would carry out of the row, and the product never reaches it.
  localparam int unsigned Top = OutWidth - 2;

  logic [OutWidth-1:0] first_sum;
  logic [       Top:0] first_majority;
  logic [OutWidth-1:0] first_carry;
  logic [       Top:0] second_majority;

  assign first_sum = low_even ^ low_odd ^ high_even;
  assign first_majority  = (low_even[Top:0] & low_odd[Top:0]) | (low_even[Top:0] & high_even[Top:0])
                         | (low_odd[Top:0] & high_even[Top:0]);
  assign first_carry = {first_majority, 1'b0};

  assign sum_o = first_sum ^ first_carry ^ high_odd;
  assign second_majority = (first_sum[Top:0] & first_carry[Top:0])
                         | (first_sum[Top:0] & high_odd[Top:0])
                         | (first_carry[Top:0] & high_odd[Top:0]);
  assign carry_o = {second_majority, 1'b0};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (OutWidth >= MinOutWidth)
    else $fatal(1, "ksv_small_mul needs OutWidth of at least %0d", MinOutWidth);
  end
`endif

endmodule
