// Random-stimulus run of the released queue harness, so its concurrent properties run in Verilator.
module tb_ksv_fv_queue;

`ifdef TB_DEPTH
  localparam int unsigned Depth = `TB_DEPTH;
`else
  localparam int unsigned Depth = 5;
`endif
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned Cycles = 40000;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 clear;
  logic                 push;
  logic [          3:0] push_data;
  logic                 release_valid;
  logic [CountBits-1:0] release_count;
  logic                 out_ready;

  int unsigned pushed;
  int unsigned popped;
  int unsigned full;
  int unsigned held_back;
  int unsigned clears;

  initial forever #5 clk = ~clk;

  ksv_fv_queue #(
    .Depth(Depth)
  ) u_fv (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .clear_i        (clear),
    .push_i         (push),
    .push_data_i    (push_data),
    .release_i      (release_valid),
    .release_count_i(release_count),
    .out_ready_i    (out_ready)
  );

  // STIMULUS
  // The writer pushes only into a free place and releases only what it has
  // pushed, this cycle's push included. Each phase of 2,000 cycles draws
  // its own rates, so the queue runs both nearly full and nearly empty.
  int unsigned push_rate;
  int unsigned ready_rate;

  task automatic drive();
    int unsigned unreleased;
    push          = 32'(u_fv.u_check.count_q) < Depth && $urandom_range(99) < push_rate;
    push_data     = 4'($urandom);
    unreleased    = int'(u_fv.u_check.count_q) - int'(u_fv.u_check.released_q) + int'(push);
    release_valid = unreleased != 0 && $urandom_range(2) == 0;
    release_count = release_valid ? CountBits'($urandom_range(1, unreleased)) : CountBits'($urandom);
    out_ready     = $urandom_range(99) < ready_rate;
    clear         = $urandom_range(999) == 0;
  endtask

  initial begin
    rst_n = 1'b0;
    clear = 1'b0;
    push  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < Cycles; c++) begin
      if (c % 2000 == 0) begin
        push_rate  = $urandom_range(10, 90);
        ready_rate = $urandom_range(10, 100);
      end
      @(negedge clk);
      drive();
    end
    $display("%0d pushed, %0d taken, %0d cycles full, %0d cycles an unreleased entry was held back, %0d clears",
             pushed, popped, full, held_back, clears);
    if (popped < 5000 || full < 100 || held_back < 1000 || clears < 10) begin
      $display("TEST FAILED: too few events of some kind");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  // EVENT COUNTS
  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (push) pushed <= pushed + 1;
      if (u_fv.out_valid && out_ready) popped <= popped + 1;
      if (32'(u_fv.u_check.count_q) == Depth) full <= full + 1;
      if (u_fv.u_queue.skid_valid && !u_fv.out_valid) held_back <= held_back + 1;
    end
    if (rst_n && clear) clears <= clears + 1;
  end

endmodule
