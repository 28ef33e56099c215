ksv_coef
========

``ksv_coef`` decodes the coefficient word of every entry from ``ksv_struct``
and hands the entry to ``ksv_gather`` with its coefficient value. A small
coefficient (bit 31 clear) leaves sign-extended to 256 bits with ``is_table``
clear. A table coefficient (bit 31 set) is looked up in a 1,024-element
coefficient cache and leaves with the whole table element and ``is_table``
set. Misses are filled over port 0 and never block the entries behind them,
so entries may leave in a different order than they arrived.

The unit takes one entry per cycle and emits one per cycle while entries hit
or are small. It is split into four modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``ksv_coef``
     - decode and range check, input and output slices, lookup outcome,
       output arbitration, error and event registers, idle
   * - ``ksv_coef_lookup``
     - S0 accept, tag and data RAMs, valid and pseudo-LRU bits, the two
       lookup stages and the cache write port
   * - ``ksv_coef_fill``
     - 16 fill registers, merging, the read queue, the return stage and the
       fill error report
   * - ``ksv_coef_miss``
     - 64-entry miss buffer and its drain into the output
   * - ``ksv_coef_pkg``
     - ways, legal sizes, set fold, pseudo-LRU functions and internal types

Cache
-----

The cache has 4 ways of ``CoefLines`` / 4 sets, which is 256 in the full
and lite builds, and this section gives the sizes at 256 sets. The rule for
other sizes is in ``microarchitecture.rst``. The set of table index ``t`` is
``t[7:0] ^ t[15:8] ^ {4'b0, t[19:16]}``, so values at a large power-of-two
stride still spread over the sets. The tag is ``t[19:8]``, because the low
byte follows from the set and the tag. Each way has a 256 x 256 data RAM and
a 256 x 12 tag RAM, all single-port ``ksv_ram_1rw``. Valid bits (256 x 4)
and tree pseudo-LRU bits (256 x 3) are flops, and ``job_start_i`` clears
both in one cycle.

Pseudo-LRU bit 0 names the half holding the victim (0 for ways 0 and 1),
bit 1 the victim inside the lower half and bit 2 inside the upper half.
Every hit and every line write points the bits of its set away from the way
it touched. A fill takes the lowest invalid way of its set, otherwise the
way the bits name. Lines are written only with complete data, so a cache
way never holds a pending fill and replacing any way loses nothing: the
entries that hit the old line already carry its value.

Lookup pipeline
---------------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - S0
     - Entry from the input slice, whose word was decoded and range checked
       on the way in. A valid table lookup reads all tags and data ways of
       its set and the set's valid bits.
   * - S1
     - Tag compare and way select. Pseudo-LRU update on a hit. The low
       20 bits of the fill address are added.
   * - S2
     - Outcome. A hit or small entry is pushed to the lookup FIFO. A miss
       is matched against the fill registers in this cycle.

S1 and S2 never stall. S0 accepts an entry only when the 4-entry lookup
FIFO has room for it and for every entry already in S1 and S2. A table entry
also needs a free fill register and a free miss slot for itself and for
every table entry in S1 and S2, because any of them may allocate or park.
``entry_ready_o`` is the ready of a register slice in front of S0, so it is
low only while that slice holds two entries.

A miss in S2 has one of four outcomes, decided against the fill registers
as they stand in that cycle:

- no register holds the index: allocate the lowest idle register, queue its
  read and park the entry on it;
- the register is pending and returns nothing this cycle: park the entry on
  it (a merge);
- the register holds data, or its data returns in this cycle: the entry
  takes the data and leaves through the lookup FIFO (the bypass);
- the register failed, or its error returns in this cycle: the entry is
  dropped and its row is reported.

Because the decision reads the live register state, an allocation or a join
is seen by the next lookup in the next cycle and no forwarding between
lookups is needed.

Fill registers
--------------

Each register holds the index, the element (256 bits), byte lane bit
``ARADDR[5]``, the lowest waiting row, its waiter count and a write-pending
bit. Its states are:

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - ``FillIdle``
     - free
   * - ``FillPending``
     - read queued or outstanding, waiters joining
   * - ``FillReady``
     - data held, waiters draining, line write pending until done
   * - ``FillFailed``
     - error returned, waiters dropped

The read is ``ARID = 16 + register``, ``ARADDR = table_base + 32 * index``,
``ARLEN`` 0, ``ARSIZE`` 5, ``ARBURST`` INCR, ``ARCACHE`` and ``ARPROT`` 0.
Reads wait in a 16-entry queue and leave through a register slice. The R
beat is registered first, with its 256-bit lane chosen by the lane bit, and
in the following cycle the register moves to ``FillReady`` or
``FillFailed``. ``r_ready`` is tied high because the landing space of every
read is its own register. OKAY and EXOKAY are success.

A register returns to ``FillIdle`` only when all of these hold:

- its line is written (``FillReady``), or it failed;
- no parked entry waits on it;
- the drain stage is not reading its data;
- no table lookup in S1 or S2 carries its index.

The last rule covers a lookup that read the cache before the line was
written. It still finds the register in S2 and takes the data from it.

Cache writes
------------

The RAMs are single-port, so a line write and a lookup read cannot share a
cycle. The lowest ready register with a pending write writes its line in any
cycle in which S0 starts no table lookup. After 7 cycles blocked by lookups,
S0 holds table entries back for one cycle to let the write through. While
the write waits, the register serves matching lookups through the bypass.

Miss buffer
-----------

Parked entries keep row, matrix and column (66 bits) in a 64 x 66
``ksv_ram_1r1w``. Slot valid bits and the fill register of each slot are
flops. The number of free slots is kept in a counter, which an error return
raises by the failing register's waiter count. A slot is ready when its register is in ``FillReady``. A round-robin
arbiter picks one ready slot per cycle, reads its payload and decrements the
register's waiter count. The element is read from the register in the next
cycle and the entry enters a 4-entry drain FIFO. An error return clears
every slot of its register at once.

The output takes the drain FIFO ahead of the lookup FIFO, so parked entries
leave before new ones, and goes through a register slice to
``centry_o``. Backpressure fills the slice and both FIFOs and then stops S0
and the drain.

Errors and kill
---------------

.. list-table::
   :header-rows: 1

   * - event
     - code
     - reported row
   * - table index at or above ``table_len``
     - ``StatusTableRange``
     - the entry's row
   * - SLVERR or DECERR on a fill
     - ``StatusTableSlverr``, ``StatusTableDecerr``
     - the lowest row among the waiters and a lookup meeting the return
   * - lookup on a failed register
     - the register's code
     - the entry's row

The whole 31-bit index is compared with ``table_len``. A failed line is not
written. The failing entries are dropped. When a range error and a fill
error fall into the same cycle, only the lower row is reported, because
``ksv_regs`` keeps only the lowest. A report reaches ``err_o`` two or three
cycles after detection.

Entries for rows at or above ``kill_row_i`` are dropped in S2 and at the
output head. S0 only keeps them from reporting range errors, so that the row
compare stays off its accept path. A kill never frees a fill register. Its read returns and is
handled as usual, and a parked entry from a row below ``kill_row_i`` is
served even when a killed row opened the register.

``idle_o`` is high when no entry is held anywhere in the unit, every fill
register is idle, no read is queued and no error is waiting to be reported.

Events
------

``perf_coef_lookup_o`` pulses once for every table lookup with a valid
index that reaches S2, killed rows included. ``perf_coef_miss_o``
pulses with it when the lookup did not hit the cache, which includes
merges and the bypass.

Assertions
----------

- Handshakes: input, output, AR and the drain FIFO hold their payload while
  stalled.
- Fill IDs: no ARID is issued twice while in flight, every R beat matches
  an outstanding read of a pending register, and ``last`` is set.
- Fill registers: a pending register has a waiter, a register is freed only
  under the four rules above, and its waiter count equals the number of
  miss slots that name it.
- Resources: every park finds a free slot, every allocation an idle register
  and a queue entry, the free-slot counter equals the number of invalid
  slots, and no push meets a full FIFO.
- Cache: at most one way hits, a RAM never sees a read and a write in one
  cycle, and a forced write always goes through.
- Output: every entry passed to the output slice is below ``kill_row_i``,
  and ``idle_o`` is high at ``job_start_i``.

Verification
------------

The unit testbench is in ``dv/unit/ksv_coef``. An AXI responder returns
fills after 50 to 300 cycles in random order, with EXOKAY on some beats and
SLVERR or DECERR on chosen indices. The scoreboard gives every entry a
unique column and checks each output against the table image, which is a
hash of the job seed and the index, so a wrong lane, index or job shows as
a wrong value. At the end every entry below the final ``kill_row`` that is
not an error entry must have left exactly once, and no error entry may
leave. Reports must name a row and code of an error entry, and the lowest
report must be the lowest error row. Each table index of a job must miss
and be read at least once, and without a kill there is one lookup event per
valid table entry.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``coef_smoke``
     - mixed small and table coefficients
   * - ``coef_random_mix``
     - random valid, ready and ARREADY, rows out of order
   * - ``coef_target_25``, ``coef_target_100``
     - 512 values at random indices of a 2^20-entry table
   * - ``coef_stride_1024``
     - 512 values at a stride of 1,024
   * - ``coef_set_thrash``
     - 24 values folding onto two sets, short latency
   * - ``coef_replacement``
     - one lookup at a time, hit or miss against a reference pseudo-LRU cache
   * - ``coef_table_range``
     - indices at and past the table end, all 31 bits set, 2^20, a full
       2^20-entry table and an empty one
   * - ``coef_fill_errors``
     - SLVERR and DECERR shared by rows out of order, a lower row and a range
       error in each cycle around a failing return, random poisoned indices
   * - ``coef_fill_race``
     - a second and third entry in each cycle from 10 before to 14 after the
       return; each index must be read once and hit afterwards
   * - ``coef_pass_miss``
     - 400 small and hitting entries pass one held miss without a stall
   * - ``coef_drain_first``
     - 30 waiters leave back to back, ahead of a stream of hits
   * - ``coef_full_stall``
     - all fill registers, then all miss slots taken, input stalls
   * - ``coef_backpressure``
     - slow output, then the output held for 2,000 cycles
   * - ``coef_kill_drain``
     - kill with at least 8 fills outstanding, a waiter below the kill on a
       register opened above it
   * - ``coef_errors_kill``
     - random errors with ``kill_row`` following the reports
   * - ``coef_second_job``
     - second job with another base and image on the same indices
   * - ``coef_reset_traffic``
     - reset in the middle of traffic, then a clean job

The main job's table base sits just below a 2^25 boundary, so the split
address addition carries. Results of ``coef_target_25``, ``coef_target_100``
and ``coef_stride_1024`` of ``make test``, with the input always valid and
the output always ready, from the time when the runner gave every test
simulator seed 1:

.. list-table::
   :header-rows: 1

   * - workload
     - miss rate after warm-up
     - entries per cycle
   * - 512 values, 25% table
     - 3.0%
     - 0.993
   * - 512 values, 100% table
     - 2.2%
     - 0.979
   * - stride of 1,024, 100% table
     - 0.0%
     - 1.000

The stride case folds the 512 values onto 256 sets with two values each, so
after warm-up every lookup hits.

Limits
------

- Every fill costs one lookup cycle when table entries arrive back to back,
  because the cache RAMs are single-port.
- ``make synth UNIT=ksv_coef BUILD=full``, with the data RAMs on
  fakeram7_256x256 macros, meets the clock with +922.6 ps and needed no RTL
  change (``doc/synthesis.rst``). That run predates the sets being sized
  from the configuration. An earlier standalone estimate outside the make
  targets, with the RAMs in flops, had shown about -190 ps. The unit has not
  been laid out.
