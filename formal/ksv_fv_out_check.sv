// Output stream checker: each stream sends every admitted row once, in order, reduced, within a bound.
module ksv_fv_out_check
  import ksv_pkg::*;
#(
  parameter  int unsigned Bound   = 3,
  parameter  bit          CheckValues = 1'b1,  // formal only: assert TDATA below the modulus
  localparam int unsigned AgeBits = $clog2(Bound + 2)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic  job_start_i,
  input row_t  num_rows_i,
  input elem_t modulus_i,

  input logic                                       accept_i,  // a row enters all three buffers
  input logic [NumMatrices-1:0]                     valid_i,
  input logic [NumMatrices-1:0]                     ready_i,
  input logic [NumMatrices-1:0][AxisDataBits-1:0]   data_i,
  input logic [NumMatrices-1:0][AxisUserBits-1:0]   user_i,
  input logic [NumMatrices-1:0]                     last_i
);

  // SHADOW STATE
  row_t                       admitted_q;
  row_t                       sent_q [NumMatrices];
  logic         [AgeBits-1:0] age_q  [NumMatrices];
  logic [NumMatrices-1:0]     beat;
  logic [NumMatrices-1:0]     waiting;
  logic [NumMatrices-1:0]     beat_ok;
  logic [NumMatrices-1:0]     age_ok;

  always_comb begin
    for (int m = 0; m < NumMatrices; m++) begin
      beat[m]    = valid_i[m] && ready_i[m];
      waiting[m] = sent_q[m] != admitted_q;
      beat_ok[m] = row_t'(user_i[m]) == sent_q[m] && sent_q[m] < admitted_q &&
                   (data_i[m] < AxisDataBits'(modulus_i) || !CheckValues) &&
                   last_i[m] == (row_t'(user_i[m]) == row_t'(num_rows_i - 1'b1));
      age_ok[m]  = 32'(age_q[m]) <= Bound;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admitted_q <= '0;
      for (int m = 0; m < NumMatrices; m++) begin
        sent_q[m] <= '0;
        age_q[m]  <= '0;
      end
    end else if (job_start_i) begin
      admitted_q <= '0;
      for (int m = 0; m < NumMatrices; m++) begin
        sent_q[m] <= '0;
        age_q[m]  <= '0;
      end
    end else begin
      admitted_q <= admitted_q + row_t'(accept_i);
      for (int m = 0; m < NumMatrices; m++) begin
        sent_q[m] <= sent_q[m] + row_t'(beat[m]);
        if (beat[m] || !waiting[m]) begin
          age_q[m] <= '0;
        end else if (ready_i[m] && age_q[m] != '1) begin
          age_q[m] <= age_q[m] + 1'b1;
        end
      end
    end
  end

  // CHECKS
  // Each check is written twice: as an immediate assertion for the Yosys
  // front end, and as a concurrent property for Verilator.
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni && !job_start_i) begin
      // every beat is the next admitted row of its stream, reduced, with
      // TLAST exactly on the job's last row
      assert ((beat & ~beat_ok) == '0);
      // a stream holding a row sends within the bound of TREADY cycles
      assert (&age_ok);
    end
  end
`else
  for (genvar m = 0; m < NumMatrices; m++) begin : gen_stream
    property p_stream_in_order;
      @(posedge clk_i) disable iff (!rst_ni || job_start_i) beat[m] |-> beat_ok[m];
    endproperty
    assert property (p_stream_in_order);

    property p_stream_progress;
      @(posedge clk_i) disable iff (!rst_ni || job_start_i) age_ok[m];
    endproperty
    assert property (p_stream_progress);
  end
`endif

endmodule
