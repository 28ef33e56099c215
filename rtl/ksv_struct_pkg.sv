// Types and sizes shared by the structure fetch submodules.
package ksv_struct_pkg;
  import ksv_pkg::*;

  // STREAMS
  // Streams 0 to 2 carry the row pointers of A, B and C, streams 3 to 5 their entries.
  localparam int unsigned NumStreams = 6;
  localparam int unsigned StreamBits = 3;
  localparam int unsigned EntryStream0 = 3;
  localparam int unsigned EntryStreamCap = 4;
  localparam int unsigned NeedSettleCycles = 5;  // from a limit move to its candidate

  // LANDING BUFFER
  // One slot per burst in flight, StructBursts of the configuration. A slot holds
  // 16 beats, which is 1 KiB at the 512-bit beat of the block's port 0.
  localparam int unsigned MinSlots = 8;
  localparam int unsigned MaxSlots = 16;  // coefficient fills own ARID 16 and up
  localparam int unsigned BeatsPerSlot = 16;
  localparam int unsigned BeatIdxBits = 4;
  localparam int unsigned WordShift = 3;  // 8-byte pointers and entries
  localparam int unsigned WordBits = 64;
  localparam int unsigned MinBeatBits = 128;
  localparam int unsigned MaxBeatBits = 512;
  localparam logic [3:0] ArCache = 4'b0000;

  // ROW DESCRIPTORS
  localparam int unsigned QueueSlack = 32;  // free places that let pointer streams run deep

  // Stream positions hold base + 8 * index without wrapping, so an array that
  // ends at 2^64 or a 64-bit index cannot bring the end below the start.
  localparam int unsigned PosBits = AddrBits + WordShift + 1;

  typedef logic [WordBits-1:0] word_t;
  typedef logic [PosBits-1:0] pos_t;
  typedef logic [StreamBits-1:0] stream_t;
  typedef logic [BeatIdxBits-1:0] beat_idx_t;

  // Beat handed from the landing buffer to a consumer, at the width of port 0
  typedef struct packed {
    logic [1:0]             resp;
    logic [AxiDataBits-1:0] data;
  } port_beat_t;

  // Row with at least one entry, as queued for the emitter
  typedef struct packed {
    row_t                    row;
    logic [NumMatrices-1:0]  empty;
    word_t [NumMatrices-1:0] length;
  } row_desc_t;

  // Emitter output with the count flag
  typedef struct packed {
    ksv_entry_t entry;
    logic       last;
  } emit_entry_t;

  // SLOT CAPS
  // The pointer streams together must leave a slot for every entry stream plus
  // one, because the opener admits a row only while more slots are spare than
  // the row needs. With fewer left the opener can wait forever on slots that
  // only its own pointer reads would free.
  function automatic int unsigned ptr_stream_cap(int unsigned slots);
    return (slots - NumMatrices - 1) / NumMatrices;
  endfunction

  // A pointer stream goes beyond this only while the opener has queue slack
  function automatic int unsigned ptr_base_cap(int unsigned slots);
    return (ptr_stream_cap(slots) > 1) ? ptr_stream_cap(slots) - 1 : 1;
  endfunction

  // BEAT WIDTH
  // The beat follows the R data of the unit's AXI type. Every beat holds two or
  // more words, so a lane index has at least one bit.
  function automatic int unsigned beat_shift(int unsigned beat_bits);
    return $clog2(beat_bits / 8);
  endfunction

  function automatic int unsigned lane_bits(int unsigned beat_bits);
    return $clog2(beat_bits / WordBits);
  endfunction

  function automatic bit beat_legal(int unsigned beat_bits);
    return beat_bits >= MinBeatBits && beat_bits <= MaxBeatBits
        && (beat_bits & (beat_bits - 1)) == 0;
  endfunction

  // QUEUE DEPTHS
  // Both queues hold twice the ring of ksv_acc. A block of one-entry rows is
  // emitted only once all its rows are checked, so entry reads must run a
  // ring ahead of the opens, or the first rows of a block open early and
  // hold their ring slots while their entries are still in flight.
  function automatic int unsigned open_queue_depth(int unsigned open_rows);
    return 2 * open_rows;
  endfunction

  function automatic int unsigned row_queue_depth(int unsigned open_rows);
    return 2 * open_rows;
  endfunction

  function automatic bit slots_legal(int unsigned slots);
    return slots >= MinSlots && slots <= MaxSlots && (slots & (slots - 1)) == 0;
  endfunction

endpackage
