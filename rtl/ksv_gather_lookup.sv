// Gather entry lookup: range and kill checks, witness-cache line state, tag requests.
module ksv_gather_lookup
  import ksv_pkg::*;
#(
    parameter  bit          Cache       = 1'b1,
    parameter  int unsigned NumTags     = 256,
    parameter  int unsigned NumLines    = 1024,
    parameter  int unsigned ElemWidth   = ElemBits,
    parameter  int unsigned ElemOffBits = 5,                       // log2 of the element's bytes
    parameter  int unsigned FlopMaxBits = 4096,
    parameter  type         entry_t     = ksv_centry_t,
    localparam int unsigned TagIdxBits  = $clog2(NumTags),
    localparam int unsigned LineBits    = $clog2(NumLines),
    localparam int unsigned LineTagBits = ColBits - LineBits - 1,
    localparam int unsigned LineWidth   = 2 * ElemWidth,
    localparam int unsigned LineOffBits = ElemOffBits + 1,
    localparam int unsigned AddrHiBits  = AddrBits - LineOffBits,
    localparam int unsigned LowBits     = LineBits / 2,
    localparam int unsigned HighBits    = LineBits - LowBits
) (
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    // The witness base is 64-byte aligned, so its bits below a line are zero.
    input addr_t    witness_base_i,
    // verilator lint_on UNUSEDSIGNAL
    input wit_len_t witness_len_i,
    input logic     job_start_i,
    input row_t     kill_row_i,

    // Entries
    input  entry_t entry_i,
    input  logic   entry_valid_i,
    output logic   entry_ready_o,

    // Column range report
    output logic range_err_o,
    output row_t range_row_o,

    // Fill release of a pending entry dropped here
    output logic      release_o,
    output fill_idx_t release_fill_o,

    // Tag allocation and context
    input  logic                    cand_valid_i,
    input  logic   [TagIdxBits-1:0] cand_tag_i,
    output logic                    alloc_o,
    output logic                    alloc_primary_o,
    output logic   [  LineBits-1:0] alloc_line_o,
    output entry_t                  alloc_entry_o,

    // Link to a pending primary
    output logic                  count_o,
    output logic [TagIdxBits-1:0] count_tag_o,
    output logic                  merge_o,
    output logic [TagIdxBits-1:0] merge_primary_o,

    // Witness read
    input  logic        issue_ready_i,
    output logic        issue_o,
    output addr_t       issue_addr_o,
    output logic  [2:0] issue_size_o,

    // Hits, index 0 to ksv_small and 1 to ksv_mont
    output logic   [          1:0] hit_valid_o,
    input  logic   [          1:0] hit_ready_i,
    output entry_t                 hit_entry_o,
    output logic   [ElemWidth-1:0] hit_elem_o,

    // Primary returns
    input logic                     line_ret_i,
    input logic                     line_ret_ok_i,
    input logic [     LineBits-1:0] line_ret_line_i,
    input logic [(1<<HighBits)-1:0] line_ret_ok_high_i,
    input logic [(1<<HighBits)-1:0] line_ret_fail_high_i,
    input logic [ (1<<LowBits)-1:0] line_ret_low_i,
    input logic [    LineWidth-1:0] line_ret_data_i,

    output logic perf_lookup_o,
    output logic perf_hit_o,
    output logic perf_merge_o,
    output logic busy_o
);

  localparam logic [2:0] SizeElem = 3'(ElemOffBits);
  localparam logic [2:0] SizeLine = 3'(LineOffBits);

  // LOOKUP STAGE
  logic                     s1_valid_q;
  entry_t                   s1_entry_q;
  logic                     s1_in_range_q;
  logic                     s1_pair_q;  // the other element of the line is in range
  logic   [ AddrHiBits-1:0] s1_addr_hi_q;
  logic                     s1_counted_q;

  logic                     advance;
  logic                     s1_done;
  logic                     killed;
  logic                     drop;
  logic                     live;
  logic                     coef_pending;
  logic                     eff_valid;
  logic                     eff_pending;
  logic                     tag_match;
  logic   [ TagIdxBits-1:0] eff_primary;
  logic                     hit;
  logic                     link;
  logic                     other;
  logic                     miss;
  logic                     need_tag;
  logic                     need_read;
  logic                     hit_ready;
  logic   [   LineBits-1:0] s1_line;
  logic   [   LineBits-1:0] in_line;
  logic   [LineTagBits-1:0] s1_line_tag;
  logic   [ WitLenBits-1:0] in_next_column;

  assign s1_line = s1_entry_q.column[LineBits:1];
  assign in_line = entry_i.column[LineBits:1];
  assign s1_line_tag = s1_entry_q.column[ColBits-1:LineBits+1];
  assign in_next_column = WitLenBits'(entry_i.column) + 1'b1;

  // A pending entry reads its own element and never touches the line, so a
  // hit or a waiter never sits in a queue for a fill.
  assign coef_pending = s1_entry_q.is_table && s1_entry_q.pending;
  assign killed = s1_entry_q.row >= kill_row_i;
  assign drop = s1_valid_q && !s1_counted_q && killed;
  assign live = s1_valid_q && !drop && s1_in_range_q;
  assign hit = live && !coef_pending && eff_valid && tag_match;
  assign link = live && !coef_pending && eff_pending && tag_match;
  assign other = live && (coef_pending || (eff_pending && !tag_match));
  assign miss = live && !coef_pending && !eff_pending && !(eff_valid && tag_match);
  assign need_tag = link || other || miss;
  assign need_read = other || miss;
  assign hit_ready = s1_entry_q.is_table ? hit_ready_i[1] : hit_ready_i[0];

  assign alloc_o = need_tag && cand_valid_i && (!need_read || issue_ready_i);
  assign s1_done = drop || (s1_valid_q && !drop && !s1_in_range_q) || (hit && hit_ready) || alloc_o;
  assign advance = !s1_valid_q || s1_done;

  assign entry_ready_o = advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s1_entry_q    <= '0;
      s1_in_range_q <= 1'b0;
      s1_pair_q     <= 1'b0;
      s1_addr_hi_q  <= '0;
      s1_counted_q  <= 1'b0;
    end else if (advance) begin
      s1_valid_q   <= entry_valid_i;
      s1_counted_q <= 1'b0;
      if (entry_valid_i) begin
        s1_entry_q <= entry_i;
        s1_in_range_q <= WitLenBits'(entry_i.column) < witness_len_i;
        s1_pair_q <= entry_i.column[0] || (in_next_column < witness_len_i);
        s1_addr_hi_q  <= witness_base_i[AddrBits-1:LineOffBits] +
                         AddrHiBits'(entry_i.column[ColBits-1:1]);
      end
    end else if (count_o) begin
      s1_counted_q <= 1'b1;
    end
  end

  // DECISION OUTPUTS
  assign range_err_o = s1_valid_q && !drop && !s1_in_range_q;
  assign range_row_o = s1_entry_q.row;
  assign release_o = coef_pending && (drop || range_err_o);
  assign release_fill_o = s1_entry_q.fill;

  assign alloc_primary_o = miss;
  assign alloc_line_o = s1_line;
  assign alloc_entry_o = s1_entry_q;

  // A link is counted in the first cycle the lookup sees the pending line,
  // so the primary stays allocated while this entry waits for a tag.
  assign count_o = link && !s1_counted_q;
  assign count_tag_o = eff_primary;
  assign merge_o = link;
  assign merge_primary_o = eff_primary;

  assign issue_o = alloc_o && need_read;
  assign issue_size_o = (miss && s1_pair_q) ? SizeLine : SizeElem;
  assign issue_addr_o    = addr_t'({s1_addr_hi_q, (miss && s1_pair_q) ? 1'b0 :
                                                   s1_entry_q.column[0]}) << ElemOffBits;

  assign hit_valid_o[0] = hit && !s1_entry_q.is_table;
  assign hit_valid_o[1] = hit && s1_entry_q.is_table;
  assign hit_entry_o = s1_entry_q;

  assign perf_lookup_o = Cache && live && ((hit && hit_ready) || alloc_o);
  assign perf_hit_o = hit && hit_ready;
  assign perf_merge_o = link && alloc_o;
  assign busy_o = s1_valid_q;

  // WITNESS CACHE
  if (Cache) begin : gen_cache
    typedef struct packed {
      logic [LineTagBits-1:0] line_tag;
      logic [TagIdxBits-1:0]  primary;
    } line_info_t;

    logic       [ NumLines-1:0] line_valid_q;
    logic       [ NumLines-1:0] line_pending_q;
    logic                       snap_valid_q;
    logic                       snap_pending_q;
    logic                       bypass_q;
    line_info_t                 bypass_info_q;
    line_info_t                 ram_info;
    line_info_t                 alloc_info;
    line_info_t                 eff_info;
    logic       [LineWidth-1:0] ram_data;
    logic                       alloc_line;

    assign alloc_line = alloc_o && miss;
    assign alloc_info = '{line_tag: s1_line_tag, primary: cand_tag_i};

    // Line state flops
    // Valid and pending sit in flops so that a job start clears them at once.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_valid_q   <= '0;
        line_pending_q <= '0;
      end else if (job_start_i) begin
        line_valid_q   <= '0;
        line_pending_q <= '0;
      end else begin
        for (int i = 0; i < NumLines; i++) begin
          if (line_ret_low_i[i&((1<<LowBits)-1)]) begin
            if (line_ret_ok_high_i[i>>LowBits]) begin
              line_pending_q[i] <= 1'b0;
              line_valid_q[i]   <= 1'b1;
            end
            if (line_ret_fail_high_i[i>>LowBits]) begin
              line_pending_q[i] <= 1'b0;
              line_valid_q[i]   <= 1'b0;
            end
          end
        end
        if (alloc_line) begin
          line_pending_q[s1_line] <= 1'b1;
          line_valid_q[s1_line]   <= 1'b0;
        end
      end
    end

    // Snapshot
    // The flops are sampled in the cycle the RAMs are read, so the lookup
    // sees one consistent state. The only write it can miss is the previous
    // lookup's allocation in that cycle, which the bypass register holds. A
    // return in that cycle is ordered after the lookup, which then links.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snap_valid_q   <= 1'b0;
        snap_pending_q <= 1'b0;
        bypass_q       <= 1'b0;
        bypass_info_q  <= '0;
      end else if (advance && entry_valid_i) begin
        snap_valid_q   <= line_valid_q[in_line];
        snap_pending_q <= line_pending_q[in_line];
        bypass_q       <= alloc_line && (s1_line == in_line);
        bypass_info_q  <= alloc_info;
      end
    end

    ksv_ram_1r1w #(
        .Depth      (NumLines),
        .Width      ($bits(line_info_t)),
        .FlopMaxBits(FlopMaxBits)
    ) u_line_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (alloc_line),
        .wr_addr_i(s1_line),
        .wr_data_i(alloc_info),
        .rd_en_i  (advance && entry_valid_i),
        .rd_addr_i(in_line),
        .rd_data_o(ram_info)
    );

    ksv_ram_1r1w #(
        .Depth      (NumLines),
        .Width      (LineWidth),
        .FlopMaxBits(FlopMaxBits)
    ) u_data_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (line_ret_i && line_ret_ok_i),
        .wr_addr_i(line_ret_line_i),
        .wr_data_i(line_ret_data_i),
        .rd_en_i  (advance && entry_valid_i),
        .rd_addr_i(in_line),
        .rd_data_o(ram_data)
    );

    assign eff_info = bypass_q ? bypass_info_q : ram_info;
    assign eff_valid = !bypass_q && snap_valid_q;
    assign eff_pending = bypass_q || snap_pending_q;
    assign tag_match = (eff_info.line_tag == s1_line_tag);
    assign eff_primary = eff_info.primary;
    assign hit_elem_o  = s1_entry_q.column[0] ? ram_data[LineWidth-1:ElemWidth] :
                                                ram_data[ElemWidth-1:0];

    // ASSERTIONS
`ifndef SYNTHESIS
    property p_one_line_writer;
      @(posedge clk_i) disable iff (!rst_ni)
        line_ret_i && alloc_line |-> line_ret_line_i != s1_line;
    endproperty
    assert property (p_one_line_writer);

    property p_return_to_pending_line;
      @(posedge clk_i) disable iff (!rst_ni) line_ret_i |-> line_pending_q[line_ret_line_i];
    endproperty
    assert property (p_return_to_pending_line);

    property p_alloc_on_idle_line;
      @(posedge clk_i) disable iff (!rst_ni) alloc_line |-> !line_pending_q[s1_line];
    endproperty
    assert property (p_alloc_on_idle_line);

    property p_state_exclusive;
      @(posedge clk_i) disable iff (!rst_ni) (line_valid_q & line_pending_q) == '0;
    endproperty
    assert property (p_state_exclusive);

    // Line state changes only at the one line of each update port
    logic [NumLines-1:0] line_written;
    logic [NumLines-1:0] line_written_q;
    logic [NumLines-1:0] line_valid_past_q;
    logic [NumLines-1:0] line_pending_past_q;
    logic                job_start_past_q;
    logic [NumLines-1:0] line_changed;

    always_comb begin
      line_written = '0;
      if (line_ret_i) begin
        line_written[line_ret_line_i] = 1'b1;
      end
      if (alloc_line) begin
        line_written[s1_line] = 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      line_written_q      <= line_written;
      line_valid_past_q   <= line_valid_q;
      line_pending_past_q <= line_pending_q;
      job_start_past_q    <= job_start_i;
    end

    assign line_changed = (line_valid_q ^ line_valid_past_q) | (line_pending_q ^ line_pending_past_q);

    property p_line_ports;
      @(posedge clk_i) disable iff (!rst_ni)
        !job_start_past_q |-> (line_changed & ~line_written_q) == '0;
    endproperty
    assert property (p_line_ports);
`endif
  end else begin : gen_no_cache
    // Every entry reads its own element and no line is kept
    assign eff_valid   = 1'b0;
    assign eff_pending = 1'b1;
    assign tag_match   = 1'b0;
    assign eff_primary = '0;
    assign hit_elem_o  = '0;

    // verilator lint_off UNUSEDSIGNAL
    // Line state inputs have no reader without the cache.
    logic unused_line;
    assign unused_line = ^{job_start_i, cand_tag_i, line_ret_i, line_ret_ok_i, line_ret_line_i,
                           line_ret_ok_high_i, line_ret_fail_high_i, line_ret_low_i,
                           line_ret_data_i, in_line, s1_line_tag};
    // verilator lint_on UNUSEDSIGNAL
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_entry_stable;
    @(posedge clk_i) disable iff (!rst_ni)
      entry_valid_i && !entry_ready_o |=> entry_valid_i && $stable(
        entry_i
    );
  endproperty
  assert property (p_entry_stable);

  property p_one_kind;
    @(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {hit, link, other, miss}
    );
  endproperty
  assert property (p_one_kind);

  property p_hit_no_tag;
    @(posedge clk_i) disable iff (!rst_ni) hit |-> !alloc_o;
  endproperty
  assert property (p_hit_no_tag);

  property p_pending_alone;
    @(posedge clk_i) disable iff (!rst_ni) live && coef_pending |-> other && !alloc_primary_o;
  endproperty
  assert property (p_pending_alone);

  property p_pending_is_table;
    @(posedge clk_i) disable iff (!rst_ni) entry_valid_i && entry_i.pending |-> entry_i.is_table;
  endproperty
  assert property (p_pending_is_table);

  property p_counted_is_link;
    @(posedge clk_i) disable iff (!rst_ni) s1_valid_q && s1_counted_q |-> link;
  endproperty
  assert property (p_counted_is_link);
`endif

endmodule
