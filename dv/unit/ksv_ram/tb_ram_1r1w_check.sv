// Drives one ksv_ram_1r1w against a reference array and checks every cycle's read data.
// Modes: 0 full rate (a read and a write every cycle, random, same and boundary
// addresses), 1 same address (the read address is the write address every cycle),
// 2 boundaries (only addresses next to a tile boundary of any macro depth), 3 hold
// (random enables, the read data must hold between reads).
module tb_ram_1r1w_check #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 8,
    parameter int unsigned Cycles = 4000,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic start_i,
    input  int   mode_i,
    output logic done_o,
    output int   errors_o,
    output int   checks_o,
    output int   same_o,      // checked reads of the address written in the same cycle
    output int   crossings_o  // checked back-to-back reads on either side of a boundary
);

  typedef logic [Width-1:0] data_t;
  typedef logic [AddrBits-1:0] addr_t;

  localparam int unsigned Chunks = (Width + 31) / 32;

  logic  wr_en;
  addr_t wr_addr;
  data_t wr_data;
  logic  rd_en;
  addr_t rd_addr;
  data_t rd_data;

  ksv_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  // REFERENCE
  data_t ref_mem [Depth];
  bit    ref_valid [Depth];
  data_t exp_data;
  bit    exp_valid;
  addr_t last_rd_addr;
  bit    last_rd_known;

  // Addresses on either side of a multiple of 32, 64, 128, 256 or 512, and the ends
  addr_t boundary [$];

  function automatic data_t rand_data();
    logic [Chunks*32-1:0] bits;
    for (int i = 0; i < Chunks; i++) begin
      bits[i*32+:32] = $urandom;
    end
    return bits[Width-1:0];
  endfunction

  function automatic addr_t rand_addr();
    return addr_t'($urandom_range(Depth - 1));
  endfunction

  function automatic addr_t pick_addr(int mode);
    int unsigned dice = $urandom_range(99);
    if (mode == 2 || (mode == 0 && dice < 30)) begin
      return boundary[$urandom_range(boundary.size()-1)];
    end
    return rand_addr();
  endfunction

  function automatic bit is_crossing(addr_t a, addr_t b);
    for (int unsigned step = 32; step <= 512; step *= 2) begin
      if ((32'(a) / step) != (32'(b) / step)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  initial begin
    boundary.push_back('0);
    boundary.push_back(addr_t'(Depth - 1));
    for (int unsigned step = 32; step <= 512; step *= 2) begin
      for (int unsigned b = step; b < Depth; b += step) begin
        boundary.push_back(addr_t'(b - 1));
        boundary.push_back(addr_t'(b));
      end
    end
    for (int i = 0; i < Depth; i++) begin
      ref_valid[i] = 1'b0;
    end
    exp_valid     = 1'b0;
    last_rd_known = 1'b0;
    errors_o      = 0;
    checks_o      = 0;
    same_o        = 0;
    crossings_o   = 0;
    done_o        = 1'b0;
    wr_en         = 1'b0;
    rd_en         = 1'b0;
    wr_addr       = '0;
    rd_addr       = '0;
    wr_data       = '0;
  end

  // STIMULUS, on the falling edge
  int cycle;

  initial begin
    wait (start_i);
    // Fill every address once, reading the one behind at full rate
    for (int i = 0; i < Depth; i++) begin
      @(negedge clk_i);
      wr_en   = 1'b1;
      wr_addr = addr_t'(i);
      wr_data = rand_data();
      rd_en   = 1'b1;
      rd_addr = addr_t'((i > 0) ? i - 1 : 0);
    end
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      wr_addr = pick_addr(mode_i);
      wr_data = rand_data();
      case (mode_i)
        1: begin
          wr_en   = 1'b1;
          rd_en   = 1'b1;
          rd_addr = wr_addr;
        end
        3: begin
          wr_en   = ($urandom_range(1) == 0);
          rd_en   = ($urandom_range(3) == 0);
          rd_addr = ($urandom_range(3) == 0) ? wr_addr : pick_addr(0);
        end
        default: begin
          wr_en   = 1'b1;
          rd_en   = 1'b1;
          rd_addr = ($urandom_range(9) == 0) ? wr_addr : pick_addr(mode_i);
        end
      endcase
    end
    @(negedge clk_i);
    wr_en = 1'b0;
    rd_en = 1'b0;
    @(negedge clk_i);
    @(negedge clk_i);
    done_o = 1'b1;
  end

  // REFERENCE UPDATE, on the rising edge; the read sees the contents before the write
  always @(posedge clk_i) begin
    if (rd_en) begin
      exp_data  <= ref_mem[rd_addr];
      exp_valid <= ref_valid[rd_addr];
      if (ref_valid[rd_addr] && wr_en && (wr_addr == rd_addr)) begin
        same_o <= same_o + 1;
      end
      if (ref_valid[rd_addr] && last_rd_known && is_crossing(last_rd_addr, rd_addr)) begin
        crossings_o <= crossings_o + 1;
      end
      last_rd_addr  <= rd_addr;
      last_rd_known <= 1'b1;
    end
    if (wr_en) begin
      ref_mem[wr_addr]   <= wr_data;
      ref_valid[wr_addr] <= 1'b1;
    end
  end

  // CHECK, every cycle after the rising edge, held data included
  always @(negedge clk_i) begin
    if (exp_valid) begin
      checks_o <= checks_o + 1;
      if (rd_data !== exp_data) begin
        errors_o <= errors_o + 1;
        if (errors_o < 5) begin
          $display("ERROR: ksv_ram_1r1w %0d x %0d: read data %h, expected %h", Depth, Width,
                   rd_data, exp_data);
        end
      end
    end
  end

endmodule
