// Internal types of the coefficient decode unit and its cache.
package ksv_coef_pkg;
  import ksv_pkg::*;

  // CACHE GEOMETRY
  localparam int unsigned CoefWays = 4;
  localparam int unsigned CoefSets = 256;
  localparam int unsigned WayBits = 2;
  localparam int unsigned SetBits = 8;
  localparam int unsigned CoefTagBits = TableIdxBits - SetBits;  // index bits 19:8
  localparam int unsigned PlruBits = CoefWays - 1;

  // FILL REGISTERS AND MISS BUFFER
  localparam int unsigned FillBits = 4;
  localparam int unsigned FillCountBits = FillBits + 1;
  localparam int unsigned MissSlots = 64;
  localparam int unsigned SlotBits = 6;
  localparam int unsigned SlotCountBits = SlotBits + 1;

  // Cycles a cache write may wait behind back-to-back lookups
  localparam int unsigned WriteWaitMax = 7;
  localparam int unsigned WriteWaitBits = 3;

  typedef logic [TableIdxBits-1:0] table_idx_t;
  typedef logic [SetBits-1:0] coef_set_t;
  typedef logic [CoefTagBits-1:0] coef_tag_t;
  typedef logic [WayBits-1:0] coef_way_t;
  typedef logic [PlruBits-1:0] coef_plru_t;
  typedef logic [FillBits-1:0] fill_id_t;
  typedef logic [SlotBits-1:0] slot_id_t;

  // Entry fields kept while a lookup is in flight or parked
  typedef struct packed {
    row_t    row;
    matrix_e matrix;
    col_t    column;
  } coef_park_t;

  // Entry with its coefficient word decoded ahead of the lookup
  typedef struct packed {
    ksv_entry_t entry;
    logic       is_small;  // bit 31 clear
    logic       in_range;  // table index below the table length
  } coef_in_t;

  typedef enum logic [1:0] {
    FillIdle    = 2'd0,
    FillPending = 2'd1,  // read outstanding
    FillReady   = 2'd2,  // data held, serving waiters
    FillFailed  = 2'd3   // error response, waiting for lookups in flight
  } fill_state_e;

  // XOR fold of the table index onto the set index
  function automatic coef_set_t coef_set(table_idx_t index);
    return index[7:0] ^ index[15:8] ^ {4'b0000, index[19:16]};
  endfunction

  // The low index bits follow from the set and the tag, so they are not stored
  // verilator lint_off UNUSEDSIGNAL
  function automatic coef_tag_t coef_tag(table_idx_t index);
    return index[TableIdxBits-1:SetBits];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Tree pseudo-LRU: bit 0 picks the half, bits 1 and 2 the way inside it
  function automatic coef_way_t plru_victim(coef_plru_t plru);
    if (!plru[0]) begin
      return {1'b0, plru[1]};
    end
    return {1'b1, plru[2]};
  endfunction

  function automatic coef_plru_t plru_touch(coef_plru_t plru, coef_way_t way);
    coef_plru_t next;
    next = plru;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

endpackage
