// Per-job 64-bit performance counters with a HI shadow for LO-then-HI reads.
module ksv_regs_perf
  import ksv_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       clear_i,
    input logic                       count_i,  // the job is running
    input logic [NumPerfCounters-1:0] events_i,

    input  logic      rd_lo_i,
    input  logic      rd_hi_i,
    input  perf_idx_t rd_index_i,
    output reg_data_t rd_data_o
);

  localparam int unsigned HalfBits = PerfCountBits / 2;

  logic [  PerfCountBits-1:0] count_q        [NumPerfCounters];
  logic [       HalfBits-1:0] shadow_q       [NumPerfCounters];
  logic [NumPerfCounters-1:0] shadow_valid_q;

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumPerfCounters; k++) begin
        count_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NumPerfCounters; k++) begin
        if (clear_i) begin
          count_q[k] <= '0;
        end else if (count_i && events_i[k]) begin
          count_q[k] <= count_q[k] + 1'b1;
        end
      end
    end
  end

  // HI SHADOW
  // A LO read keeps the HI half of the same cycle. The next HI read of that
  // counter returns it once, later HI reads see the live count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
      for (int k = 0; k < NumPerfCounters; k++) begin
        shadow_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NumPerfCounters; k++) begin
        if (rd_lo_i && (rd_index_i == perf_idx_t'(k))) begin
          shadow_q[k]       <= count_q[k][PerfCountBits-1:HalfBits];
          shadow_valid_q[k] <= 1'b1;
        end else if (rd_hi_i && (rd_index_i == perf_idx_t'(k))) begin
          shadow_valid_q[k] <= 1'b0;
        end
      end
    end
  end

  // READ DATA
  always_comb begin
    rd_data_o = '0;
    for (int k = 0; k < NumPerfCounters; k++) begin
      if (rd_index_i == perf_idx_t'(k)) begin
        if (!rd_hi_i) begin
          rd_data_o = count_q[k][HalfBits-1:0];
        end else if (shadow_valid_q[k]) begin
          rd_data_o = shadow_q[k];
        end else begin
          rd_data_o = count_q[k][PerfCountBits-1:HalfBits];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_one_read;
    @(posedge clk_i) disable iff (!rst_ni) !(rd_lo_i && rd_hi_i);
  endproperty
  assert property (p_one_read);

  property p_index_range;
    @(posedge clk_i) disable iff (!rst_ni)
      (rd_lo_i || rd_hi_i) |-> (32'(rd_index_i) < NumPerfCounters);
  endproperty
  assert property (p_index_range);
`endif

endmodule
