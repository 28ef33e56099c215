// Types and sizes shared by the structure fetch submodules.
package ksv_struct_pkg;
  import ksv_pkg::*;

  // STREAMS
  // Streams 0 to 2 carry the row pointers of A, B and C, streams 3 to 5 their entries.
  localparam int unsigned NumStreams = 6;
  localparam int unsigned StreamBits = 3;
  localparam int unsigned EntryStream0 = 3;
  localparam int unsigned PtrStreamCap = 4;
  localparam int unsigned PtrBaseCap = 3;  // beyond this only while the opener has queue slack
  localparam int unsigned EntryStreamCap = 4;
  localparam int unsigned NeedSettleCycles = 5;  // from a limit move to its candidate

  // LANDING BUFFER
  localparam int unsigned NumSlots = 16;
  localparam int unsigned SlotBits = 4;
  localparam int unsigned BeatsPerSlot = 16;
  localparam int unsigned BeatIdxBits = 4;
  localparam int unsigned BeatShift = 6;  // 64-byte beats
  localparam int unsigned BlockShift = 10;  // 1 KiB bursts
  localparam int unsigned WordShift = 3;  // 8-byte pointers and entries
  localparam int unsigned LaneBits = 3;
  localparam int unsigned WordBits = 64;
  localparam int unsigned LandBanks = 8;
  localparam int unsigned LandBankBits = AxiDataBits / LandBanks;
  localparam int unsigned LandAddrBits = SlotBits + BeatIdxBits;
  localparam logic [2:0] ArSizeBeat = 3'd6;
  localparam logic [3:0] ArCache = 4'b0000;

  // ROW DESCRIPTORS
  localparam int unsigned RowQueueDepth = 512;  // latency plus one block of one-entry rows
  localparam int unsigned OpenQueueDepth = 256;
  localparam int unsigned QueueSlack = 32;  // free places that let pointer streams run deep

  typedef logic [WordBits-1:0] word_t;
  typedef logic [StreamBits-1:0] stream_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [BeatIdxBits-1:0] beat_idx_t;
  typedef logic [LaneBits-1:0] lane_t;

  // Beat handed from the landing buffer to a consumer
  typedef struct packed {
    logic [1:0]             resp;
    logic [AxiDataBits-1:0] data;
  } land_beat_t;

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

endpackage
