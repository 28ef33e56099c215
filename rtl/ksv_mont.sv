// Pipelined Montgomery multiplier computing (a * b + addend) * 2^-ElemWidth mod p.
module ksv_mont #(
    parameter int unsigned ElemWidth = 256,
    parameter type         meta_t    = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  in_valid_i,
    input logic  [ElemWidth-1:0] a_i,
    input logic  [ElemWidth-1:0] b_i,
    input logic  [ElemWidth-1:0] addend_i,
    input meta_t                 meta_i,

    input logic [        ElemWidth-1:0] modulus_i,
    input logic [ksv_pkg::NinvBits-1:0] ninv_i,

    output logic                  out_valid_o,
    output logic  [ElemWidth-1:0] result_o,
    output meta_t                 meta_o
);

  localparam int unsigned DigitWidth = 16;
  localparam int unsigned NumDigits = ElemWidth / DigitWidth;
  localparam int unsigned PieceWidth = 64;
  localparam int unsigned NumPieces = (ElemWidth + PieceWidth - 1) / PieceWidth;
  localparam int unsigned LastDigit = NumDigits - 1;

  // Cycles from in_valid_i to out_valid_o: entry, two per digit, then total, piece and output
  localparam int unsigned Latency = 2 * NumDigits + 4;

  if (NumDigits * DigitWidth != ElemWidth || NumDigits < 2) begin : gen_width_check
    $error("ksv_mont: ElemWidth must be a multiple of 16 and at least 32");
  end

  // JOB CONSTANTS
  // One local copy cuts the long path from the job registers. It lags by a cycle, which is safe
  // because both inputs are only allowed to change while the pipeline is empty.
  logic [ ElemWidth-1:0] modulus_q;
  logic [DigitWidth-1:0] ninv_q;

  always_ff @(posedge clk_i) begin
    modulus_q <= modulus_i;
    ninv_q    <= ninv_i[DigitWidth-1:0];
  end

  // ENTRY
  logic                   entry_valid_q;
  logic  [ ElemWidth-1:0] entry_a_q;
  logic  [ ElemWidth-1:0] entry_b_q;
  logic  [ ElemWidth-1:0] entry_addend_q;
  meta_t                  entry_meta_q;
  logic  [DigitWidth-1:0] entry_a_ninv;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      entry_a_q      <= a_i;
      entry_b_q      <= b_i;
      entry_addend_q <= addend_i;
      entry_meta_q   <= meta_i;
    end
  end

  assign entry_a_ninv = entry_a_q[DigitWidth-1:0] * ninv_q;

  // DIGIT ITERATIONS
  // Iteration i takes digit i of b. Each stage keeps only the digits that are still to come.
  for (genvar i = 0; i < NumDigits; i++) begin : gen_iter
    localparam int unsigned RestWidth = (NumDigits - i) * DigitWidth;

    logic                   load;
    logic  [ ElemWidth-1:0] sum_in;
    logic  [ ElemWidth-1:0] carry_in;
    logic                   low_carry_in;
    logic  [ ElemWidth-1:0] a_in;
    logic  [DigitWidth-1:0] a_ninv_in;
    logic  [ RestWidth-1:0] b_in;
    meta_t                  meta_in;

    if (i == 0) begin : gen_from_entry
      // The addend preloads the running sum
      assign load         = entry_valid_q;
      assign sum_in       = entry_addend_q;
      assign carry_in     = '0;
      assign low_carry_in = 1'b0;
      assign a_in         = entry_a_q;
      assign a_ninv_in    = entry_a_ninv;
      assign b_in         = entry_b_q;
      assign meta_in      = entry_meta_q;
    end else begin : gen_from_stage
      assign load         = gen_iter[i-1].done;
      assign sum_in       = gen_iter[i-1].sum_out;
      assign carry_in     = gen_iter[i-1].carry_out;
      assign low_carry_in = gen_iter[i-1].low_carry_out;
      assign a_in         = gen_iter[i-1].a_q;
      assign a_ninv_in    = gen_iter[i-1].a_ninv_q;
      assign b_in         = gen_iter[i-1].b_q[RestWidth+DigitWidth-1:DigitWidth];
      assign meta_in      = gen_iter[i-1].meta_q;
    end

    logic  [ ElemWidth-1:0] a_q;
    logic  [DigitWidth-1:0] a_ninv_q;
    logic  [ RestWidth-1:0] b_q;
    meta_t                  meta_q;

    always_ff @(posedge clk_i) begin
      if (load) begin
        a_q      <= a_in;
        a_ninv_q <= a_ninv_in;
        b_q      <= b_in;
        meta_q   <= meta_in;
      end
    end

    logic                 done;
    logic [ElemWidth-1:0] sum_out;
    logic [ElemWidth-1:0] carry_out;
    logic                 low_carry_out;

    ksv_mont_iter #(
        .ElemWidth(ElemWidth)
    ) u_iter (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (load),
        .sum_i      (sum_in),
        .carry_i    (carry_in),
        .low_carry_i(low_carry_in),
        .a_i        (a_q),
        .a_ninv_i   (a_ninv_q),
        .b_digit_i  (b_q[DigitWidth-1:0]),
        .modulus_i  (modulus_q),
        .ninv_i     (ninv_q),
        .out_valid_o(done),
        .sum_o      (sum_out),
        .carry_o    (carry_out),
        .low_carry_o(low_carry_out)
    );
  end

  // TOTAL IN CARRY-SAVE FORM
  // T = total_sum + total_carry + total_low, below 2p for a < p
  logic                  total_valid_q;
  logic  [ElemWidth-1:0] total_sum_q;
  logic  [ElemWidth-1:0] total_carry_q;
  logic                  total_low_q;
  meta_t                 total_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_valid_q <= 1'b0;
    end else begin
      total_valid_q <= gen_iter[LastDigit].done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_iter[LastDigit].done) begin
      total_sum_q   <= gen_iter[LastDigit].sum_out;
      total_carry_q <= gen_iter[LastDigit].carry_out;
      total_low_q   <= gen_iter[LastDigit].low_carry_out;
      total_meta_q  <= gen_iter[LastDigit].meta_q;
    end
  end

  // PIECE SUMS
  // T and T - p are added side by side in 64-bit pieces with the carries between pieces left
  // open. T - p + 2^W = S + C + low + ~p + 1, so a 3:2 row folds ~p in first and takes the low
  // carry into its free bit, and the +1 enters piece 0.
  logic [ElemWidth-1:0] not_modulus;
  logic [ElemWidth-1:0] diff_x;
  logic [ElemWidth-1:0] diff_major;
  logic [ElemWidth-1:0] diff_y;
  logic [ElemWidth-1:0] sum_piece;
  logic [ElemWidth-1:0] diff_piece;
  logic [NumPieces-1:0] sum_piece_carry;
  logic [NumPieces-1:0] diff_piece_carry;

  assign not_modulus = ~modulus_q;
  assign diff_x = total_sum_q ^ total_carry_q ^ not_modulus;
  assign diff_major  = (total_sum_q & total_carry_q)
                     | (total_sum_q & not_modulus)
                     | (total_carry_q & not_modulus);
  assign diff_y = {diff_major[ElemWidth-2:0], total_low_q};

  for (genvar k = 0; k < NumPieces; k++) begin : gen_piece_add
    localparam int unsigned Low = k * PieceWidth;
    localparam int unsigned Width = (k == NumPieces - 1) ? ElemWidth - Low : PieceWidth;

    logic sum_in_carry;
    logic diff_in_carry;

    if (k == 0) begin : gen_first
      assign sum_in_carry  = total_low_q;
      assign diff_in_carry = 1'b1;
    end else begin : gen_rest
      assign sum_in_carry  = 1'b0;
      assign diff_in_carry = 1'b0;
    end

    assign {sum_piece_carry[k], sum_piece[Low+:Width]} =
        (Width + 1)'(total_sum_q[Low+:Width])
      + (Width + 1)'(total_carry_q[Low+:Width])
      + (Width + 1)'(sum_in_carry);

    assign {diff_piece_carry[k], diff_piece[Low+:Width]} =
        (Width + 1)'(diff_x[Low+:Width])
      + (Width + 1)'(diff_y[Low+:Width])
      + (Width + 1)'(diff_in_carry);
  end

  logic                  piece_valid_q;
  logic  [ElemWidth-1:0] piece_sum_q;
  logic  [NumPieces-1:0] piece_sum_carry_q;
  logic  [ElemWidth-1:0] piece_diff_q;
  logic  [NumPieces-1:0] piece_diff_carry_q;
  logic                  piece_diff_top_q;  // weight 2^W bit of the 3:2 row
  meta_t                 piece_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_valid_q <= 1'b0;
    end else begin
      piece_valid_q <= total_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (total_valid_q) begin
      piece_sum_q        <= sum_piece;
      piece_sum_carry_q  <= sum_piece_carry;
      piece_diff_q       <= diff_piece;
      piece_diff_carry_q <= diff_piece_carry;
      piece_diff_top_q   <= diff_major[ElemWidth-1];
      piece_meta_q       <= total_meta_q;
    end
  end

  // CARRY SELECT AND CONDITIONAL SUBTRACTION
  logic [  NumPieces:0] sum_chain;  // carry into each piece
  logic [  NumPieces:0] diff_chain;
  logic [ElemWidth-1:0] sum_resolved;
  logic [ElemWidth-1:0] diff_resolved;
  logic                 at_least_modulus;

  assign sum_chain[0]  = 1'b0;
  assign diff_chain[0] = 1'b0;

  for (genvar k = 0; k < NumPieces; k++) begin : gen_piece_select
    localparam int unsigned Low = k * PieceWidth;
    localparam int unsigned Width = (k == NumPieces - 1) ? ElemWidth - Low : PieceWidth;

    assign sum_chain[k+1] = piece_sum_carry_q[k] | (&piece_sum_q[Low+:Width] & sum_chain[k]);
    assign diff_chain[k+1] = piece_diff_carry_q[k] | (&piece_diff_q[Low+:Width] & diff_chain[k]);

    assign sum_resolved[Low+:Width] = piece_sum_q[Low+:Width] + Width'(sum_chain[k]);
    assign diff_resolved[Low+:Width] = piece_diff_q[Low+:Width] + Width'(diff_chain[k]);
  end

  // T - p + 2^W reaches 2^W exactly when T >= p
  assign at_least_modulus = piece_diff_top_q | diff_chain[NumPieces];

  // OUTPUT
  logic                  out_valid_q;
  logic  [ElemWidth-1:0] out_result_q;
  meta_t                 out_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= piece_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (piece_valid_q) begin
      out_result_q <= at_least_modulus ? diff_resolved : sum_resolved;
      out_meta_q   <= piece_meta_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign result_o    = out_result_q;
  assign meta_o      = out_meta_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Issue history, and whether each pair met a < p and addend < p
  logic [Latency-1:0] issued_q;
  logic [Latency-1:0] in_contract_q;
  logic               in_contract;

  assign in_contract = (a_i < modulus_i) && (addend_i < modulus_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q      <= '0;
      in_contract_q <= '0;
    end else begin
      issued_q      <= {issued_q[Latency-2:0], in_valid_i};
      in_contract_q <= {in_contract_q[Latency-2:0], in_valid_i && in_contract};
    end
  end

  logic [DigitWidth-1:0] ninv_check;

  assign ninv_check = modulus_i[DigitWidth-1:0] * ninv_i[DigitWidth-1:0];

  property p_issue_spacing;
    @(posedge clk_i) disable iff (!rst_ni) in_valid_i |=> !in_valid_i;
  endproperty
  assert property (p_issue_spacing);

  property p_fixed_latency;
    @(posedge clk_i) disable iff (!rst_ni) out_valid_o == issued_q[Latency-1];
  endproperty
  assert property (p_fixed_latency);

  property p_result_reduced;
    @(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && in_contract_q[Latency-1] |-> result_o < modulus_i;
  endproperty
  assert property (p_result_reduced);

  property p_job_constants_stable;
    @(posedge clk_i) disable iff (!rst_ni) |issued_q |-> $stable(
        modulus_i
    ) && $stable(
        ninv_i
    );
  endproperty
  assert property (p_job_constants_stable);

  property p_modulus_odd;
    @(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> modulus_i[0] && ninv_check == '1;
  endproperty
  assert property (p_modulus_odd);

  // T is below 2^W, and T - p + 2^W below 2^(W+1)
  property p_total_fits;
    @(posedge clk_i) disable iff (!rst_ni)
      piece_valid_q && in_contract_q[Latency-2] |->
        !sum_chain[NumPieces] && !(piece_diff_top_q && diff_chain[NumPieces]);
  endproperty
  assert property (p_total_fits);
`endif

endmodule
