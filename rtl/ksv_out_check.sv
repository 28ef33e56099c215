// Satisfiability checker: tests Az * Bz = Cz per row on its own Montgomery multiplier.
module ksv_out_check
  import ksv_pkg::*;
#(
    parameter ksv_cfg_t Cfg = KsvFullCfg
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */  // only the domain and the modulus context are used
    input ksv_job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     job_start_i,

    input  logic         push_i,
    input  ksv_row_out_t row_i,
    output logic         room_o,

    output ksv_check_t check_o,
    output logic       idle_o
);

  localparam int unsigned Width = Cfg.ElemWidth;
  localparam int unsigned MontMaxLatency = 64;
  localparam int unsigned RamFlopMaxBits = 4096;  // largest ksv_ram_1r1w built from flops

  typedef logic [Width-1:0] value_t;

  typedef struct packed {
    row_t   row;
    value_t az;
    value_t bz;
    value_t cz;
  } in_row_t;

  typedef struct packed {
    row_t   row;
    value_t expect_value;  // Cz in the Montgomery domain, 0 in the standard domain
  } retire_t;

  // A RAM at a reduced ElemWidth is deepened by doubling until it is larger
  // than a flop RAM, so that a layout of a narrow build keeps the macros of
  // the full build. At ElemWidth 256 both depths are the minimum.
  function automatic int unsigned macro_depth(int unsigned depth, int unsigned width);
    int unsigned result = depth;
    for (int i = 0; i < 16; i++) begin
      if (result * width <= RamFlopMaxBits) begin
        result = 2 * result;
      end
    end
    return result;
  endfunction

  localparam int unsigned InDepth = macro_depth(16, $bits(in_row_t));
  // Rows between the input RAM read and the compare. One row per two
  // cycles over the multiplier latency, plus the stages around it.
  localparam int unsigned RetireDepth = macro_depth(MontMaxLatency / 2 + 8, $bits(retire_t));
  localparam int unsigned InPtrBits = $clog2(InDepth);
  localparam int unsigned InCountBits = $clog2(InDepth + 1);
  localparam int unsigned RetPtrBits = $clog2(RetireDepth);
  localparam int unsigned RetCountBits = $clog2(RetireDepth + 1);
  localparam int unsigned PieceWidth = 64;
  localparam int unsigned NumPieces = (Width + PieceWidth - 1) / PieceWidth;

  typedef logic [InPtrBits-1:0] in_ptr_t;
  typedef logic [RetPtrBits-1:0] ret_ptr_t;

  function automatic in_ptr_t next_in_ptr(in_ptr_t ptr);
    return (ptr == in_ptr_t'(InDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic ret_ptr_t next_ret_ptr(ret_ptr_t ptr);
    return (ptr == ret_ptr_t'(RetireDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  value_t modulus;
  logic   mont_domain;

  assign modulus     = job_i.ctx.modulus[Width-1:0];
  assign mont_domain = job_i.desc.mont_domain;

  // INPUT RAM
  in_ptr_t                    in_wr_ptr_q;
  in_ptr_t                    in_rd_ptr_q;
  logic    [ InCountBits-1:0] in_count_q;
  logic    [RetCountBits-1:0] outstanding_q;  // rows read and not yet compared
  in_row_t                    in_entry;
  in_row_t                    in_row;
  logic                       issue;
  logic                       stage1_q;
  logic                       stage2_q;
  logic                       compare_q;

  // One read per two cycles. The RAM output holds the row for both stages,
  // so the next read waits until the second stage has taken it.
  assign issue = (in_count_q != '0) && !stage1_q && (outstanding_q != RetCountBits'(RetireDepth));

  assign in_entry.row = row_i.row;
  assign in_entry.az = row_i.az[Width-1:0];
  assign in_entry.bz = row_i.bz[Width-1:0];
  assign in_entry.cz = row_i.cz[Width-1:0];

  ksv_ram_1r1w #(
      .Depth(InDepth),
      .Width($bits(in_row_t))
  ) u_in_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (push_i),
      .wr_addr_i(in_wr_ptr_q),
      .wr_data_i(in_entry),
      .rd_en_i  (issue),
      .rd_addr_i(in_rd_ptr_q),
      .rd_data_o(in_row)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_wr_ptr_q   <= '0;
      in_rd_ptr_q   <= '0;
      in_count_q    <= '0;
      outstanding_q <= '0;
      stage1_q      <= 1'b0;
      stage2_q      <= 1'b0;
    end else begin
      if (push_i) begin
        in_wr_ptr_q <= next_in_ptr(in_wr_ptr_q);
      end
      if (issue) begin
        in_rd_ptr_q <= next_in_ptr(in_rd_ptr_q);
      end
      in_count_q    <= in_count_q + InCountBits'(push_i) - InCountBits'(issue);
      outstanding_q <= outstanding_q + RetCountBits'(issue) - RetCountBits'(compare_q);
      stage1_q      <= issue;
      stage2_q      <= stage1_q;
    end
  end

  // ADDEND p - Cz
  // Carry-select in 64-bit pieces: both borrow cases in the first stage,
  // the borrow chain in the second.
  value_t                 cz;
  logic   [NumPieces-1:0] borrow0_q;
  logic   [NumPieces-1:0] borrow1_q;
  value_t                 diff0_q;
  value_t                 diff1_q;
  logic                   cz_zero_q;
  value_t                 addend;
  /* verilator lint_off UNUSEDSIGNAL */  // no borrow leaves the top piece, because Cz < p
  logic   [  NumPieces:0] borrow;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cz = in_row.cz;

  for (genvar k = 0; k < NumPieces; k++) begin : gen_piece
    localparam int unsigned Lo = k * PieceWidth;
    localparam int unsigned W = (Lo + PieceWidth <= Width) ? PieceWidth : Width - Lo;

    logic [W:0] diff0;
    logic [W:0] diff1;

    assign diff0 = {1'b0, modulus[Lo+:W]} - {1'b0, cz[Lo+:W]};
    assign diff1 = {1'b0, modulus[Lo+:W]} - {1'b0, cz[Lo+:W]} - 1'b1;

    always_ff @(posedge clk_i) begin
      if (stage1_q) begin
        diff0_q[Lo+:W] <= diff0[W-1:0];
        diff1_q[Lo+:W] <= diff1[W-1:0];
        borrow0_q[k]   <= diff0[W];
        borrow1_q[k]   <= diff1[W];
      end
    end

    assign addend[Lo+:W] = borrow[k] ? diff1_q[Lo+:W] : diff0_q[Lo+:W];
    assign borrow[k+1]   = borrow[k] ? borrow1_q[k] : borrow0_q[k];
  end

  assign borrow[0] = 1'b0;

  always_ff @(posedge clk_i) begin
    if (stage1_q) begin
      cz_zero_q <= (cz == '0);
    end
  end

  // MULTIPLIER
  // Montgomery domain: MontMul(Az, Bz) must equal Cz. Standard domain: the
  // addend p - Cz makes a satisfied row give exactly 0.
  value_t   mont_addend;
  logic     mont_valid;
  value_t   mont_result;
  ret_ptr_t mont_meta;
  ret_ptr_t ret_wr_ptr_q;
  ret_ptr_t ret_rd_ptr_q;
  retire_t  ret_entry;
  retire_t  ret_head;

  assign mont_addend = (mont_domain || cz_zero_q) ? '0 : addend;

  ksv_mont #(
      .ElemWidth(Width),
      .meta_t   (ret_ptr_t)
  ) u_mont (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stage2_q),
      .a_i        (in_row.az),
      .b_i        (in_row.bz),
      .addend_i   (mont_addend),
      .meta_i     (ret_wr_ptr_q),
      .modulus_i  (modulus),
      .ninv_i     (job_i.ctx.mont_ninv),
      .out_valid_o(mont_valid),
      .result_o   (mont_result),
      .meta_o     (mont_meta)
  );

  // RETIRE RAM
  assign ret_entry.row          = in_row.row;
  assign ret_entry.expect_value = mont_domain ? cz : '0;

  ksv_ram_1r1w #(
      .Depth(RetireDepth),
      .Width($bits(retire_t))
  ) u_ret_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (stage2_q),
      .wr_addr_i(ret_wr_ptr_q),
      .wr_data_i(ret_entry),
      .rd_en_i  (mont_valid),
      .rd_addr_i(ret_rd_ptr_q),
      .rd_data_o(ret_head)
  );

  // COMPARE
  value_t     result_q;
  ret_ptr_t   result_meta_q;
  ret_ptr_t   compare_ptr_q;
  ksv_check_t check_q;
  logic       fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_wr_ptr_q <= '0;
      ret_rd_ptr_q <= '0;
      compare_q    <= 1'b0;
    end else begin
      if (stage2_q) begin
        ret_wr_ptr_q <= next_ret_ptr(ret_wr_ptr_q);
      end
      if (mont_valid) begin
        ret_rd_ptr_q <= next_ret_ptr(ret_rd_ptr_q);
      end
      compare_q <= mont_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mont_valid) begin
      result_q      <= mont_result;
      result_meta_q <= mont_meta;
      compare_ptr_q <= ret_rd_ptr_q;
    end
  end

  assign fail = compare_q && (result_q != ret_head.expect_value);

  // Rows are compared in release order, so the first failure is the lowest row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
    end else if (job_start_i) begin
      check_q <= '0;
    end else if (fail && !check_q.valid) begin
      check_q.valid <= 1'b1;
      check_q.row   <= ret_head.row;
    end
  end

  assign check_o = check_q;
  assign room_o  = (in_count_q != InCountBits'(InDepth));
  assign idle_o  = (in_count_q == '0) && (outstanding_q == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_push_room;
    @(posedge clk_i) disable iff (!rst_ni) push_i |-> room_o;
  endproperty
  assert property (p_push_room);

  property p_in_count_bound;
    @(posedge clk_i) disable iff (!rst_ni) in_count_q <= InCountBits'(InDepth);
  endproperty
  assert property (p_in_count_bound);

  property p_outstanding_bound;
    @(posedge clk_i) disable iff (!rst_ni) outstanding_q <= RetCountBits'(RetireDepth);
  endproperty
  assert property (p_outstanding_bound);

  // The multiplier returns rows in issue order
  property p_retire_order;
    @(posedge clk_i) disable iff (!rst_ni) compare_q |-> (result_meta_q == compare_ptr_q);
  endproperty
  assert property (p_retire_order);

  property p_retire_nonempty;
    @(posedge clk_i) disable iff (!rst_ni) mont_valid |-> (outstanding_q != '0);
  endproperty
  assert property (p_retire_nonempty);

  property p_start_idle;
    @(posedge clk_i) disable iff (!rst_ni) job_start_i |-> idle_o;
  endproperty
  assert property (p_start_idle);

  property p_rows_in_order;
    @(posedge clk_i) disable iff (!rst_ni)
      compare_q && check_q.valid |-> (ret_head.row > check_q.row);
  endproperty
  assert property (p_rows_in_order);
`endif

endmodule
