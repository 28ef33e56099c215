// Pass, vector and tile counter that walks the tiles of a job in order.
module ksv_ntt_seq_order
  import ksv_ntt_pkg::*;
#(
    parameter int unsigned TileBits = 20
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   start_i,
    input logic                   advance_i,
    input logic    [         2:0] num_passes_i,
    input vector_t                num_vectors_i,
    input vector_t                vector_step_i,  // vectors per tile in a single pass, else 1
    input logic    [TileBits-1:0] tile_last_i,    // tiles per vector minus one

    output pass_t                  pass_o,
    output vector_t                vector_o,
    output logic    [TileBits-1:0] tile_o,
    output vector_t                group_o,        // vectors of this tile in a single pass
    output logic                   vector_last_o,  // last tile of its vector
    output logic                   pass_last_o,    // last tile of its pass
    output logic                   job_last_o,
    output logic                   end_o           // every tile has been passed
);

  pass_t                  pass_q;
  vector_t                vector_q;
  vector_t                remaining_q;  // V minus vector_q
  logic    [TileBits-1:0] tile_q;
  logic                   end_q;
  logic                   last_vector;

  assign last_vector   = (remaining_q <= vector_step_i);
  assign vector_last_o = (tile_q == tile_last_i);
  assign pass_last_o   = vector_last_o && last_vector;
  assign job_last_o    = pass_last_o && (3'(pass_q) == num_passes_i - 3'd1);
  assign group_o       = last_vector ? remaining_q : vector_step_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q      <= '0;
      vector_q    <= '0;
      remaining_q <= '0;
      tile_q      <= '0;
      end_q       <= 1'b0;
    end else if (start_i) begin
      pass_q      <= '0;
      vector_q    <= '0;
      remaining_q <= num_vectors_i;
      tile_q      <= '0;
      end_q       <= 1'b0;
    end else if (advance_i && !end_q) begin
      if (job_last_o) begin
        end_q <= 1'b1;
      end else if (pass_last_o) begin
        pass_q      <= pass_q + 1'b1;
        vector_q    <= '0;
        remaining_q <= num_vectors_i;
        tile_q      <= '0;
      end else if (vector_last_o) begin
        vector_q    <= vector_q + vector_step_i;
        remaining_q <= remaining_q - vector_step_i;
        tile_q      <= '0;
      end else begin
        tile_q <= tile_q + 1'b1;
      end
    end
  end

  assign pass_o   = pass_q;
  assign vector_o = vector_q;
  assign tile_o   = tile_q;
  assign end_o    = end_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_start_known;
    @(posedge clk_i) disable iff (!rst_ni) start_i |-> (num_vectors_i != '0) && (vector_step_i != '0)
        && (num_passes_i != '0) && (num_passes_i <= 3'(MaxPasses));
  endproperty
  assert property (p_start_known);

  property p_no_advance_past_end;
    @(posedge clk_i) disable iff (!rst_ni) advance_i && !start_i |-> !end_q;
  endproperty
  assert property (p_no_advance_past_end);
`endif

endmodule
