// Unit testbench of the RAM wrappers. One checker per (Depth, Width, kind) of the full
// and lite builds (rtl/ksv_ram_1r1w.sv and rtl/ksv_ram_1rw.sv instances, see
// doc/synthesis.rst), all running at once, each against its own reference array.
module tb_ksv_ram;

  // Every 1R1W shape of the design, flops and macros
  localparam int NumR1w = 18;
  localparam int unsigned R1wDepth[NumR1w] = '{
      8,
      256,
      256,
      256,
      512,
      64,
      1024,
      1024,
      256,
      256,
      256,
      256,
      32,
      48,
      128,
      32,
      16,
      40
  };
  localparam int unsigned R1wWidth[NumR1w] = '{
      618,
      64,
      2,
      35,
      227,
      66,
      29,
      512,
      66,
      512,
      256,
      291,
      290,
      290,
      256,
      289,
      800,
      288
  };

  // Every 1RW shape of the design
  localparam int Num1rw = 2;
  localparam int unsigned RwDepth[Num1rw] = '{256, 256};
  localparam int unsigned RwWidth[Num1rw] = '{12, 256};

  localparam int unsigned Cycles = 6000;
  localparam int unsigned MaxCycles = 20000;

  localparam int NumChecks = NumR1w + Num1rw;

  logic                 clk;
  logic                 rst_n;
  logic                 start;
  int                   mode;
  logic [NumChecks-1:0] done;
  int                   errors   [NumChecks];
  int                   checks   [NumChecks];
  int                   same     [NumChecks];
  int                   crossings[NumChecks];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reset falls after time zero so the asynchronous reset takes effect
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
  end

  for (genvar i = 0; i < NumR1w; i++) begin : gen_r1w
    tb_ram_1r1w_check #(
        .Depth (R1wDepth[i]),
        .Width (R1wWidth[i]),
        .Cycles(Cycles)
    ) u_check (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .start_i    (start),
        .mode_i     (mode),
        .done_o     (done[i]),
        .errors_o   (errors[i]),
        .checks_o   (checks[i]),
        .same_o     (same[i]),
        .crossings_o(crossings[i])
    );
  end

  for (genvar i = 0; i < Num1rw; i++) begin : gen_1rw
    tb_ram_1rw_check #(
        .Depth (RwDepth[i]),
        .Width (RwWidth[i]),
        .Cycles(Cycles)
    ) u_check (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .start_i    (start),
        .mode_i     (mode),
        .done_o     (done[NumR1w+i]),
        .errors_o   (errors[NumR1w+i]),
        .checks_o   (checks[NumR1w+i]),
        .same_o     (same[NumR1w+i]),
        .crossings_o(crossings[NumR1w+i])
    );
  end

  function automatic int unsigned depth(int i);
    return (i < NumR1w) ? R1wDepth[i] : RwDepth[i-NumR1w];
  endfunction

  // A shape of 32 entries or less has no depth boundary; its width boundaries are
  // crossed by every access.
  function automatic string shape(int i);
    if (i < NumR1w) begin
      return $sformatf("1r1w %0d x %0d", R1wDepth[i], R1wWidth[i]);
    end
    return $sformatf("1rw %0d x %0d", RwDepth[i-NumR1w], RwWidth[i-NumR1w]);
  endfunction

  initial begin
    string name;
    int    failed = 0;
    start = 1'b0;
    if (!$value$plusargs("mode=%s", name)) begin
      name = "full_rate";
    end
    case (name)
      "full_rate":    mode = 0;
      "same_address": mode = 1;
      "boundaries":   mode = 2;
      "hold":         mode = 3;
      default: begin
        $display("TEST FAILED: unknown mode %s", name);
        $fatal(1, "mode");
      end
    endcase
    repeat (4) @(posedge clk);
    start = 1'b1;
    fork
      wait (&done);
      begin
        repeat (MaxCycles) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", MaxCycles);
        $fatal(1, "watchdog");
      end
    join_any
    @(posedge clk);
    for (int i = 0; i < NumChecks; i++) begin
      bit short;
      short = (checks[i] < int'(Cycles) / 8) || (mode == 1 && same[i] == 0) ||
          (mode == 2 && depth(i) > 32 && crossings[i] == 0);
      $display("%-16s checks %6d same %6d crossings %6d errors %0d", shape(i), checks[i], same[i],
               crossings[i], errors[i]);
      if (errors[i] != 0 || short) begin
        failed++;
        if (short) begin
          $display("ERROR: %s: too few checked reads of the mode", shape(i));
        end
      end
    end
    if (failed == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d shapes failed", failed);
    end
    $finish;
  end

endmodule
