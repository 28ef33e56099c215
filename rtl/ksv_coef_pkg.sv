// Internal types of the coefficient decode unit and its cache.
package ksv_coef_pkg;
  import ksv_pkg::*;

  // CACHE GEOMETRY
  // The ways are fixed by the pseudo-LRU tree. The sets are CoefLines / CoefWays.
  localparam int unsigned CoefWays = 4;
  localparam int unsigned WayBits = 2;
  localparam int unsigned PlruBits = CoefWays - 1;
  localparam int unsigned MinSets = 2;
  localparam int unsigned MaxSets = 4096;

  // FILL REGISTERS
  localparam int unsigned FillBits = FillIdxBits;

  // ELEMENT WIDTH
  // The narrowest element still holds a small coefficient with its sign bit.
  localparam int unsigned MinElemWidth = SmallBits + 1;

  // Entries that can hold a fill number beyond the gather tags: the lookup FIFO,
  // the output slice and the queues of ksv_gather ahead of its tags
  localparam int unsigned HoldSlack = 64;

  // Cycles a cache write may wait behind back-to-back lookups
  localparam int unsigned WriteWaitMax = 7;
  localparam int unsigned WriteWaitBits = 3;

  typedef logic [TableIdxBits-1:0] table_idx_t;
  typedef logic [WayBits-1:0] coef_way_t;
  typedef logic [PlruBits-1:0] coef_plru_t;
  typedef logic [FillBits-1:0] fill_id_t;

  // Entry fields kept while a lookup is in flight
  typedef struct packed {
    row_t    row;
    matrix_e matrix;
    col_t    column;
  } coef_meta_t;

  // Entry with its coefficient word decoded ahead of the lookup
  typedef struct packed {
    ksv_entry_t entry;
    logic       is_small;  // bit 31 clear
    logic       in_range;  // table index below the table length
  } coef_in_t;

  typedef enum logic [1:0] {
    FillIdle    = 2'd0,
    FillPending = 2'd1,  // read outstanding
    FillReady   = 2'd2,  // data held until its entries are released
    FillFailed  = 2'd3   // error returned, waiting for its entries
  } fill_state_e;

  function automatic int unsigned coef_sets(int unsigned lines);
    return lines / CoefWays;
  endfunction

  function automatic bit lines_legal(int unsigned lines);
    int unsigned sets = coef_sets(lines);
    return sets * CoefWays == lines && sets >= MinSets && sets <= MaxSets
        && (sets & (sets - 1)) == 0;
  endfunction

  // An element is read as ElemWidth / 8 bytes rounded up to a power of two, so
  // ARSIZE and the element stride of the table are both this shift.
  function automatic int unsigned elem_shift(int unsigned width);
    return $clog2((width + 7) / 8);
  endfunction

  function automatic bit elem_legal(int unsigned width, int unsigned beat_bits);
    return width >= MinElemWidth && width <= ElemBits && beat_bits >= (8 << elem_shift(width)) &&
        (beat_bits & (beat_bits - 1)) == 0;
  endfunction

  // XOR fold of the table index onto the set index: index bit b lands on set bit
  // b mod set_bits. The result is zero above set_bits.
  function automatic table_idx_t coef_fold(table_idx_t index, int unsigned set_bits);
    table_idx_t fold = '0;
    for (int unsigned b = 0; b < TableIdxBits; b++) begin
      fold[b%set_bits] ^= index[b];
    end
    return fold;
  endfunction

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
