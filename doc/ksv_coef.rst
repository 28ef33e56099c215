ksv_coef
========

``ksv_coef`` decodes the coefficient word of every entry from ``ksv_struct``
and hands the entry to ``ksv_gather``. A small coefficient (bit 31 clear)
leaves sign-extended to the element width (256 bits in the full and lite
builds) with ``is_table`` clear. A table coefficient (bit 31 set) is looked
up in a 1,024-element coefficient cache.
A hit leaves with the whole table element. A miss leaves at once, in lookup
order, with ``pending`` set, no value (``coef`` is zero) and the number and
generation of the fill register that will deliver its element. The element
follows on ``fill_result_o`` when the fill returns, so the witness read of
the entry and its table fill are in flight together.

The unit takes one entry per cycle and emits one per cycle on hits, small
coefficients and misses that find a free fill register. Entries leave in
the order they arrived, less the ones dropped for a kill or a failed fill.
It is split into three modules and a package:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``ksv_coef``
     - decode and range check, input slice, lookup outcome, lookup FIFO and
       output slice, error and event registers, idle
   * - ``ksv_coef_lookup``
     - S0 accept, tag and data RAMs, valid and pseudo-LRU bits, the two
       lookup stages and the cache write port
   * - ``ksv_coef_fill``
     - 16 fill registers with their hold counts, merging, the read queue,
       the return stage, the fill result and the fill error report
   * - ``ksv_coef_pkg``
     - ways, legal sizes, set fold, pseudo-LRU functions and internal types

Fill interface
--------------

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``centry_o.pending``
     - out
     - table entry that missed, its value follows as a fill result
   * - ``centry_o.fill``, ``centry_o.fill_gen``
     - out
     - fill register number (0 to 15) and the generation of its allocation
   * - ``fill_result_o``, ``fill_result_valid_o``
     - out
     - one result per fill, {``fill``, ``gen``, ``failed``, ``value``}, with
       no backpressure. ``value`` is not valid when ``failed`` is set
   * - ``fill_release_i[1:0]``, ``fill_release_id_i[1:0]``
     - in
     - up to two releases per cycle, one for every entry that left with a
       fill number, sent when ``ksv_gather`` dispatches or discards it

The fill result leaves two cycles after its R beat. It can reach
``ksv_gather`` before or after the entries that carry its number, because a
pending entry can wait in the lookup FIFO or the output slice.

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
way the bits name. Lines are written only with complete data, so replacing
any way loses nothing, because the entries that hit the old line already
carry its value.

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
     - Tag compare and way select. Pseudo-LRU update on a hit, once per
       entry. The low 20 bits of the fill address are added.
   * - S2
     - Outcome. A hit or small entry is pushed to the lookup FIFO. A miss
       is matched against the fill registers in this cycle.

S0 accepts an entry only when the 4-entry lookup FIFO has room for it and
for every entry already in S1 and S2. ``entry_ready_o`` is the ready of a
register slice in front of S0, so it is low only while that slice holds two
entries.

A miss in S2 has one of four outcomes, decided against the fill registers
as they stand in that cycle:

- no register holds the index: allocate the lowest idle register, toggle
  its generation, queue its read, and push the entry as pending;
- the register is pending and returns nothing this cycle: push the entry as
  pending on it (a merge);
- the register holds data, or its data returns in this cycle: the entry
  takes the data and leaves as a hit (the bypass), which ``ksv_gather``
  treats like a cache hit;
- the register failed, or its error returns in this cycle: the entry is
  dropped and its row is reported.

A miss that finds no register for its index and no idle register holds S2,
S1 and S0 until a register is freed. This is the only stall of the lookup
stages. The RAMs keep their read data until the next read, and S0 starts no
read during the hold, so the held S1 entry keeps its tag compare. Because
the decision reads the live register state, an allocation or a merge is
seen by the next lookup in the next cycle and no forwarding between lookups
is needed.

Fill registers
--------------

Each register holds the index, the element (``ElemWidth`` bits), the lane of
the element in the beat (``ARADDR[5]`` at 256 bits), its generation bit, the
lowest row that took its number, its hold count and a write-pending bit.
Its states are:

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - ``FillIdle``
     - free
   * - ``FillPending``
     - read queued or outstanding
   * - ``FillReady``
     - data held and served through the bypass, line write pending until
       done
   * - ``FillFailed``
     - error returned, matching lookups are dropped

The read is ``ARID = 16 + register``, ``ARADDR = table_base + 32 * index``,
``ARLEN`` 0, ``ARSIZE`` 5, ``ARBURST`` INCR, ``ARCACHE`` and ``ARPROT`` 0.
These are the values at 256 bits, and a narrower build reads as in "Element
width" below. Reads wait in a 16-entry queue and leave through a register
slice. The R beat is registered first, with the element's lane chosen by
the lane bits, and in the following cycle the register moves to ``FillReady`` or
``FillFailed`` and the result is registered onto ``fill_result_o``.
``r_ready`` is tied high because the landing space of every read is its own
register. OKAY and EXOKAY are success.

The hold count covers every entry that was given the register's number,
from the S2 cycle that assigns it until the entry is released by
``ksv_gather`` or dropped in ``ksv_coef``. It goes up by one for each
pending entry pushed from S2, and down for each of the two releases and
for a pending entry dropped at the head of the lookup FIFO. It is 9 bits
wide, enough for ``NumTags`` plus 64 entries, which covers the lookup FIFO,
the output slice and the queues of ``ksv_gather`` ahead of its tags. An
assertion checks that it never wraps or passes that bound.

A register returns to ``FillIdle`` only when all of these hold:

- its fill has returned and its line is written (``FillReady``), or it
  failed;
- its hold count is zero;
- no table lookup in S1 or S2 carries its index.

The last rule covers a lookup that read the cache before the line was
written. It still finds the register in S2 and takes the data from it.
Because the count includes entries still inside the unit, a register is
never reallocated while an entry of its earlier allocation can reach
``ksv_gather``. A fill result therefore never overwrites the result that a
held entry still needs.

Element width
-------------

``Cfg.ElemWidth`` sets the width of every element that the unit holds: the
data RAMs, the fill registers, the returned element and the fill result,
the lookup stages, the lookup FIFO and the output slice. It is 256 in the
full and lite builds. A narrower build drives the bits of ``centry_o.coef``
and ``fill_result_o.value`` above ``ElemWidth`` to zero, and sign-extends a
small coefficient to ``ElemWidth`` bits. The width must be 32 to 256 bits,
because a small coefficient needs 31 bits and its sign.

The fill read follows from the width. An element takes E bytes, which is
``ElemWidth`` / 8 rounded up to a power of two, and element ``t`` is read
at ``table_base + E * t`` with ``ARSIZE`` log2(E), so ``table_base`` must be
E-byte aligned. The unit keeps the low ``ElemWidth`` bits of the E bytes.
The beat width B (in bytes) is that of the ``r.data`` field of the
``axi_rsp_t`` parameter. It must be a power of two of at least E bytes,
and the element's lane is ``ARADDR`` bits log2(B) - 1 down to log2(E).

.. list-table::
   :header-rows: 1

   * - ``ElemWidth``
     - E (``ARSIZE``)
     - lane in a 64-byte beat
   * - 129 to 256 (256 in the full and lite builds)
     - 32 (5)
     - ``ARADDR[5]``
   * - 65 to 128
     - 16 (4)
     - ``ARADDR[5:4]``
   * - 33 to 64
     - 8 (3)
     - ``ARADDR[5:3]``
   * - 32
     - 4 (2)
     - ``ARADDR[5:2]``

The unit stops at elaboration, and again at time 0, on a width or beat
outside these rules.

Cache writes
------------

The RAMs are single-port, so a line write and a lookup read cannot share a
cycle. The lowest ready register with a pending write writes its line in any
cycle in which S0 starts no table lookup. After 7 cycles blocked by lookups,
S0 holds table entries back for one cycle to let the write through. While
the write waits, the register serves matching lookups through the bypass.
A failed register never writes.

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
     - the lowest row that took the register's number, and a lookup
       meeting the return in S2
   * - lookup on a failed register
     - the register's code
     - the entry's row

Lookups run in row order, so the lowest row that took the number is the row
of the allocating entry. The register keeps the minimum anyway, so that the
report stays right when rows arrive out of order. The whole 31-bit index is
compared with ``table_len``. When a range error and a fill error fall into
the same cycle, only the lower row is reported, because ``ksv_regs`` keeps
only the lowest. A report reaches ``err_o`` two or three cycles after
detection.

A failed fill is never written into the cache, and its result is still sent
with ``failed`` set. A lookup that matches the failed register in S2 is
dropped there, and a pending entry of that register that reaches the head
of the lookup FIFO is dropped there and gives its count back. An entry
already in the output slice is not withdrawn, because ``centry_o`` must
hold while it is stalled. It leaves pending and ``ksv_gather`` discards it
with the failed result. Once the dropped entries have given their counts
back and ``ksv_gather`` has released the rest, the register is freed, so a
later lookup of the index misses and reads it again.

Entries for rows at or above ``kill_row_i`` are dropped in S2 and at the
head of the lookup FIFO, where a pending one gives its count back. S0 only
keeps them from reporting range errors, and the S2 stall ignores the kill,
so that the row compare stays off the accept path. A kill never frees a
fill register. Its read returns and is handled as usual, and an entry of a
row below ``kill_row_i`` that merged into a register opened by a killed row
still gets the result.

``idle_o`` is high when no entry is held anywhere in the unit, every fill
register is idle, no read is queued and no result or error is waiting.
Because an idle register has a zero count, ``idle_o`` also means that
``ksv_gather`` holds no entry with a fill number.

Events
------

``perf_coef_lookup_o`` pulses once for every table lookup with a valid
index that leaves S2, killed rows included. ``perf_coef_miss_o`` pulses
with it when the lookup neither hit the cache nor took the bypass, so an
allocation, a merge and a lookup on a failed register count as misses. A
held miss counts once. A lookup of a killed row that matches a register
with data counts as a hit, as it would below the kill, so ``bypass_o``
of ``ksv_coef_fill`` ignores the kill.

Assertions
----------

- Handshakes: input, output and AR hold their payload while stalled.
- Fill IDs: no ARID is issued twice while in flight, every R beat matches
  an outstanding read of a pending register, and ``last`` is set.
- Hold counts: a count never wraps or passes its bound, an idle register
  has a zero count, and a pending entry at the FIFO head names a busy
  register of its own generation with a nonzero count.
- Free rule: a register is freed only with a zero count, no lookup in S1 or
  S2 on its index, and its fill returned and its line written or its fill
  failed.
- Results: exactly one result per allocation, carrying the register's
  generation and sent before the register is freed.
- Order: the FIFO head is the oldest entry pushed from S2, and every entry
  on ``centry_o`` is the oldest one passed from the head.
- Cache: at most one way hits, a RAM never sees a read and a write in one
  cycle, a forced write always goes through, a failed register never
  writes, and a held S1 entry keeps its tag compare.
- Output: every entry passed to the output slice is below ``kill_row_i``,
  a pending entry carries no value, and ``idle_o`` is high at
  ``job_start_i``.

Verification
------------

The unit testbench is in ``dv/unit/ksv_coef``. An AXI responder returns
fills after 50 to 300 cycles in random order, with EXOKAY on some beats and
SLVERR or DECERR on chosen indices. The testbench takes the place of
``ksv_gather``. It keeps the fill results in a buffer indexed by number,
pairs every pending entry with the result of its own number and generation,
and releases it after 1 to 40 cycles, two in one cycle where two are due.
Some tests hold every release back or hold a few for 1,500 cycles. It fails
when a result arrives while an entry of the previous allocation of that
number is still held, when one allocation sends two results, and when
``idle_o`` is high while it holds an entry.

The scoreboard gives every entry a unique column and checks each value,
whether on the entry or from its fill, against the table image, which is a
hash of the job seed and the index, so a wrong lane, index or job shows as
a wrong value. An entry of a failing index may leave only pending and must
pair with a failed result. At the end every entry below the final
``kill_row`` that is not an error entry must have left exactly once and got
its value. Reports must name a row and code of an error entry, and the
lowest report must be the lowest error row. Each table index of a job must
miss and be read at least once, and without a kill there is one lookup
event per valid table entry.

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
   * - ``coef_dr13_slverr``, ``coef_dr13_decerr``
     - output held so that the allocating entry and a merge wait in the
       lookup FIFO while their fill fails: both dropped, the allocating row
       reported once, and a later lookup of the index misses and reads again
   * - ``coef_fill_race``
     - a second and third entry in each cycle from 10 before to 14 after the
       return, each index read once and hit afterwards
   * - ``coef_bypass_sweep``
     - one matching lookup in each cycle from 12 before to 12 after the
       return: pending before a single change point, a hit after it, with
       the bypass seen in the return cycle and from the register, and a
       miss event only for the allocation and a lookup that left pending
   * - ``coef_pass_miss``
     - 400 small and hitting entries pass one held miss without a stall
   * - ``coef_drain_first``
     - 30 merges on a held fill among 60 other entries leave at once in
       lookup order with one number and generation, and all take its result
   * - ``coef_full_stall``
     - 16 held misses take every register and the next miss stalls the
       input, and the registers stay busy with every release held after
       their fills return
   * - ``coef_reuse_late``
     - every register held by one entry, one released so that the waiting
       miss reuses its number with the other generation, the other 15
       released late, then random traffic with releases held 1,500 cycles
   * - ``coef_miss_rate``
     - 260 entries with 13 misses on free registers leave in 260 cycles
   * - ``coef_backpressure``
     - slow output, then the output held for 2,000 cycles
   * - ``coef_kill_drain``
     - kill with half the fill registers or more waiting on memory (8 of
       16), pending entries of killed rows in the lookup FIFO behind two
       small entries in the output slice, and a merge below the kill on a
       register opened above it
   * - ``coef_errors_kill``
     - random errors with ``kill_row`` following the reports
   * - ``coef_second_job``
     - second job with another base and image on the same indices
   * - ``coef_reset_traffic``
     - reset in the middle of traffic, then a clean job

The ``coef_lines128`` build runs five of these at 32 sets. The main job's
table base sits just below a 2^25 boundary, so the split address addition
carries, and it does so at every read size.

Two more builds run the functional cases at a narrower element. There the
memory model puts each element in a slot of its read size, and the bits of
the slot above ``ElemWidth`` keep the bits of the full 256-bit image, so an
entry or result that passes them on shows as a wrong value. The expected
value is the image cut to ``ElemWidth`` bits, or the small value
sign-extended to it, and the model checks ``ARSIZE`` and the alignment
against the read size that the width gives.

.. list-table::
   :header-rows: 1

   * - build
     - configuration
     - tests
   * - ``ksv_coef_layout``
     - the layout wrapper ``ksv_coef_pnr`` (``CoefLines`` 128, ``ElemWidth``
       32, 8 fill registers, 4-byte reads from sixteen lanes), whose
       configuration the testbench checks at time 0
     - ``coef_layout_smoke``, ``_random_mix``, ``_set_thrash``,
       ``_replacement``, ``_second_job``, ``_table_range``,
       ``_fill_errors``, ``_fill_race``, ``_bypass_sweep``,
       ``_dr13_slverr``, ``_dr13_decerr``, ``_kill_drain``, ``_full_stall``,
       ``_reset_traffic``, ``_backpressure``, ``_pass_miss``,
       ``_errors_kill``, ``_drain_first``, ``_reuse_late``
   * - ``ksv_coef_w64``
     - ``ElemWidth`` 64 at 256 sets, 8-byte reads from eight lanes
     - ``coef_w64_smoke``, ``_random_mix``, ``_table_range``,
       ``_fill_errors``, ``_second_job``

No test drives a beat narrower than 512 bits. A build of the unit with a
128-bit ``r.data`` field has been linted with Verilator and slang only.

Results
-------

We ran the tests of ``make test`` for this unit alone
(``python3 dv/run_tests.py -k coef_ -x top_``), each at its own seed, with
the input always valid and the output always ready in the measured part.
A lookup served by a fill register counts as a hit, as in ``COEF_MISSES``.

.. list-table::
   :header-rows: 1

   * - workload
     - test
     - miss rate after warm-up
     - entries per cycle
   * - 512 values, 25% table
     - ``coef_target_25``
     - 4.2%
     - 1.000
   * - 512 values, 100% table
     - ``coef_target_100``
     - 2.2%
     - 0.984
   * - stride of 1,024, 100% table
     - ``coef_stride_1024``
     - 0.0%
     - 1.000
   * - 13 misses on free registers in 260 entries
     - ``coef_miss_rate``
     - 5.0% of all entries
     - 1.000

The stride case folds the 512 values onto 256 sets with two values each, so
after warm-up every lookup hits. In these tests the testbench releases
entries after 1 to 40 cycles, far sooner than ``ksv_gather`` will at the
table-only target, so they do not show the register hold time of the full
block.

Limits
------

- Every fill costs one lookup cycle when table entries arrive back to back,
  because the cache RAMs are single-port.
- A register stays busy until ``ksv_gather`` has released every entry that
  carries its number, which at the table-only target is about 520 cycles.
  A miss that then finds all 16 busy stalls the input, and small entries
  behind it wait too.
- An entry in the output slice when its fill fails is not dropped in the
  unit. It relies on ``ksv_gather`` discarding it.
- ``make synth UNIT=ksv_coef BUILD=full``, with the data RAMs on
  fakeram7_256x256 macros, gives 141,882 cells on the present RTL and meets
  the clock with +922.6 ps at the slow corner and +33.1 ps of hold at the
  fast one. Before the coefficient miss event changed it gave 143,296 cells,
  +941.1 ps and +23.5 ps. Before
  the element width followed ``ElemWidth`` it gave 142,786 cells and
  +882.6 ps (``doc/synthesis.rst``) with the same flops, so the difference
  lies in how the same logic was mapped. A Yosys equivalence run
  (``equiv_make`` and ``equiv_simple -seq 2`` on ``ksv_coef_syn`` of the
  full build, read with ``SYNTHESIS`` defined and the macros as black
  boxes) proved all 39,732 matched signals of the two versions equal. It
  was run once by hand and is not part of any make target.
- The unit is laid out at its layout configuration (``CoefLines`` 128,
  ``ElemWidth`` 32, 8 fill registers, RAMs above 512 bits on macros) by
  ``make pnr UNIT=ksv_coef``, and its layout results are in
  ``doc/layout.rst``.
- The top-level testbench runs the unit at 256 bits only.
