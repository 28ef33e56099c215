// Reference model of the bursts, element places and memory contents of one tile transfer.
package tb_ntt_xfer_pkg;
  import ksv_ntt_pkg::*;

  // Byte addresses keep every carry of the segment arithmetic, so an address past 2^64 shows
  typedef logic [95:0] byte_addr_t;

  localparam int unsigned BeatBytes = 64;
  localparam int unsigned ElemStep = 32;  // bytes per element in memory
  localparam int unsigned SplitBytes = 1024;
  localparam int unsigned PageBytes = 4096;

  // One burst of the transfer, in issue order
  typedef struct {
    byte_addr_t  addr;
    int unsigned beats;
    int unsigned seg;
    int unsigned first_elem;   // element of the segment in the burst's first beat
    int unsigned pass;
    int unsigned vector;
    bit          over;         // a byte lies at or above 2^64
    bit          tile_last;    // last burst of the tile
  } xfer_burst_t;

  // One element of the transfer, in segment order
  typedef struct {
    byte_addr_t  addr;         // memory byte address
    int unsigned tile_pos;     // logical tile address of the load, or the row read by the store
    int unsigned burst;        // index into the burst list
    int unsigned beat;         // beat inside the burst
    bit          upper;        // bits 511:256 of the beat
  } xfer_elem_t;

  typedef struct {
    xfer_burst_t bursts[$];
    xfer_elem_t  elems[$];
  } xfer_t;

  function automatic int unsigned rev_bits(int unsigned value, int unsigned width);
    int unsigned result = 0;
    for (int unsigned b = 0; b < width; b++) begin
      result = (result << 1) | ((value >> b) & 1);
    end
    return result;
  endfunction

  // Logical tile address of element e of segment i. Rows are counted in memory order for the
  // load and bit-reversed over log_rows for the store.
  function automatic int unsigned tile_position(ksv_ntt_xfer_cmd_t cmd, int unsigned i,
                                                int unsigned e, bit store);
    int unsigned row;
    int unsigned col;
    row = cmd.column_layout ? e : i;
    col = cmd.column_layout ? i : e;
    if (store) begin
      row = rev_bits(row, int'(cmd.log_rows));
    end
    return row * (1 << int'(cmd.log_cols)) + col;
  endfunction

  function automatic byte_addr_t segment_start(ksv_ntt_xfer_cmd_t cmd, int unsigned i);
    byte_addr_t base;
    base = byte_addr_t'(cmd.seg_addr);
    if (cmd.addr_carry) begin
      base += byte_addr_t'(1) << AddrBits;
    end
    return base + byte_addr_t'(cmd.seg_stride) * byte_addr_t'(i);
  endfunction

  function automatic void build_xfer(ksv_ntt_xfer_cmd_t cmd, bit store, ref xfer_t x);
    int unsigned seg_elems;
    x.bursts.delete();
    x.elems.delete();
    seg_elems = 1 << int'(cmd.seg_log);
    for (int unsigned i = 0; i < int'(cmd.num_segs); i++) begin
      byte_addr_t start;
      byte_addr_t stop;
      byte_addr_t at;
      start = segment_start(cmd, i);
      stop  = start + byte_addr_t'(seg_elems * ElemStep);
      at    = start;

      // Bursts end at the segment end or the next 1 KiB boundary
      while (at < stop) begin
        xfer_burst_t b;
        byte_addr_t  boundary;
        byte_addr_t  tail;
        boundary = (at / SplitBytes + 1) * SplitBytes;
        tail = (boundary < stop) ? boundary : stop;
        b.addr = at;
        b.beats = int'((tail - at) / BeatBytes);
        b.seg = i;
        b.first_elem = int'((at - start) / ElemStep);
        b.pass = int'(cmd.pass);
        b.vector = int'(cmd.vector) + (cmd.per_vector ? i : 0);
        b.over = (tail - 1) >= (byte_addr_t'(1) << AddrBits);
        b.tile_last = 1'b0;
        x.bursts.push_back(b);
        at = tail;
      end

      for (int unsigned e = 0; e < seg_elems; e++) begin
        xfer_elem_t el;
        byte_addr_t ea;
        ea = start + byte_addr_t'(e * ElemStep);
        el.addr = ea;
        el.tile_pos = tile_position(cmd, i, e, store);
        el.upper = e[0];
        el.burst = 0;
        el.beat = 0;
        for (int n = x.bursts.size() - 1; n >= 0; n--) begin
          if (x.bursts[n].seg == i && ea >= x.bursts[n].addr) begin
            el.burst = n;
            el.beat = int'((ea - x.bursts[n].addr) / BeatBytes);
            break;
          end
        end
        x.elems.push_back(el);
      end
    end
    if (x.bursts.size() != 0) begin
      x.bursts[x.bursts.size()-1].tile_last = 1'b1;
    end
  endfunction

  // MEMORY AND TILE CONTENTS
  function automatic logic [63:0] mix64(logic [63:0] value);
    value = value ^ (value >> 31);
    value = value * 64'h9e37_79b9_7f4a_7c15;
    value = value ^ (value >> 29);
    value = value * 64'hbf58_476d_1ce4_e5b9;
    value = value ^ (value >> 32);
    return value;
  endfunction

  // Every memory element differs from every other one, so a misplaced element shows
  function automatic elem_t mem_elem(logic [63:0] addr, logic [63:0] salt);
    elem_t value;
    for (int unsigned q = 0; q < 4; q++) begin
      value[64*q+:64] = mix64(addr ^ salt ^ {q[3:0], 60'h0});
    end
    return value;
  endfunction

  // The scale stand-ins combine element n of a side with factor n of that side, so an element
  // paired with the wrong factor shows
  function automatic elem_t factor_of(int unsigned index, logic [63:0] salt);
    return mem_elem(64'(index) * 64'h100 + 64'h77, ~salt);
  endfunction

  function automatic elem_t low_bits(elem_t value, int unsigned width);
    elem_t mask;
    mask = (width >= ElemBits) ? '1 : ((elem_t'(1) << width) - 1);
    return value & mask;
  endfunction

  function automatic elem_t scaled(elem_t value, int unsigned index, logic [63:0] salt,
                                   int unsigned width);
    return low_bits(value ^ factor_of(index, salt), width);
  endfunction

  // COMMANDS
  // A tile shape of the specification: log_rows + log_cols = tile_log, or fewer columns in the
  // last tile of a single pass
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

    // A column tile holds whole vectors of a single pass, so it may have one column
    rows = cmd.column_layout ? $urandom_range(tile_log, 1) : $urandom_range(tile_log - 1, 1);
    cmd.log_rows = shape_t'(rows);
    cols = tile_log - rows;
    if (cmd.column_layout) begin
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
