// Lowest set bit of a request vector, as a one-hot and an index, in log depth.
module ksv_pick_first #(
    parameter  int unsigned Width   = 256,
    localparam int unsigned IdxBits = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [  Width-1:0] req_i,
    output logic               found_o,
    output logic [  Width-1:0] onehot_o,
    output logic [  Width-1:0] above_o,   // bits strictly above the pick
    output logic [IdxBits-1:0] index_o
);

  // PREFIX OR
  // Doubling shifts keep the lower-bit scan at log2(Width) levels, where a
  // loop over the bits would leave a chain as long as the vector.
  logic [Width-1:0] below;
  logic [Width-1:0] upto;

  always_comb begin
    below = req_i << 1;
    for (int step = 1; step < Width; step = step * 2) begin
      below = below | (below << step);
    end
  end

  assign found_o  = |req_i;
  assign onehot_o = req_i & ~below;

  always_comb begin
    upto = onehot_o;
    for (int step = 1; step < Width; step = step * 2) begin
      upto = upto | (upto << step);
    end
  end

  assign above_o = upto & ~onehot_o;

  // ONE-HOT TO INDEX
  always_comb begin
    for (int b = 0; b < IdxBits; b++) begin
      logic [Width-1:0] has_bit;
      for (int i = 0; i < Width; i++) begin
        has_bit[i] = ((i >> b) & 1) != 0;
      end
      index_o[b] = |(onehot_o & has_bit);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (found_o) begin
      assert ($onehot(onehot_o) && onehot_o[index_o] && req_i[index_o]);
    end else begin
      assert (onehot_o == '0);
    end
  end
`endif

endmodule
