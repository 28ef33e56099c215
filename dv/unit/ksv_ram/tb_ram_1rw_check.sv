// Drives one ksv_ram_1rw against a reference array and checks every cycle's read data.
// One access every cycle, a read or a write. Modes: 0 full rate (random, boundary
// addresses), 1 same address (a write is read back the next cycle, and reads repeat),
// 2 boundaries (only addresses next to a tile boundary of any macro depth), 3 hold
// (random enables, the read data must hold between reads and across writes).
module tb_ram_1rw_check #(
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
    output int   same_o,      // checked reads of the address written the cycle before
    output int   crossings_o  // checked back-to-back reads on either side of a boundary
);

  typedef logic [Width-1:0] data_t;
  typedef logic [AddrBits-1:0] addr_t;

  localparam int unsigned Chunks = (Width + 31) / 32;

  logic  en;
  logic  wr;
  addr_t addr;
  data_t wr_data;
  data_t rd_data;

  ksv_ram_1rw #(
      .Depth(Depth),
      .Width(Width)
  ) dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (en),
      .wr_i     (wr),
      .addr_i   (addr),
      .wr_data_i(wr_data),
      .rd_data_o(rd_data)
  );

  // REFERENCE
  data_t ref_mem [Depth];
  bit    ref_valid [Depth];
  data_t exp_data;
  bit    exp_valid;
  addr_t last_rd_addr;
  bit    last_rd_known;
  addr_t last_wr_addr;
  bit    last_was_wr;

  addr_t boundary [$];

  function automatic data_t rand_data();
    logic [Chunks*32-1:0] bits;
    for (int i = 0; i < Chunks; i++) begin
      bits[i*32+:32] = $urandom;
    end
    return bits[Width-1:0];
  endfunction

  function automatic addr_t pick_addr(int mode);
    int unsigned dice = $urandom_range(99);
    if (mode == 2 || (mode == 0 && dice < 30)) begin
      return boundary[$urandom_range(boundary.size()-1)];
    end
    return addr_t'($urandom_range(Depth - 1));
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
    last_was_wr   = 1'b0;
    errors_o      = 0;
    checks_o      = 0;
    same_o        = 0;
    crossings_o   = 0;
    done_o        = 1'b0;
    en            = 1'b0;
    wr            = 1'b0;
    addr          = '0;
    wr_data       = '0;
  end

  // STIMULUS, on the falling edge
  int cycle;

  initial begin
    wait (start_i);
    for (int i = 0; i < Depth; i++) begin
      @(negedge clk_i);
      en      = 1'b1;
      wr      = 1'b1;
      addr    = addr_t'(i);
      wr_data = rand_data();
    end
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      wr_data = rand_data();
      case (mode_i)
        1: begin
          // write, then read it back, then read it again
          en   = 1'b1;
          wr   = (cycle % 3 == 0);
          addr = (cycle % 3 == 0) ? pick_addr(0) : addr;
        end
        3: begin
          en   = ($urandom_range(1) == 0);
          wr   = ($urandom_range(1) == 0);
          addr = pick_addr(0);
        end
        default: begin
          en   = 1'b1;
          wr   = ($urandom_range(1) == 0);
          addr = pick_addr(mode_i);
        end
      endcase
    end
    @(negedge clk_i);
    en = 1'b0;
    @(negedge clk_i);
    @(negedge clk_i);
    done_o = 1'b1;
  end

  always @(posedge clk_i) begin
    if (en && !wr) begin
      exp_data  <= ref_mem[addr];
      exp_valid <= ref_valid[addr];
      if (ref_valid[addr] && last_was_wr && (last_wr_addr == addr)) begin
        same_o <= same_o + 1;
      end
      if (ref_valid[addr] && last_rd_known && is_crossing(last_rd_addr, addr)) begin
        crossings_o <= crossings_o + 1;
      end
      last_rd_addr  <= addr;
      last_rd_known <= 1'b1;
    end
    if (en && wr) begin
      ref_mem[addr]   <= wr_data;
      ref_valid[addr] <= 1'b1;
      last_wr_addr    <= addr;
    end
    last_was_wr <= en && wr;
  end

  always @(negedge clk_i) begin
    if (exp_valid) begin
      checks_o <= checks_o + 1;
      if (rd_data !== exp_data) begin
        errors_o <= errors_o + 1;
        if (errors_o < 5) begin
          $display("ERROR: ksv_ram_1rw %0d x %0d: read data %h, expected %h", Depth, Width,
                   rd_data, exp_data);
        end
      end
    end
  end

endmodule
