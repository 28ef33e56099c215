// Factor queue on a RAM with a flop skid, handing out only the entries released so far.
module ksv_ntt_twiddle_queue #(
    parameter  int unsigned Width     = 256,
    parameter  int unsigned Depth     = 104,
    localparam int unsigned CountBits = $clog2(Depth + 1),
    localparam int unsigned AddrBits  = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic             push_i,      // never while full, the writer holds credits
    input logic [Width-1:0] push_data_i,

    input logic                 release_i,
    input logic [CountBits-1:0] release_count_i,

    output logic [Width-1:0] out_o,
    output logic             out_valid_o,
    input  logic             out_ready_i,

    output logic empty_o
);

  // The read starts on the skid count alone, without the pop of the same cycle, so the skid
  // needs more than two entries to cover the read latency at one entry per cycle.
  localparam int unsigned SkidDepth = 4;

  // RAM
  logic [ AddrBits-1:0] wr_ptr_q;
  logic [ AddrBits-1:0] rd_ptr_q;
  logic [CountBits-1:0] stored_q;  // entries in the RAM not yet read
  logic                 reading_q;
  logic                 read;
  logic [    Width-1:0] rd_data;

  function automatic logic [AddrBits-1:0] next_ptr(logic [AddrBits-1:0] ptr);
    return (ptr == AddrBits'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  ksv_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (push_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(push_data_i),
      .rd_en_i  (read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(rd_data)
  );

  // SKID
  // A RAM read is started only when the skid will have room for its data.
  logic [$clog2(SkidDepth+1)-1:0] skid_count;
  logic                           skid_valid;
  logic                           pop;

  assign read = (stored_q != '0) && (32'(skid_count) + 32'(reading_q) < SkidDepth) && !clear_i;

  ksv_fifo #(
      .T    (logic [Width-1:0]),
      .Depth(SkidDepth)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_i       (rd_data),
      .in_valid_i (reading_q),
      // verilator lint_off PINCONNECTEMPTY
      // Reads start only with room in the skid.
      .in_ready_o (),
      // verilator lint_on PINCONNECTEMPTY
      .out_o      (out_o),
      .out_valid_o(skid_valid),
      .out_ready_i(pop),
      .count_o    (skid_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      stored_q  <= '0;
      reading_q <= 1'b0;
    end else if (clear_i) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      stored_q  <= '0;
      reading_q <= 1'b0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      stored_q  <= stored_q + CountBits'(push_i) - CountBits'(read);
      reading_q <= read;
    end
  end

  // RELEASE
  logic [CountBits-1:0] released_q;

  assign out_valid_o = skid_valid && (released_q != '0);
  assign pop         = out_valid_o && out_ready_i;
  assign empty_o     = (stored_q == '0) && !reading_q && !skid_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
    end else if (clear_i) begin
      released_q <= '0;
    end else begin
      released_q <= released_q + (release_i ? release_count_i : '0) - CountBits'(pop);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [CountBits:0] held_q;  // every entry in the RAM, the read and the skid

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (clear_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + (CountBits + 1)'(push_i) - (CountBits + 1)'(pop);
    end
  end

  property p_push_fits;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) push_i |-> held_q < (CountBits + 1)'(Depth);
  endproperty
  assert property (p_push_fits);

  property p_release_held;
    @(posedge clk_i) disable iff (!rst_ni || clear_i) (CountBits + 1)'(released_q) <= held_q;
  endproperty
  assert property (p_release_held);

  property p_out_stable;
    @(posedge clk_i) disable iff (!rst_ni || clear_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
        out_o
    );
  endproperty
  assert property (p_out_stable);
`endif

endmodule
