// Table image and scoreboard types of the coefficient unit testbench.
package tb_coef_pkg;
  import ksv_pkg::*;

  typedef enum int {
    KindSmall  = 0,
    KindTable  = 1,
    KindRange  = 2,  // index at or past the table length
    KindPoison = 3   // index whose fill always fails
  } entry_kind_e;

  typedef struct {
    row_t        row;
    matrix_e     matrix;
    logic [31:0] coef_word;
    entry_kind_e kind;
    logic [1:0]  resp;       // fill response of a poisoned index
    elem_t       coef;
    bit          seen;       // left ksv_coef
    bit          pending;    // left without its value
    bit          done;       // value checked, or discarded with its failed fill
  } expect_t;

  // Pending entry held by the gather model until it is released
  typedef struct {
    int unsigned     column;
    fill_idx_t       fill;
    logic            gen;
    bit              resolved;
    longint unsigned due;
  } held_t;

  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  // Element t of the table image of a job
  function automatic elem_t table_value(int unsigned seed, int unsigned index);
    elem_t value;
    for (int word = 0; word < 4; word++) begin
      value[64*word+:64] = mix64({seed, index} ^ (64'(word) << 58));
    end
    return value;
  endfunction

  // Bytes outside the table
  function automatic elem_t filler_value(addr_t addr);
    elem_t value;
    for (int word = 0; word < 4; word++) begin
      value[64*word+:64] = ~mix64(addr ^ (64'(word) << 60));
    end
    return value;
  endfunction

  // The unit keeps the low width bits of an element and drives the rest to zero
  function automatic elem_t at_width(elem_t value, int unsigned width);
    elem_t mask;
    mask = '1;
    if (width < ElemBits) begin
      mask = ~(mask << width);
    end
    return value & mask;
  endfunction

  // Bit 30 is the sign of a small coefficient
  function automatic elem_t small_value(logic [31:0] word, int unsigned width);
    elem_t value;
    value = '0;
    if (word[30]) begin
      value = '1;
    end
    value[SmallBits-1:0] = word[SmallBits-1:0];
    return at_width(value, width);
  endfunction

endpackage
