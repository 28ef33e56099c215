// Two-port RAM wrapper, one read port and one write port, registered read.

// CONTRACT
// A read and a write are both taken in every cycle, at any two addresses. Read data
// appears the cycle after rd_en_i and holds until the next read. A read of the address
// written in the same cycle returns the old contents. Contents are undefined until written.
//
// An array of FlopMaxBits or fewer bits is built from flops. A larger one is tiled in width
// and depth onto one kind of fakeregfile macro, which has a read and a write port of its
// own, with the write mask tied high. The macro is chosen for the least area of its tiles,
// each taken as its LEF outline plus the 2 um placement halo on every side, so that unused
// bits and the macro count are both charged. Only the addressed tile row is enabled, and
// the row of the last read is registered to select its held output.
//
// FlopMaxBits is 4,096 in the product, the largest memory that the flow builds from flops.
// Layout runs lower it so that their reduced arrays stay on macros as in the full build.
module ksv_ram_1r1w #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter int unsigned FlopMaxBits = 4096,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni, // assertions only

    input logic                wr_en_i,
    input logic [AddrBits-1:0] wr_addr_i,
    input logic [   Width-1:0] wr_data_i,

    input  logic                rd_en_i,
    input  logic [AddrBits-1:0] rd_addr_i,
    output logic [   Width-1:0] rd_data_o
);

  // MACRO SELECTION
  localparam int unsigned NumMacros = 3;

  // 0: fakeregfile_128x64, 1: fakeregfile_64x64, 2: fakeregfile_32x46
  function automatic int unsigned macro_depth(int unsigned m);
    case (m)
      0:       return 128;
      1:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned m);
    case (m)
      0, 1:    return 64;
      default: return 46;
    endcase
  endfunction

  // LEF outline with the 2 um halo on every side, in 0.001 um2
  function automatic longint unsigned macro_footprint(int unsigned m);
    case (m)
      0:       return 464736;  // (8.36 + 4) x (33.60 + 4)
      1:       return 395520;  // (8.36 + 4) x (28.00 + 4)
      default: return 209664;  // (6.08 + 4) x (16.80 + 4)
    endcase
  endfunction

  function automatic int unsigned macro_tiles(int unsigned m);
    return ((Depth + macro_depth(m) - 1) / macro_depth(m)) *
        ((Width + macro_width(m) - 1) / macro_width(m));
  endfunction

  // Least footprint, then fewest tiles, then the lowest index
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    for (int unsigned m = 1; m < NumMacros; m++) begin
      longint unsigned cost = longint'(macro_tiles(m)) * macro_footprint(m);
      longint unsigned best_cost = longint'(macro_tiles(best)) * macro_footprint(best);
      if (cost < best_cost || (cost == best_cost && macro_tiles(m) < macro_tiles(best))) begin
        best = m;
      end
    end
    return best;
  endfunction

  localparam bit UseFlops = (Depth * Width <= FlopMaxBits);
  localparam int unsigned Macro = pick_macro();
  localparam int unsigned MacDepth = macro_depth(Macro);
  localparam int unsigned MacWidth = macro_width(Macro);
  localparam int unsigned MacAddr = $clog2(MacDepth);
  localparam int unsigned Rows = (Depth + MacDepth - 1) / MacDepth;
  localparam int unsigned Cols = (Width + MacWidth - 1) / MacWidth;
  localparam int unsigned PadWidth = Cols * MacWidth;
  localparam int unsigned RowBits = (AddrBits > MacAddr) ? AddrBits - MacAddr : 1;

  if (UseFlops) begin : gen_flops
    // BEHAVIORAL MODEL
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end
  end else begin : gen_macros
    logic [ MacAddr-1:0] wr_word;
    logic [ MacAddr-1:0] rd_word;
    logic [ RowBits-1:0] wr_row;
    logic [ RowBits-1:0] rd_row;
    logic [PadWidth-1:0] wr_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PadWidth-1:0] rd_pad  [Rows];  // bits above Width are unused
    /* verilator lint_on UNUSEDSIGNAL */

    if (AddrBits > MacAddr) begin : gen_split
      assign wr_word = wr_addr_i[MacAddr-1:0];
      assign rd_word = rd_addr_i[MacAddr-1:0];
      assign wr_row  = wr_addr_i[AddrBits-1:MacAddr];
      assign rd_row  = rd_addr_i[AddrBits-1:MacAddr];
    end else begin : gen_one_row
      assign wr_word = MacAddr'(wr_addr_i);
      assign rd_word = MacAddr'(rd_addr_i);
      assign wr_row  = '0;
      assign rd_row  = '0;
    end

    assign wr_pad = PadWidth'(wr_data_i);

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic wr_sel;
      logic rd_sel;

      assign wr_sel = wr_en_i && (wr_row == RowBits'(r));
      assign rd_sel = rd_en_i && (rd_row == RowBits'(r));

      for (genvar c = 0; c < Cols; c++) begin : gen_col
        if (Macro == 0) begin : gen_rf128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (rd_sel),
              .wen_in   (wr_sel),
              .raddr_in (rd_word),
              .waddr_in (wr_word),
              .wdata_in (wr_pad[c*MacWidth+:MacWidth]),
              .wmask_in ('1),
              .rdata_out(rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 1) begin : gen_rf64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (rd_sel),
              .wen_in   (wr_sel),
              .raddr_in (rd_word),
              .waddr_in (wr_word),
              .wdata_in (wr_pad[c*MacWidth+:MacWidth]),
              .wmask_in ('1),
              .rdata_out(rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else begin : gen_rf32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (rd_sel),
              .wen_in   (wr_sel),
              .raddr_in (rd_word),
              .waddr_in (wr_word),
              .wdata_in (wr_pad[c*MacWidth+:MacWidth]),
              .wmask_in ('1),
              .rdata_out(rd_pad[r][c*MacWidth+:MacWidth])
          );
        end
      end
    end

    if (Rows > 1) begin : gen_row_mux
      logic [RowBits-1:0] rd_row_q;

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data_o = rd_pad[rd_row_q][Width-1:0];
    end else begin : gen_no_row_mux
      assign rd_data_o = rd_pad[0][Width-1:0];
    end
  end

  // ASSERTIONS
  if (FlopMaxBits > 4096) begin : gen_flop_limit
    $error("FlopMaxBits is above the 4,096 bits that the flow builds from flops");
  end

`ifndef SYNTHESIS
  property p_wr_addr_range;
    @(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> (32'(wr_addr_i) < Depth);
  endproperty
  assert property (p_wr_addr_range);

  property p_rd_addr_range;
    @(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> (32'(rd_addr_i) < Depth);
  endproperty
  assert property (p_rd_addr_range);
`endif

endmodule
