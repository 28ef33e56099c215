ksv_struct
==========

``ksv_struct`` reads the row pointers and entries of A, B and C over AXI4
read port 0 and hands them on row by row. For each row r it opens r in
``ksv_acc``, then emits the entries of r in A, then B, then C, one entry per
cycle across row, matrix and beat boundaries. Each matrix has a pointer
stream and an entry stream, so six sequential streams share 16 bursts in
flight and a landing buffer of 16 slots of 1 KiB. ``ksv_axi_rd_mux`` puts the
unit and the table fills of ``ksv_coef`` on one port.

The slot count is ``StructBursts`` of the configuration, 16 in the full and
lite builds, and these notes describe 16 slots. The rule for other counts is
in ``microarchitecture.rst``. The notes also describe the 512-bit beat of
port 0. The unit takes its beat width from the R data of its ``axi_rsp_t``
type, and a narrower beat is used only by the layout configuration (see
Narrow beats).

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``ksv_struct``
     - job state, row limit, warm-up, error order, drain and idle
   * - ``ksv_struct_pkg``
     - stream numbering, slot caps, queue depths, beat and descriptor types
   * - ``ksv_struct_fetch``
     - pointer and entry limits, slot policy, AR arbiter, AR register slice
   * - ``ksv_struct_stream``
     - burst shape of one stream (one instance per stream)
   * - ``ksv_struct_land``
     - slot reservation, R register, landing RAM, stream readers, beat FIFOs
   * - ``ksv_struct_open``
     - pointer walk, pointer checks, slot admission, open queue, ``row_open``
   * - ``ksv_struct_rowq``
     - RAM-backed row queue with a flop head, used for the open queue
       and the emitter queue (each twice ``NumOpenRows`` rows, 512 in both
       builds)
   * - ``ksv_struct_emit``
     - entry emitter, counts, entry errors, kill point, output register slice
   * - ``ksv_axi_rd_mux``
     - port 0 AR arbiter and R demultiplexer

Streams are numbered 0 to 2 for the pointers of A, B and C and 3 to 5 for
their entries.

Fetch
-----

Every stream keeps the address of its next needed byte and an exclusive end
address up to which data is justified. A stream has a burst to send while the
next needed byte lies below the end. The burst is shaped as follows:

- ARADDR is the next needed byte aligned down to 64 bytes. Only the first
  burst of a stream can start mid-beat, because the bases are 8-byte aligned.
- The burst ends at the end of the 1 KiB block or at the beat that holds the
  last justified byte, whichever comes first, and ARLEN is the number of
  beats minus one (at most 15).
- The next burst starts at the beat after the last one read, so no beat is
  read twice in a job.

The justified end of each stream is:

.. list-table::
   :header-rows: 1

   * - stream
     - first byte
     - justified end
   * - pointers of m
     - ``ptr_base``
     - ``ptr_base + 8 * (K + 1)``, or ``ptr_base`` when K = 0
   * - entries of m
     - ``entry_base + 8 * ptr[0]``
     - ``entry_base + 8 * P``, where P is ``ptr[r+1]`` of the last row that
       passed the opener's checks

Here K is ``min(kill_row, num_rows)``, registered. A job with K = 0 reads
nothing. Because P only moves when a checked row passes, a bad pointer never
causes an entry read.

We keep the next needed byte and the justified end as 68-bit positions,
the base plus 8 times the index, which cannot wrap. Streams compare
positions, and only ARADDR is taken modulo 2^64. An array that ends at 2^64
has its end above its start, and once its top block is read the stream's
next byte is 2^64, which is not below the end of any array there. No read
goes to address 0 unless an array runs across 2^64, and such an array
continues at address 0 in the following block.

Every burst uses ARSIZE 6 (64 bytes), ARBURST INCR, ARCACHE 0000 and ARPROT
000. ARID is the landing slot that the burst reserves (0 to 15), so IDs in
flight are unique. The AR channel leaves through a register slice, so AR is
held stable until ARREADY.

An entry stream sends a burst that stops short of its block end only in two
cases: it holds no slot and the opener has taken no row for 4 cycles, or the
opener is done and P will not move again. Otherwise it waits until P passes
the block end. Trimming at every new row would spend a 1 KiB slot on a few
entries and starve the stream.

Slots
-----

A slot is reserved when its burst wins arbitration and is freed when its last
beat is read out of the landing RAM. Each stream has a cap, so one long matrix
cannot take the buffer from the others:

- an entry stream takes at most 4 slots,
- a pointer stream takes at most 4, and its fourth only while both opener
  queues have more than 32 free places beyond their reserve (``slack_o``),
- any stream takes a slot only while one stays free for every other hungry
  stream, and, when the opener is held, for the streams it waits for.

A stream is hungry when it holds no slot but has data to fetch, that is, its
candidate is valid or its limit moved in the last 5 cycles (the candidate
pipeline lags a limit move by 4). The caps add up to more than 16, and the
reserve is what keeps the unit live: without it, pointer streams and one
entry stream could fill the buffer while the emitter waits on another entry
stream. A stream with nothing to fetch gets no reserve. Instead the opener
holds a checked row that gives entries to an entry stream with no slot and no
reserve, until more slots are spare than that row needs (see Opener). The
reserve therefore never exceeds the free slots, which an assertion checks.

The pointer rule keeps far-ahead pointers from holding slots that entry
streams need. Pointers are consumed only as fast as rows leave the emitter,
and once the queues are nearly full a fourth block of pointers only waits in
the buffer.

The six streams are served round-robin, one AR per cycle at most.

Slot budget
~~~~~~~~~~~

A stream that uses up one 1 KiB block in T cycles holds each slot from issue
until its last beat is read, which is about L + 10 + 7T/8 cycles at a memory
latency of L. The 10 cycles cover the candidate pipeline, the AR slice, the
port register and the R register, and the last beat leaves the landing RAM two
beats before the block is used up. At one entry per cycle the stream therefore
needs k slots, where k * T >= L + 10 + 7T/8. A pointer block holds 128 rows
and an entry block 128 entries.

.. list-table::
   :header-rows: 1

   * - workload at one entry per cycle
     - busy streams and T
     - slots at 200 cycles
     - slots at 300 cycles
   * - one-entry rows in one matrix
     - 3 pointer and 1 entry stream, T = 128
     - 4 x 3 = 12
     - 4 x 4 = 16
   * - one-entry rows in two matrices
     - 3 pointer and 2 entry streams, T = 256
     - 5 x 2 = 10
     - 5 x 3 = 15
   * - one-entry rows in all three matrices
     - 6 streams, T = 384
     - 6 x 2 = 12
     - 6 x 2 = 12
   * - 4 entries per row in each matrix
     - 3 entry streams with T = 384, 3 pointer streams with T = 1536
     - 3 x 2 + 3 x 2 = 12
     - 3 x 2 + 3 x 2 = 12

The worst case is one-entry rows in a single matrix at 300 cycles, which
needs every slot. Before the reserve was limited to hungry streams, the two
idle entry streams kept two slots free, and a pointer stream took its fourth
slot only with three more to spare. The pointer streams then ran at three
slots, about 3 x 128 / (310 + 112) = 0.91 entries per cycle at best, and the
unit measured 0.87. Because an idle stream now takes no slot, the four busy
streams get four each.

Landing buffer
--------------

RREADY is tied high. Each R beat is registered, then written at
``{RID, beats received}`` into one ``ksv_ram_1r1w`` bank of 64 bits for each
word of the beat (eight banks of 256 x 64 bits) and one of 256 x 2 bits for
RRESP. Beats of different IDs may interleave in
any order. Each stream reads its slots in issue order into a 2-beat FIFO,
one read per cycle across the streams (round-robin), and only beats that have
landed are read. In drain the FIFOs drop every beat as it arrives.

Opener
------

The opener takes one pointer from each of the three pointer streams per
cycle. The first take is ``ptr[0]``, which starts the three entry streams and
sets the lane of their first entry. Every further take is ``ptr[r+1]`` for
row r. The differences ``ptr[r+1] - ptr[r]`` are computed in 32-bit halves
over two stages. A row that passes its checks moves P and is written into
two queues in the same cycle:

- the open queue, with its row number and empty bits, for every row,
- the emitter queue, with its three lengths, for a row with an entry.

The opener takes a row only while both queues have room for the rows still in
its pipeline. A row that passes its checks and has entries in a matrix whose
entry stream holds no slot and no reserve is admitted only while the free
slots beyond the reserve exceed the number of such matrices in the row.
Otherwise the row waits in the last stage and the whole pipeline holds. The
other streams then leave the awaited slots free, so the wait ends when the
next slot is freed. The wait cannot deadlock, because the pointer streams hold
at most 12 slots and every entry slot holds data of rows already in the queue,
which the emitter drains. Because P moves when a row is checked rather than
when it is opened, entry reads run up to 512 rows ahead of the emitter, also
while the accumulator ring is full and the rows wait in the open queue. Both
queues follow ``NumOpenRows`` and hold twice as many rows as the ring, so a
lookahead of one ring beyond the opens is kept at any ring size. With an open
queue of one ring, the first rows of each block opened about 43 cycles before
their entries arrived, and one-entry rows in A ran at 0.813 instead of 0.912.

The emitter queue sets how far P runs ahead when every row is short. An entry
burst goes out only once P passes its block end, and its data arrives one
latency later, so the queue must hold the latency plus one block of rows. With
one entry per row in a single matrix that is about 128 + 300 + 25 rows at 300
cycles, and the queue was seen to hold up to 447 rows. That leaves the 36
free places that keep ``slack_o`` high, so the pointer streams keep their
fourth slot. The queue is a ``ksv_ram_1r1w`` of 512 x 227 bits, and the open
queue one of 256 x 35 bits.

The open queue has the same depth for the case in which the ring of
``ksv_acc`` is full. Rows then wait in the open queue, and P can lead the
next open only by the rows it holds. With 256 rows and one-entry rows in a
single matrix at about 0.85 rows per cycle, the entry burst of a block left
only about 150 cycles before the block's first row opened, so the first rows
of a block held their ring slots until their beat landed and the emitter
waited on beats. With 512 rows the burst leaves more than one latency ahead
of the opens. A probe on the row events in a one-off run of
``top_full_rate_one_a_200``, which was not kept, saw a row's entry leave 43
cycles after its open on average (up to 90) with 256 rows, and always 3
cycles after it with 512. The queue is a ``ksv_ram_1r1w`` of 512 x 35 bits.

The head of the open queue is offered on ``row_open``. Once offered, a row
stays offered until it is accepted, even if ``kill_row`` falls below it. A row
that has not yet been offered is dropped when it is at or above K. Rows with
no entries cost an open and nothing else, and rows open at up to one per
cycle.

Emitter
-------

The emitter takes row descriptors from the emitter queue, but only for rows
whose open has been accepted, so every entry follows its open. It keeps a
lane pointer for each entry stream, so a row or a matrix can end anywhere in a beat. It emits
the current entry when its beat is at the head of the stream's FIFO, pops the
beat after lane 7 and moves on to the next non-empty matrix of the row or to
the next row in the same cycle. The remaining length of the current matrix is
a 64-bit count that is decremented in 32-bit halves.

Entries pass through a register slice. ``count_valid`` and ``perf_nonzero``
are the slice's output handshake, and ``count.last`` marks the last entry of
the row in that matrix.

Errors
------

.. list-table::
   :header-rows: 1

   * - case
     - reported row
     - code
   * - RRESP SLVERR or DECERR on a pointer beat
     - r when ``ptr[r+1]`` is the first pointer taken from the beat, 0 when
       it is ``ptr[0]``
     - ``StatusStructSlverr`` or ``StatusStructDecerr``
   * - ``ptr[r+1] < ptr[r]``
     - r
     - ``StatusPointerOrder``
   * - RRESP SLVERR or DECERR on an entry beat
     - row of the first entry that needs the beat
     - ``StatusStructSlverr`` or ``StatusStructDecerr``

RRESP 10 is SLVERR and 11 is DECERR. EXOKAY is taken as OKAY. Within one row
a pointer beat error is reported ahead of an order error, and matrix A ahead
of B ahead of C.

A pointer error stops the opener, so the row is never opened. It is reported
only after every row below it has left the emitter. An entry error stops the
emitter before the failing entry, so that entry and everything after it are
never emitted. Reports therefore leave the unit in row order, and a pointer
error found ahead of an entry error in a lower row is still reported after it.

Kill, drain and idle
--------------------

When K falls, the opener stops taking rows at K and the emitter stops at the
first row at or above K. Up to two entries already in the output slice still
leave, and one offered open may still be accepted.

The emitter registers its kill point, which is reached once its active or head
row is at or above K or it has halted on an entry error. Rows reach the queue
in order and a killed row is never emitted, so from then on no entry is needed
and no entry stream sends a burst. A burst granted in the cycle before still
leaves. Every error row is at or below every row still to be emitted, so a
kill from another unit or an abort arrives at or below the emitter's row and
no entry burst is granted later than two cycles after K falls. A pointer error
stops P at the failing row, so no entry past it is justified. Only a
``kill_row`` above the emitter's row, which no unit of the block reports, lets
entry bursts go on up to P until the emitter reaches it.

The unit drains once the opener and the emitter are done and no error is
waiting. In drain it sends no AR, drops queued rows and drops beats as they
land. ``idle_o`` rises when every slot is free (every burst has returned its
last beat), the AR slice is empty and no entry is held. It is high out of
reset and between jobs, and low from the cycle of ``job_start``. The first
AR of a job goes out 6 cycles after ``job_start`` at the earliest, once the
limit pipelines have settled.

Narrow beats
------------

The beat width B is the width of ``axi_rsp_i.r.data``, a power of two from
128 to 512 bits. Every part of the unit that holds or slices a beat follows
it, and a slot keeps its 16 beats, so the block that a burst may not cross
is 16 beats long. At B = 512 this is the unit described above.

.. list-table::
   :header-rows: 1

   * - item
     - 512 bits
     - B bits
   * - ARSIZE
     - 6 (64 bytes)
     - log2(B / 8)
   * - burst block and slot
     - 1 KiB
     - 2 x B bytes
   * - words (lanes) per beat
     - 8
     - B / 64
   * - landing banks of 64 bits
     - 8
     - B / 64
   * - rows of one pointer block, entries of one entry block
     - 128
     - B / 4

ARADDR is aligned to the beat, ARLEN is still at most 15 and ARID is still
the slot. An error response is reported for the lowest row that needs a word
of its beat, so a narrower beat covers fewer rows. The slot budget above is
counted in blocks, and a block holds 512 / B times fewer words, so at
B = 128 the unit keeps a quarter of the data in flight and runs well below
one entry per cycle (see Verification). No shipped build uses a narrow beat.

Port 0 mux
----------

``ksv_axi_rd_mux`` holds the AR request in a register. The register loads
when it is empty or its request is accepted, and a table fill (ID 16 to 31)
wins the load over a structure request (ID 0 to 15). A request already held
is never replaced. R beats with ID below 16 go to ``ksv_struct`` and the
others to ``ksv_coef``, and RREADY is the routed destination's ready.
Assertions check that AR stays stable while stalled and that every R beat has
a destination.

Timing
------

The 64-bit paths are split as follows:

- The block compare of the next needed byte against the justified end is
  split at bits 37 and 10, with the pieces compared in one stage and combined
  in the next.
- Limit additions and pointer differences are done in halves over two
  stages. The halves are 32 bits wide, except the high half of a limit,
  which has 36 bits for the 68-bit stream positions.
- The R channel is registered before the slot counters and the RAM, and AR
  and the entries leave through register slices.

The whole unit was synthesized with its RAMs on the platform's macros by
``make synth UNIT=ksv_struct BUILD=full``, with the 68-bit stream positions,
the 512-row open queue and the 256-row ring in the configuration, on the
RTL before the beat width followed the bus type. The figures are from the post-synthesis timing report at the slow corner with
the 2.5 ns clock, before placement. After the two RRESP paths the worst
endpoint is a limit addition (``job_i`` to ``u_fetch.p2_low_q``) at +938 ps,
and every endpoint beyond the five worst has at least +951 ps.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - worst setup slack
     - +858 ps (read pointer of the first stream reader to the read data
       of the RRESP RAM)
   * - worst hold slack, fast corner
     - +1.4 ps
   * - cells
     - 71,799, with 36 ``fakeregfile_128x64`` macros
   * - area
     - 20,072 um2

A rerun on the present RTL gave +870.0 ps, from the read pointer of reader
5 to the read data of the RRESP RAM, 71,892 cells, 20,081 um2 and +1.4 ps
of hold, with the limit addition (``job_i`` to ``u_fetch.e1_low_q``) next
at +910.3 ps (``doc/synthesis.rst``).

No path failed, so no timing change was made. The unit is the same in
both builds. ``make synth UNIT=ksv_struct BUILD=lite`` gave the same figures
before the positions were widened and was not run again. ``ksv_axi_rd_mux``
is outside the run.

Verification
------------

The unit testbench (``dv/unit/ksv_struct``) drives ``ksv_struct`` through
``ksv_axi_rd_mux`` with an AXI memory model and a table-fill generator on IDs
16 to 31. It builds random CSR matrices with empty rows, empty matrices, long
rows, nonzero ``ptr[0]`` (up to just below and above 2^32) and unaligned bases
placed so that the arrays cross 4 GiB boundaries. Some jobs move one array to
the top of the address space or across 2^64. The memory model returns
bursts after 50 to 300 cycles, in random order across IDs and interleaved.
The sinks apply random backpressure on ``entry_ready`` and
``row_open_ready``. An independent model computes the expected opens, entries,
counts and errors from the memory image. The memory model checks every AR:
its shape, its 1 KiB block, ID reuse, that every beat lies inside the needed
data of one stream and is read once, and that every entry beat is justified
by a pointer already returned without error.

.. list-table::
   :header-rows: 1

   * - test
     - contents
   * - ``struct_smoke``
     - two small jobs
   * - ``struct_edges``
     - no rows, all rows empty, one sparse matrix, long rows, one row
   * - ``struct_random``, ``struct_heavy``
     - random jobs, light and heavy backpressure
   * - ``struct_ptr_order``
     - a decreasing pointer in row 0 and random rows
   * - ``struct_ptr_err``
     - SLVERR or DECERR on a pointer beat, including ``ptr[0]`` and ``ptr[N]``
   * - ``struct_entry_err``
     - SLVERR or DECERR on an entry beat, four of them on the last beat of a
       burst in mid-row
   * - ``struct_kill``
     - ``kill_row`` dropped in mid-job, then drain and clean jobs
   * - ``struct_stall``
     - ``row_open_ready`` high 15% and ``entry_ready`` 25% of the time, with
       and without a kill
   * - ``struct_reset``
     - reset in mid-job, then clean jobs
   * - ``struct_rate``, ``struct_rate_300``
     - rates with always-ready sinks, at 200 and at 300 cycles
   * - ``struct_ring_rate``
     - rates with a model of the 256-row ring that releases a row 280 cycles
       after its last entry
   * - ``struct_rate_short``
     - one entry per row in A only, B and C empty
   * - ``struct_rate_one_a_200``, ``struct_rate_one_a_300``
     - 65,536 one-entry rows in A only, at 200 and at 300 cycles
   * - ``struct_rate_one_abc_200``, ``struct_rate_one_abc_300``
     - 65,536 rows of one entry in each matrix, at 200 and at 300 cycles
   * - ``struct_ring_one_a``
     - 16,384 one-entry rows in A only at 200 cycles, under a ring model
       that releases a row 280 cycles after its last entry
   * - ``struct_ring_one_a_lag200``
     - the same rows under a ring model that releases a row 200 cycles
       (one latency) after its last entry
   * - ``struct_kill_fetch``
     - kills at or below the row being emitted in jobs of short rows, and
       a check that no entry read after the kill point serves only rows at
       or above K
   * - ``struct_top_end``
     - the pointers or the entries of one matrix ending at 2^64 and 32, 64
       and 1,024 bytes below it, including 41 pointers from
       0xFFFF_FFFF_FFFF_FEB8
   * - ``struct_wrap``
     - pointers and entries running across 2^64 to address 0, and entry
       indices running across 2^61, where 8 times the index passes 2^64

The build ``struct_layout`` (``TB_LAYOUT``) places the layout wrapper
``ksv_struct_pnr`` instead of the unit, at ``StructBursts`` 8,
``NumOpenRows`` 64 and a 128-bit beat, and checks at time 0 that the wrapper
binds the configuration and beat width that the testbench expects. The
memory model, the fill traffic and the read checks then work on 16-byte
beats and 256-byte blocks, and the reference model marks error beats at that
width. It runs the functional tests as ``struct_layout_smoke``, ``_edges``,
``_random``, ``_heavy``, ``_ptr_order``, ``_ptr_err``, ``_entry_err``,
``_kill``, ``_reset``, ``_stall``, ``_kill_fetch``, ``_top_end`` and
``_wrap``. Its job time-out is four times that of the full build, because
less data is in flight. The rate tests are not part of it. Run by hand on
that build at 200 cycles (the ``rate`` and ``rate_short`` modes), the unit
streamed 0.194 entries per cycle with 4 entries per row in each matrix,
0.264 with 4 per row in A only, 0.049 with one entry per row in A only and
0.069 opens per cycle with every row empty. Each pointer stream holds one
slot of 32 pointers there, which bounds the row rate. One block of rows per
latency and consumption time would allow about 0.13 opens per cycle, and
why the measured rate is half of that has not been examined.

The build ``struct_beat256`` (``TB_BEAT=256``) runs the unit itself at 16
slots with a 256-bit beat, in the tests ``struct_beat256_smoke``,
``_edges``, ``_random``, ``_ptr_err``, ``_entry_err``, ``_kill_fetch``,
``_top_end`` and ``_wrap``.

The rate tests use fixed latency and 4,096 rows, and measure between the
10th and the 90th percentile of the events. They fail below 0.95, except the
one-entry rows under the ring model, which fail below 0.75.

The ``struct_rate_one`` tests and ``struct_ring_one_a`` time the whole job,
from ``job_start`` to the last entry. Because the unit's rate is one entry per
cycle, a job of E entries may take E + S cycles, where S bounds the start-up
at latency L: S = 2L + 3 x 128 + 64. This covers the pointer read, up to two
blocks of rows before the first full entry block of every matrix is
justified, one more block while the pointer streams hold their first four
slots, the entry read and 64 cycles of pipeline. The tests fail below
E / (E + S) and print the rate beside that threshold. With 65,536 rows the
threshold is 0.984 to 0.996, so a steady loss of less than half a percent is
caught.
``struct_rate_short`` also prints the cycles in which the emitter had no
entry to send, split by cause: no queued row, a row waiting on its beat with
the emitter queue full, and a row waiting on its beat with room in the queue.

.. list-table::
   :header-rows: 1

   * - workload
     - 200 cycles
     - 300 cycles
   * - 4 entries per row in each matrix
     - 1.000 entries per cycle
     - 1.000 entries per cycle
   * - every row empty
     - 1.000 opens per cycle
     - 1.000 opens per cycle
   * - 4 entries per row in A only
     - 1.000 entries per cycle
     - 1.000 entries per cycle
   * - 1 entry per row in each matrix, ring model
     - 1.000 entries per cycle
     - not run
   * - 4 entries per row in each matrix, ring model
     - 1.000 entries per cycle
     - not run
   * - 1 entry per row in A only
     - 1.000 entries per cycle
     - 1.000 entries per cycle (run by hand)
   * - 1 entry per row in A only, whole job (threshold)
     - 0.991 (0.987)
     - 0.988 (0.984)
   * - 1 entry per row in each matrix, whole job (threshold)
     - 0.997 (0.996)
     - 0.996 (0.995)
   * - 1 entry per row in A only, ring model of 280 cycles, whole job
     - 0.866 (0.951)
     - not run
   * - 1 entry per row in A only, ring model of one latency, whole job
     - 0.955 (0.951)
     - 0.800 (0.940) (run by hand)

The figures come from ``make test`` (the tests above), except the ones marked
as run by hand. These are ``struct_rate_short`` with ``+latency=300``, and
``struct_ring_one_a_lag200`` with ``+latency=300 +ring_lag=300``. The ring
model follows the 256 slots of both builds. Its ready is the registered
occupancy below 256, as in ``ksv_acc``. An earlier model counted an accepted
open twice in its ready and held only 255 rows. The two ring figures at 200 cycles
were read from ``python3 dv/run_tests.py -k struct_ring``.

Known limits:

- In the whole block a row is held about 280 cycles after its last entry
  at 200 cycles of latency (the witness read and the path to ``ksv_acc``).
  ``struct_ring_one_a`` models that hold. One-entry rows in a single matrix
  open one row per entry, and a row's entry leaves 3 cycles after its open
  (see Opener), so the 256-row ring then allows at most 256 / 283 = 0.905
  entries per cycle whatever the unit does. The test runs at 0.866 over the
  whole job and fails against its threshold of 0.951, which assumes one
  entry per cycle, so it stays a listed known issue. The block-level rate of
  these rows is measured by ``top_full_rate_one_a_200`` and
  ``top_lite_rate_one_a_200``.
- ``struct_ring_one_a_lag200`` holds a row one latency after its last
  entry, which leaves out the multiplier and accumulator path. The ring then
  takes one row per cycle while each row's entry leaves within about 56
  cycles of its open, and the unit passes at 0.955. The margin is about 70
  cycles of the 17,232 of the job. A copy of the unit with a 256-row open
  queue ran at 0.901 in this test and still passed ``struct_rate_one_a_200``
  at 0.991 (run by hand).
- The emitter queue leaves about 30 rows of margin over the lookahead that
  one-entry rows in one matrix need at 300 cycles. A latency much past 300
  would end the pointer streams' fourth slot and lower that rate.
- Rows of 2^32 entries or more are handled by the logic but not simulated.
