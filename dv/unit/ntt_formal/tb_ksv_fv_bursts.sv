// Random-stimulus run of the burst walk harness, so its concurrent properties run in Verilator.
module tb_ksv_fv_bursts;
  import ksv_ntt_pkg::*;

  localparam int unsigned Cycles = 40000;

  logic              clk = 1'b0;
  logic              rst_n;
  logic              clear;
  ksv_ntt_xfer_cmd_t cmd;
  logic              cmd_valid;
  logic              burst_ready;

  int unsigned accepted;
  int unsigned bursts;
  int unsigned finished;
  int unsigned splits;
  int unsigned over;
  int unsigned clears;

  initial forever #5 clk = ~clk;

  ksv_fv_bursts u_fv (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .clear_i      (clear),
    .cmd_i        (cmd),
    .cmd_valid_i  (cmd_valid),
    .burst_ready_i(burst_ready)
  );

  // STIMULUS
  // Segment starts fall near 1 KiB boundaries and near 2^64 often enough
  // that splits and carries are common.
  function automatic addr_t random_addr();
    addr_t addr;
    addr = {$urandom, $urandom};
    case ($urandom_range(3))
      0: addr[9:6] = 4'hf - 4'($urandom_range(2));
      1: addr[63:16] = '1;
      2: addr[63:32] = '0;
      default: ;
    endcase
    addr[5:0] = '0;
    return addr;
  endfunction

  function automatic ksv_ntt_xfer_cmd_t random_cmd();
    ksv_ntt_xfer_cmd_t  next;
    logic       [191:0] bits;
    bits            = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    next            = bits[$bits(next)-1:0];
    next.num_segs   = count_t'($urandom_range(1, 6));
    next.seg_log    = shape_t'($urandom_range(1, 8));
    next.seg_addr   = random_addr();
    next.seg_stride = ($urandom_range(1) == 0) ? addr_t'($urandom_range(1, 40)) << 6 : random_addr();
    next.addr_carry = $urandom_range(7) == 0;
    return next;
  endfunction

  task automatic drive();
    if (!cmd_valid || u_fv.cmd_ready) begin
      cmd_valid = $urandom_range(3) == 0;
      cmd       = random_cmd();
    end
    burst_ready = $urandom_range(3) != 0;
    clear       = $urandom_range(499) == 0;
  endtask

  initial begin
    rst_n     = 1'b0;
    clear     = 1'b0;
    cmd_valid = 1'b0;
    cmd       = '0;
    repeat (3) @(negedge clk);
    drive();
    rst_n = 1'b1;
    for (int c = 0; c < Cycles; c++) begin
      @(negedge clk);
      drive();
    end
    $display("%0d commands, %0d bursts, %0d commands walked to the end, %0d bursts inside a segment, %0d past 2^64, %0d clears",
             accepted, bursts, finished, splits, over, clears);
    if (finished < 1000 || splits < 1000 || over < 100 || clears < 20) begin
      $display("TEST FAILED: too few events of some kind");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  // EVENT COUNTS
  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (cmd_valid && u_fv.cmd_ready) accepted <= accepted + 1;
      if (u_fv.burst_valid && burst_ready) begin
        bursts <= bursts + 1;
        if (u_fv.burst_last) finished <= finished + 1;
        if (u_fv.burst_beat != '0) splits <= splits + 1;
        if (u_fv.burst_over) over <= over + 1;
      end
    end
    if (rst_n && clear) clears <= clears + 1;
  end

endmodule
