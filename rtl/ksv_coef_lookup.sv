// Coefficient decode and cache lookup pipeline with the cache arrays.
module ksv_coef_lookup
  import ksv_pkg::*;
  import ksv_coef_pkg::*;
#(
    parameter  int unsigned OutCountBits = 3,
    parameter  int unsigned Sets         = 256,
    parameter  int unsigned ElemWidth    = ElemBits,
    parameter  int unsigned FlopMaxBits  = 4096,
    localparam int unsigned SetBits      = $clog2(Sets),
    localparam int unsigned CoefTagBits  = TableIdxBits - SetBits
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  job_start_i,
    input addr_t table_base_i,
    input row_t  kill_row_i,

    input  coef_in_t in_entry_i,
    input  logic     in_valid_i,
    output logic     in_ready_o,

    input logic [OutCountBits-1:0] out_free_i,
    input logic                    hold_i,

    input  logic                       wr_req_i,
    input  table_idx_t                 wr_index_i,
    input  logic       [ElemWidth-1:0] wr_data_i,
    output logic                       wr_done_o,

    output logic range_err_o,
    output row_t range_err_row_o,

    output logic       s1_table_o,
    output table_idx_t s1_index_o,

    output logic                       s2_valid_o,
    output coef_meta_t                 s2_entry_o,
    output logic                       s2_is_table_o,
    output table_idx_t                 s2_index_o,
    output logic                       s2_hit_o,
    output logic       [ElemWidth-1:0] s2_coef_o,
    output addr_t                      s2_addr_o,
    output logic                       busy_o
);

  typedef logic [SetBits-1:0] set_t;
  typedef logic [CoefTagBits-1:0] tag_t;
  typedef logic [ElemWidth-1:0] coef_t;

  function automatic set_t coef_set(table_idx_t index);
    return SetBits'(coef_fold(index, SetBits));
  endfunction

  // The low index bits follow from the set and the tag, so they are not stored
  function automatic tag_t coef_tag(table_idx_t index);
    return CoefTagBits'(index >> SetBits);
  endfunction

  // INPUT DECODE
  logic                       in_small;
  logic       [SmallBits-1:0] in_index_full;
  table_idx_t                 in_index;
  set_t                       in_set;
  logic                       in_in_range;
  logic                       in_killed;
  logic                       in_lookup;
  logic       [          1:0] flight_count;
  logic                       out_room;
  logic                       write_force;
  logic                       accept;
  logic                       lookup_go;
  logic                       pass_go;

  logic                       s1_valid_q;
  logic                       s1_table_q;
  logic                       s1_fresh_q;  // first cycle in S1
  coef_meta_t                 s1_entry_q;
  logic       [SmallBits-1:0] s1_small_q;
  table_idx_t                 s1_index_q;
  set_t                       s1_set_q;
  logic       [ CoefWays-1:0] s1_line_valid_q;
  logic                       s2_valid_q;
  logic                       s2_table_q;
  logic                       s2_hit_q;

  assign in_small = in_entry_i.is_small;
  assign in_index_full = in_entry_i.entry.coef_word[SmallBits-1:0];
  assign in_index = in_index_full[TableIdxBits-1:0];
  assign in_set = coef_set(in_index);
  assign in_in_range = in_entry_i.in_range;
  assign in_killed = in_entry_i.entry.row >= kill_row_i;
  // Killed entries still pass S0 and are dropped in S2, to keep the row compare off the accept path
  assign in_lookup = !in_small && in_in_range;

  // Room in the lookup FIFO is reserved for every entry in flight. S1 and S2
  // stall only while a miss in S2 waits for a free fill register.
  assign flight_count = 2'(s1_valid_q) + 2'(s2_valid_q);
  assign out_room = out_free_i > OutCountBits'(flight_count);

  assign in_ready_o = !hold_i && (in_small ? out_room : (!in_lookup || (out_room && !write_force)));
  assign accept = in_valid_i && in_ready_o;
  assign lookup_go = accept && in_lookup;
  assign pass_go = accept && in_small;

  assign range_err_o = accept && !in_small && !in_in_range && !in_killed;
  assign range_err_row_o = in_entry_i.entry.row;

  // CACHE WRITE SCHEDULING
  // A fill write takes the RAM ports only in a cycle without a lookup read.
  // After WriteWaitMax blocked cycles the lookup side yields for one cycle.
  logic       [WriteWaitBits-1:0] write_wait_q;
  set_t                           wr_set;
  coef_way_t                      wr_way;
  logic       [     CoefWays-1:0] line_valid_q  [Sets];
  coef_plru_t                     plru_q        [Sets];
  logic       [     CoefWays-1:0] wr_line_valid;
  logic                           wr_has_free;
  coef_way_t                      wr_free_way;

  assign wr_done_o   = wr_req_i && !lookup_go;
  assign write_force = (write_wait_q == WriteWaitBits'(WriteWaitMax));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_wait_q <= '0;
    end else if (!wr_req_i || wr_done_o) begin
      write_wait_q <= '0;
    end else if (!write_force) begin
      write_wait_q <= write_wait_q + 1'b1;
    end
  end

  // Victim: the lowest invalid way, otherwise the pseudo-LRU way
  assign wr_set        = coef_set(wr_index_i);
  assign wr_line_valid = line_valid_q[wr_set];

  always_comb begin
    wr_has_free = 1'b0;
    wr_free_way = '0;
    for (int way = CoefWays - 1; way >= 0; way--) begin
      if (!wr_line_valid[way]) begin
        wr_has_free = 1'b1;
        wr_free_way = WayBits'(way);
      end
    end
  end

  assign wr_way = wr_has_free ? wr_free_way : plru_victim(plru_q[wr_set]);

  // CACHE ARRAYS
  tag_t                     tag_rd       [CoefWays];
  coef_t                    data_rd      [CoefWays];
  logic      [CoefWays-1:0] s1_hit_way;
  logic                     s1_hit;
  coef_way_t                s1_hit_index;
  coef_t                    s1_hit_data;

  for (genvar way = 0; way < CoefWays; way++) begin : gen_way
    logic ram_en;
    set_t ram_addr;

    assign ram_en   = lookup_go || (wr_done_o && (wr_way == WayBits'(way)));
    assign ram_addr = lookup_go ? in_set : wr_set;

    ksv_ram_1rw #(
        .Depth      (Sets),
        .Width      (CoefTagBits),
        .FlopMaxBits(FlopMaxBits)
    ) u_tag_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (ram_en),
        .wr_i     (!lookup_go),
        .addr_i   (ram_addr),
        .wr_data_i(coef_tag(wr_index_i)),
        .rd_data_o(tag_rd[way])
    );

    ksv_ram_1rw #(
        .Depth      (Sets),
        .Width      (ElemWidth),
        .FlopMaxBits(FlopMaxBits)
    ) u_data_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (ram_en),
        .wr_i     (!lookup_go),
        .addr_i   (ram_addr),
        .wr_data_i(wr_data_i),
        .rd_data_o(data_rd[way])
    );

    assign s1_hit_way[way] = s1_line_valid_q[way] && (tag_rd[way] == coef_tag(s1_index_q));
  end

  // LINE STATE
  // Valid bits and pseudo-LRU bits live in flops, so a job start clears them in one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < Sets; set++) begin
        line_valid_q[set] <= '0;
        plru_q[set]       <= '0;
      end
    end else if (job_start_i) begin
      for (int set = 0; set < Sets; set++) begin
        line_valid_q[set] <= '0;
        plru_q[set]       <= '0;
      end
    end else begin
      if (s1_hit && s1_fresh_q) begin
        plru_q[s1_set_q] <= plru_touch(plru_q[s1_set_q], s1_hit_index);
      end
      if (wr_done_o) begin
        line_valid_q[wr_set][wr_way] <= 1'b1;
        if (s1_hit && s1_fresh_q && (s1_set_q == wr_set)) begin
          plru_q[wr_set] <= plru_touch(plru_touch(plru_q[wr_set], s1_hit_index), wr_way);
        end else begin
          plru_q[wr_set] <= plru_touch(plru_q[wr_set], wr_way);
        end
      end
    end
  end

  // STAGE 1
  // A held entry keeps its RAM read data, because the RAMs hold read data
  // until the next read and S0 starts none while S1 is held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_table_q <= 1'b0;
      s1_fresh_q <= 1'b0;
    end else begin
      s1_fresh_q <= lookup_go || pass_go;
      if (!hold_i) begin
        s1_valid_q <= lookup_go || pass_go;
        s1_table_q <= lookup_go;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_go || pass_go) begin
      s1_entry_q <= '{
          row: in_entry_i.entry.row,
          matrix: in_entry_i.entry.matrix,
          column: in_entry_i.entry.column
      };
      s1_small_q <= in_index_full;
      s1_index_q <= in_index;
      s1_set_q <= in_set;
      s1_line_valid_q <= line_valid_q[in_set];
    end
  end

  // Tag compare and way select
  always_comb begin
    s1_hit_index = '0;
    s1_hit_data  = '0;
    for (int way = 0; way < CoefWays; way++) begin
      if (s1_hit_way[way]) begin
        s1_hit_index = WayBits'(way);
        s1_hit_data  = s1_hit_data | data_rd[way];
      end
    end
  end

  assign s1_hit     = s1_valid_q && s1_table_q && (s1_hit_way != '0);
  assign s1_table_o = s1_valid_q && s1_table_q;
  assign s1_index_o = s1_index_q;

  // STAGE 2
  coef_meta_t s2_entry_q;
  table_idx_t s2_index_q;
  coef_t      s2_coef_q;
  // Fill address in two pieces, the index part in S1 and the carry in S2
  localparam int unsigned ElemShift = elem_shift(ElemWidth);
  localparam int unsigned AddrHighBits = AddrBits - TableIdxBits - ElemShift;
  logic [TableIdxBits:0] s2_addr_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_table_q <= 1'b0;
      s2_hit_q   <= 1'b0;
    end else if (!hold_i) begin
      s2_valid_q <= s1_valid_q;
      s2_table_q <= s1_table_q;
      s2_hit_q   <= s1_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && !hold_i) begin
      s2_entry_q <= s1_entry_q;
      s2_index_q <= s1_index_q;
      s2_coef_q <= s1_table_q ? s1_hit_data : coef_t'(signed'(s1_small_q));
      s2_addr_low_q <= {1'b0, table_base_i[TableIdxBits+ElemShift-1:ElemShift]} + {1'b0, s1_index_q};
    end
  end

  assign s2_valid_o = s2_valid_q;
  assign s2_entry_o = s2_entry_q;
  assign s2_is_table_o = s2_table_q;
  assign s2_index_o = s2_index_q;
  assign s2_hit_o = s2_hit_q;
  assign s2_coef_o = s2_coef_q;
  assign s2_addr_o = {
    table_base_i[AddrBits-1:TableIdxBits+ElemShift] + AddrHighBits'(s2_addr_low_q[TableIdxBits]),
    s2_addr_low_q[TableIdxBits-1:0],
    table_base_i[ElemShift-1:0]
  };
  assign busy_o = s1_valid_q || s2_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_ram_one_access;
    @(posedge clk_i) disable iff (!rst_ni) !(lookup_go && wr_done_o);
  endproperty
  assert property (p_ram_one_access);

  property p_lookup_one_hit;
    @(posedge clk_i) disable iff (!rst_ni) s1_valid_q && s1_table_q |-> $onehot0(
        s1_hit_way
    );
  endproperty
  assert property (p_lookup_one_hit);

  property p_write_not_starved;
    @(posedge clk_i) disable iff (!rst_ni) write_force |-> wr_done_o;
  endproperty
  assert property (p_write_not_starved);

  property p_hold_no_accept;
    @(posedge clk_i) disable iff (!rst_ni) hold_i |-> !accept;
  endproperty
  assert property (p_hold_no_accept);

  // A held S1 entry sees the same read data in every cycle of the hold
  property p_hold_keeps_read;
    @(posedge clk_i) disable iff (!rst_ni) s1_valid_q && hold_i |=> s1_valid_q && $stable(
        s1_hit_way
    ) && $stable(
        s1_hit_data
    );
  endproperty
  assert property (p_hold_keeps_read);
`endif

endmodule
