// Single-port RAM wrapper, one read or write per cycle, registered read.

// CONTRACT
// One access is taken in every cycle with en_i, a write when wr_i is set and a read
// otherwise. Read data appears the cycle after the read and holds until the next read,
// across writes too. Contents are undefined until written.
//
// An array of FlopMaxBits or fewer bits is built from flops. A larger one is tiled in width
// and depth onto one kind of fakeram macro (one port, no write mask). The macro is chosen
// for the least area of its tiles, each taken as its LEF outline plus the 2 um placement
// halo on every side, so that unused bits and the macro count are both charged. Only the
// addressed tile row is enabled, and the row of the last read is registered to select its
// held output.
//
// FlopMaxBits is 4,096 in the product, the largest memory that the flow builds from flops.
// Layout runs lower it so that their reduced arrays stay on macros as in the full build.
module ksv_ram_1rw #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    parameter int unsigned FlopMaxBits = 4096,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni, // assertions only

    input  logic                en_i,
    input  logic                wr_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wr_data_i,
    output logic [   Width-1:0] rd_data_o
);

  // MACRO SELECTION
  localparam int unsigned NumMacros = 15;

  // Candidates
  //   0 fakeram7_256x256
  //   1 fakeram7_64x256
  //   2 fakeram_256x128
  //   3 fakeram_256x64
  //   4 fakeram7_256x32
  //   5 fakeram7_256x34
  //   6 fakeram7_128x64
  //   7 fakeram7_2048x39
  //   8 fakeram_512x8
  //   9 fakeram_64x20
  //  10 fakeram7_64x21
  //  11 fakeram_64x22
  //  12 fakeram7_64x25
  //  13 fakeram7_64x28
  //  14 fakeram_32x46
  function automatic int unsigned macro_depth(int unsigned m);
    case (m)
      0: return 256;
      1: return 64;
      2: return 256;
      3: return 256;
      4: return 256;
      5: return 256;
      6: return 128;
      7: return 2048;
      8: return 512;
      9: return 64;
      10: return 64;
      11: return 64;
      12: return 64;
      13: return 64;
      14: return 32;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned m);
    case (m)
      0: return 256;
      1: return 256;
      2: return 128;
      3: return 64;
      4: return 32;
      5: return 34;
      6: return 64;
      7: return 39;
      8: return 8;
      9: return 20;
      10: return 21;
      11: return 22;
      12: return 25;
      13: return 28;
      14: return 46;
      default: return 1;
    endcase
  endfunction

  // LEF outline with the 2 um halo on every side, in 0.001 um2
  function automatic longint unsigned macro_footprint(int unsigned m);
    case (m)
      0: return 3278000;  // (33.25 + 4) x (84.00 + 4)
      1: return 1892300;  // (33.25 + 4) x (46.80 + 4)
      2: return 1823360;  // (16.72 + 4) x (84.00 + 4)
      3: return 953120;  // (16.72 + 4) x (42.00 + 4)
      4: return 568560;  // (8.36 + 4) x (42.00 + 4)
      5: return 594780;  // (8.93 + 4) x (42.00 + 4)
      6: return 530432;  // (16.72 + 4) x (21.60 + 4)
      7: return 4150698;  // (20.33 + 4) x (166.60 + 4)
      8: return 376280;  // (4.18 + 4) x (42.00 + 4)
      9: return 141664;  // (5.32 + 4) x (11.20 + 4)
      10: return 144552;  // (5.51 + 4) x (11.20 + 4)
      11: return 150328;  // (5.89 + 4) x (11.20 + 4)
      12: return 171100;  // (13.11 + 4) x (6.00 + 4)
      13: return 186300;  // (14.63 + 4) x (6.00 + 4)
      14: return 153216;  // (6.08 + 4) x (11.20 + 4)
      default: return 0;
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
      if (en_i) begin
        if (wr_i) begin
          mem_q[addr_i] <= wr_data_i;
        end else begin
          rd_data_o <= mem_q[addr_i];
        end
      end
    end
  end else begin : gen_macros
    logic [ MacAddr-1:0] word;
    logic [ RowBits-1:0] row;
    logic [PadWidth-1:0] wr_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PadWidth-1:0] rd_pad [Rows];  // bits above Width are unused
    /* verilator lint_on UNUSEDSIGNAL */

    if (AddrBits > MacAddr) begin : gen_split
      assign word = addr_i[MacAddr-1:0];
      assign row  = addr_i[AddrBits-1:MacAddr];
    end else begin : gen_one_row
      assign word = MacAddr'(addr_i);
      assign row  = '0;
    end

    assign wr_pad = PadWidth'(wr_data_i);

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic sel;

      assign sel = en_i && (row == RowBits'(r));

      for (genvar c = 0; c < Cols; c++) begin : gen_col
        if (Macro == 0) begin : gen_fakeram7_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 1) begin : gen_fakeram7_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 2) begin : gen_fakeram_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 3) begin : gen_fakeram_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 4) begin : gen_fakeram7_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 5) begin : gen_fakeram7_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 6) begin : gen_fakeram7_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 7) begin : gen_fakeram7_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 8) begin : gen_fakeram_512x8
          fakeram_512x8 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 9) begin : gen_fakeram_64x20
          fakeram_64x20 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 10) begin : gen_fakeram7_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 11) begin : gen_fakeram_64x22
          fakeram_64x22 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 12) begin : gen_fakeram7_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else if (Macro == 13) begin : gen_fakeram7_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end else begin : gen_fakeram_32x46
          fakeram_32x46 u_macro (
              .clk    (clk_i),
              .ce_in  (sel),
              .we_in  (wr_i),
              .addr_in(word),
              .wd_in  (wr_pad[c*MacWidth+:MacWidth]),
              .rd_out (rd_pad[r][c*MacWidth+:MacWidth])
          );
        end
      end
    end

    if (Rows > 1) begin : gen_row_mux
      logic [RowBits-1:0] rd_row_q;

      always_ff @(posedge clk_i) begin
        if (en_i && !wr_i) begin
          rd_row_q <= row;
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
  property p_addr_range;
    @(posedge clk_i) disable iff (!rst_ni) en_i |-> (32'(addr_i) < Depth);
  endproperty
  assert property (p_addr_range);
`endif

endmodule
