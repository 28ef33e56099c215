// Transfer commands, burst lists and element placement of the tile load and store, from the specification.
package tb_ntt_xfer_pkg;
  import ksv_ntt_pkg::*;

  typedef logic [AddrBits:0] wide_addr_t;  // with the carry past 2^64

  typedef struct {
    wide_addr_t addr;
    int unsigned beats;
    int unsigned seg;
    int unsigned first_beat;  // inside the segment
    int unsigned vector;
    bit last;  // last burst of the command
  } burst_t;

  // ELEMENT PLACEMENT
  // Element e of segment i in the tile buffer, as the load writes it
  function automatic int unsigned load_addr(ksv_ntt_xfer_cmd_t cmd, int unsigned i,
                                            int unsigned e);
    if (cmd.column_layout) begin
      return (e << cmd.log_cols) + i;
    end
    return (i << cmd.log_cols) + e;
  endfunction

  function automatic int unsigned reverse_bits(int unsigned value, int unsigned width);
    int unsigned result = 0;
    for (int unsigned b = 0; b < width; b++) begin
      if (value[b]) begin
        result |= 1 << (width - 1 - b);
      end
    end
    return result;
  endfunction

  // The store reads row bit_reverse(row, log_rows), the row being i or e by layout
  function automatic int unsigned store_addr(ksv_ntt_xfer_cmd_t cmd, int unsigned i,
                                             int unsigned e);
    if (cmd.column_layout) begin
      return (reverse_bits(e, cmd.log_rows) << cmd.log_cols) + i;
    end
    return (reverse_bits(i, cmd.log_rows) << cmd.log_cols) + e;
  endfunction

  // BURSTS
  // Segment i starts at seg_addr + i * seg_stride and is cut at every 1 KiB boundary
  function automatic void bursts_of(ksv_ntt_xfer_cmd_t cmd, ref burst_t list[$]);
    wide_addr_t  seg_start;
    wide_addr_t  addr;
    int unsigned seg_beats;
    int unsigned left;
    int unsigned beat;
    seg_beats = (1 << cmd.seg_log) / 2;
    for (int unsigned i = 0; i < cmd.num_segs; i++) begin
      seg_start = {cmd.addr_carry, cmd.seg_addr} + wide_addr_t'(cmd.seg_stride) * i;
      addr = seg_start;
      left = seg_beats;
      beat = 0;
      while (left > 0) begin
        burst_t      b;
        int unsigned room;
        room = 16 - int'(addr[9:6]);
        b.addr = addr;
        b.beats = (left < room) ? left : room;
        b.seg = i;
        b.first_beat = beat;
        b.vector = cmd.per_vector ? int'(cmd.vector) + i : int'(cmd.vector);
        left -= b.beats;
        beat += b.beats;
        b.last = (i == cmd.num_segs - 1) && (left == 0);
        addr += wide_addr_t'(b.beats) * 64;
        list.push_back(b);
      end
    end
  endfunction

  // A burst any byte of which lies at or above 2^64
  function automatic bit burst_over(burst_t b);
    wide_addr_t last_byte = b.addr + wide_addr_t'(b.beats) * 64 - 1;
    return last_byte[AddrBits];
  endfunction

  // MEMORY CONTENTS
  function automatic logic [63:0] mix64(logic [63:0] x);
    x = x ^ (x >> 33);
    x = x * 64'hff51afd7ed558ccd;
    x = x ^ (x >> 33);
    x = x * 64'hc4ceb9fe1a85ec53;
    x = x ^ (x >> 33);
    return x;
  endfunction

  // Every byte address holds a known 256-bit element, so that any misplaced beat shows
  function automatic elem_t mem_elem(logic [63:0] addr, logic [63:0] salt);
    elem_t value;
    for (int unsigned q = 0; q < 4; q++) begin
      value[64*q+:64] = mix64(addr ^ salt ^ (64'(q) << 60));
    end
    return value;
  endfunction

  // The scale stand-ins apply this in place of a Montgomery product
  function automatic elem_t scale_of(elem_t value, int unsigned width);
    elem_t mask = (width >= ElemBits) ? '1 : ((elem_t'(1) << width) - 1);
    return (value ^ elem_t'(256'h5a5a_3c3c_0f0f_9696_a5a5_c3c3_f0f0_6969_1234_5678_9abc_def0_0fed_cba9_8765_4321))
        & mask;
  endfunction

  // COMMANDS
  // A tile shape of the specification: log_rows + log_cols = tile_log, or fewer columns in
  // the last tile of a single pass. The segments follow the layout.
  function automatic ksv_ntt_xfer_cmd_t random_cmd(int unsigned tile_log, buf_idx_t buffer,
                                                   bit factor, int unsigned max_stride_kib);
    ksv_ntt_xfer_cmd_t cmd;
    int unsigned       rows;
    int unsigned       cols;
    cmd = '0;
    cmd.buffer = buffer;
    cmd.pass = pass_t'($urandom_range(3));
    cmd.vector = vector_t'($urandom_range(60000));
    cmd.factor = factor;
    cmd.column_layout = $urandom_range(1);
    // Columns hold whole vectors of a single pass, so a column tile may be one column
    rows = cmd.column_layout ? $urandom_range(tile_log, 1) : $urandom_range(tile_log - 1, 1);
    cmd.log_rows = shape_t'(rows);
    cols = tile_log - rows;
    if (cmd.column_layout) begin
      // The last tile of a single pass may be short of columns
      if ($urandom_range(3) == 0) begin
        cols = $urandom_range(cols);
      end
      cmd.seg_log    = shape_t'(rows);
      cmd.num_segs   = count_t'(1 << cols);
      cmd.per_vector = $urandom_range(1);
      if ($urandom_range(3) == 0) begin
        cmd.num_segs = count_t'($urandom_range(1 << cols, 1));
      end
    end else begin
      cmd.seg_log  = shape_t'(cols);
      cmd.num_segs = count_t'(1 << rows);
    end
    cmd.log_cols = shape_t'(cols);
    cmd.seg_addr = {$urandom(), $urandom()};
    cmd.seg_addr[63:40] = '0;
    cmd.seg_addr[5:0] = '0;
    cmd.seg_stride = addr_t'($urandom_range(max_stride_kib * 16, 1)) << 6;
    cmd.last_tile = ($urandom_range(7) == 0);
    return cmd;
  endfunction

endpackage
