ksv_acc
=======

``ksv_acc`` adds the products of both multipliers into the rows of an
open-row ring and releases the finished rows in order. Row r lives in slot
r mod ``NumOpenRows`` from its open by ``ksv_struct`` until its release. Both
builds have 256 slots, as many as the gather tags. Each
(slot, matrix) holds a pending count, a closed flag and ``Lanes`` partial
sums with valid and busy bits. It takes one product per cycle in total from
the two intakes and releases one row per cycle.

The unit is split into five files:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``ksv_acc``
     - intakes, intake arbiter, product slice and kill filter, output buffer,
       idle
   * - ``ksv_acc_intake``
     - RAM-backed FIFO of one multiplier path
   * - ``ksv_acc_rows``
     - ring pointers, pending counts, closed flags, completion, release
       request, abort report
   * - ``ksv_acc_lanes``
     - lane valid and busy bits, lane choice for products, merge selection,
       release lanes
   * - ``ksv_acc_loop``
     - partial-sum banks, operand stage, ``ksv_modadd``, write-back, release
       read

Normal operation
----------------

Products land in two intake FIFOs of ``SmallIntakeDepth`` (32) and
``MontIntakeDepth`` (48) entries. They hold the row, the matrix and the value
(290 bits at full width), so both sit behind ``ksv_ram_1r1w``. The RAM output
register is the head of each FIFO and is refilled in the cycle it is popped.
A round-robin arbiter pops one of the two heads per cycle into a register
slice, and the pop pulses ``small_credit_o`` or ``mont_credit_o``. Gather's
credits keep both FIFOs from overflowing, and an assertion checks it.

A product leaving the slice decrements the pending count of its
(slot, matrix) and picks a lane that is not in the adder loop:

- a valid lane, which is read, added and written back (an add),
- otherwise an empty lane, which takes the value at once (a direct write).

Preferring adds keeps the number of lanes in use, and therefore the merges
left at the end of a row, small. Both kinds of lane are searched from lane
slot mod ``Lanes``, which spreads single-lane rows over the banks.

The adder loop has four stages, so ``Lanes`` must be at least 4 (the full
build has 4):

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
   * - 0
     - lane choice, bank read issued, lane marked busy
   * - 1
     - bank data and the product (or a second lane) enter ``ksv_modadd``
   * - 2
     - second adder stage
   * - 3
     - sum written back, busy cleared at the end of the cycle
   * - 4
     - lane free again

Each operation in the loop holds one lane and at most three operations are
in the loop, so a (slot, matrix) always has a free lane and takes a product
in every cycle. A cycle whose product does not add gives its adder
slot to a merge of two valid lanes of one (slot, matrix). The merge writes
the sum back into its first lane and empties the second as soon as it has
been read. The merge candidate is chosen one cycle ahead from a find-first
over all open slots, starting at the head, and checked again against the
current lane bits when it issues. The search is a flat 256-bit find-first
from registered lane bits into the candidate register, so it has the whole
cycle to itself.

The lane table holds a valid and a busy bit per lane in flops, one table of
``NumOpenRows`` x ``Lanes`` bits per matrix and per kind. The slots of the
product, the merge candidate, the write-back, the open and the head are each
decoded once, and the decoders serve the reads and the updates of all six
tables:

- A read is an AND-OR of a decoded slot with a table. No read builds a
  multiplexer tree of its own.
- Every update is reduced to a lane mask per matrix, and a slot applies the
  masks of the operations whose decoder selects it. A product add and a
  merge never issue together, so the operation entering the loop sets its
  busy lane through one decoder.
- A busy lane is always valid, because only a valid lane enters the loop and
  a merge empties only a lane that is not busy. A product therefore takes a
  direct write into a lane that is not valid without reading the busy bits,
  and an assertion checks the rule.

Note that the candidate chosen in the cycle of a merge still sees that
merge's (slot, matrix) as ready, so it is dropped at the recheck. With many
slots waiting, merges therefore issue every other cycle. With one product
per cycle the merges keep up, because every lane that needs a merge was
opened by a direct write, which leaves the adder spare.

Pending counts are 12-bit signed flops, one array of ``NumOpenRows`` per
matrix, because
a slot can see a count, a product and an open in the same cycle. The count is
bounded by the entries in flight between ``ksv_struct`` and the intake, not
by the row length. Assertions check that it never goes below zero and never
reaches its maximum.

A slot is complete when it is open, all three matrices are closed with a
zero pending count, each matrix has at most one valid lane and no lane is
busy. Completion is registered per slot. The head leaves the ring when its slot
is complete, the head row is below both ``num_rows`` and ``kill_row``, no
abort has been seen and the output buffer has room. The release reads the
one valid lane of each matrix (or gives zero for a matrix with none) and the
row enters a 4-entry output buffer the next cycle, so ``row_o`` comes from
flops. Row r can leave the ring two cycles after its last product issued at
the earliest.

The row counts as released only when ``ksv_out`` takes it from the output
buffer, because that is where it enters the stream buffers. The pair to
``ksv_out`` is a push with a room signal, not a valid/ready handshake.
``row_push_o`` is the buffer's valid gated by ``row_room_i``, so a row is
pushed only in a cycle in which ``ksv_out`` takes it, and an assertion at
each end checks it. ``ksv_out`` computes room from flops, so the gating adds
no loop. A counter of taken rows gives the first unreleased row
of the job, which is what an abort reports.

Bank ports
----------

The partial sums are 12 banks of ``NumOpenRows`` x 256 bits, one
``ksv_ram_1r1w`` per (matrix, lane), addressed by slot. At 256 slots each
bank is two rows of four ``fakeregfile_128x64`` macros. The lane table keeps
every bank to one read and one write per cycle, and an assertion in each bank
checks it.

.. list-table::
   :header-rows: 1

   * - access
     - port
     - rule
   * - add operand, merge operands
     - read
     - one operation per cycle. A merge reads two lanes of one matrix, so two
       different banks
   * - release
     - read
     - one lane per matrix. It waits a cycle when a product add reads the same
       bank, and a merge never picks a bank that the release reads
   * - write-back
     - write
     - the operation issued three cycles earlier
   * - direct write
     - write
     - never picks the bank of this cycle's write-back. The product still
       finds a lane, because the write-back lane is busy whenever it belongs
       to the same (slot, matrix), and otherwise at most two lanes of that
       (slot, matrix) are busy

Kill, abort and job start
-------------------------

- A product for a row at or above ``kill_row`` is dropped when it leaves the
  slice. Its credit was returned at the pop, like every other product.
- Opening a slot clears its valid and busy bits, pending counts and closed
  flags, so slots left open by a killed job carry nothing into the next job.
  The bank contents are not cleared, because only valid lanes are ever read.
- Merges run only while the head is below the limit and no abort has been
  seen, and only on slots opened in this job. The open bits are cleared at
  ``job_start``.
- ``abort_i`` stops the ring and the output buffer in the same cycle. No
  row leaves the ring, no row is offered to ``ksv_out``, and the output
  buffer is cleared together with the row arriving from the banks. Up to
  four rows that had left the ring are dropped this way. ``err_o`` is raised
  for one cycle in the next cycle, with ``StatusAbort`` and the row equal to
  the number of rows ``ksv_out`` has taken. It is reported once per job.
  After it every product is dropped and nothing more is released.
- With every stream stalled, ``ksv_out`` holds rows 0 to 31 and the output
  buffer rows 32 to 35. An abort then reports row 32 and drops rows 32 to
  35. An abort after the last row was taken reports ``num_rows``, which
  ``ksv_regs`` ignores.
- ``job_start_i`` clears the head, the open count and the per-slot open and
  completion bits. It must come while ``idle_o`` is high, which an assertion
  checks.

``idle_o`` is high when both intakes, the slice, the adder loop and the
output buffer are empty and no open row is waiting for release below the
limit. Open slots of killed rows do not hold it low. Once the head reaches
the limit a flag holds the unit stopped until the next ``job_start_i``,
because the job registers already show the next job one cycle earlier.

Element width
-------------

``ElemWidth`` sets the width of every element that the unit holds or adds:
the intake RAMs, the product slice, the lane banks, ``ksv_modadd`` and the
output buffer. The unit reads only the low ``ElemWidth`` bits of
``small_value_i``, ``mont_value_i`` and the job's modulus, and drives the
upper bits of ``row_o.az``, ``bz`` and ``cz`` to zero. It issues no memory
reads, so the width changes no bus request. The full and lite builds have
256 bits.

Timing
------

``make synth UNIT=ksv_acc BUILD=full SYN_CORES=2`` at 256 slots, with the
lane table and pending counters below, reached ABC technology mapping after
10 minutes of Yosys and was still mapping after 90 minutes, 74 of them on
one core, when these notes were written. The 256-slot unit therefore has no
cell count, macro count or slack from the speed script yet. The flow's
area script (``ABC_AREA=1``) on the earlier RTL gave 259,233 cells, 108
macros and +891 ps, from ``kill_row_i`` to a lane bank, in 75 minutes.
On the present RTL the same target with the area script gave 219,624 cells,
108 macros and +931.9 ps, from ``kill_row_i`` to the read address of a lane
bank, in 39 minutes (``doc/synthesis.rst``).

At 128 slots the same run gave 126,963 cells, 60 macros and +679 ps, from
``job_i`` to the write data of a lane bank, and Yosys took 75 minutes. With
the lane table written as indexed arrays, the 256-slot run was still in ABC
technology mapping after more than two hours. We measured the two per-slot
modules alone with Yosys at 256 slots (``read_slang`` of the package and
the module, ``synth -flatten -noabc``, ``stat``):

.. list-table::
   :header-rows: 1

   * - module
     - indexed arrays
     - decoded slots
   * - ``ksv_acc_lanes``
     - 115,894 gates, 48,696 of them 2:1 multiplexers
     - 102,686 gates, 1,684 multiplexers
   * - ``ksv_acc_rows``
     - 97,589 gates, 10,793 multiplexers, 17,041 XOR
     - 66,869 gates, 10,793 multiplexers, 17,809 XOR

At 32 slots the indexed version had 6,142 multiplexers for 768 lane bits,
about eight a bit, which fits one multiplexer a bit for each of the five
updates and a multiplexer tree for each read. The per-slot
pending counters had an incrementer and a decrementer each, and now have one
toggle chain. ABC with
the flow's speed script (``abc_speed.script``, the slow-corner Liberty files
and a 2.5 ns target) on the first decoded version of ``ksv_acc_lanes``
alone (119,590 gates) did not finish within the 50 minutes that we gave it.
The machine was loaded, and ABC had about a fifth of a core over that time.

``ksv_modadd`` adds in 32-bit pieces, because its first stage also takes
the read data of a lane bank (218 ps after the clock) through the operand
select and the carry-save row. The first stage adds 32 bits, and the
second chains nine pieces at 256 bits (three at the 65 bits of the layout
configuration).

Layout
------

The layout configuration (``NumOpenRows`` 32, ``ElemWidth`` 65) and its
results are in ``doc/layout.rst``. ``syn/layout/ksv_acc.mk`` gives two
steps of the flow a hook of their own:

- The macro placer packs the lane bank tiles with only their halos between
  them, and clock tree synthesis places leaf buffers in those gaps. The
  nearest free site can then be beyond the legalizer's default window
  (DPL-0036), so ``syn/layout/ksv_acc_cts.tcl`` legalizes the clock tree
  step over the whole die.
- ``syn/layout/ksv_acc_grt.tcl`` sets a layer adjustment of 0.22 for global
  routing, where the platform sets 0.25. A route of an earlier
  configuration at 0.25 ended with overflow beside the left bank block
  (GRT-0116), and the router suggested 0.22. It also sets the setup margin
  of the repair after global routing to 100 ps, because at the flow's 0 ps
  the hold-buffered path from ``abort_i`` to a lane bank read address ended
  below zero after routing.

Verification
------------

The unit testbench (``dv/unit/ksv_acc``) models ``ksv_struct``, gather and
both multipliers. Counts follow the row opens and stop at a 256-entry tag
limit, entries wait a random gather latency, and dispatch follows the credits
with one product per cycle to ``ksv_small`` (15 cycles) and one per two
cycles to ``ksv_mont`` (40 cycles), in random order. Every released row is
checked against sums kept as wide integers and reduced modulo p only at the
release, together with the release order, the limit, and that every product
of the row was delivered. It also checks that ``idle_o`` stays low while a
delivered product has not been popped, and that no product of a killed row
or of an aborted job enters a lane, and that no row is offered while
``row_room_i`` is low or in the cycle of an abort. An open below
``kill_row`` must wait exactly when ``NumOpenRows`` rows are open. Tests run
on the 256-slot ring of both builds, on an 8-slot ring and on the 32-slot,
65-bit layout configuration, where ``acc_layout_random_moduli`` draws
64-bit moduli.

A second testbench (``tb_ksv_acc_lanes``) drives ``ksv_acc_lanes`` alone and
plays the adder loop itself, so it can hold a write-back back. It gives
every chosen (slot, matrix) two valid lanes with one of them busy, then lets
the busy lanes go one per cycle beside product adds that keep the adder
occupied. Every chosen slot then waits to merge at once. It checks every
lane choice and merge against its own copy of the lane bits, that no merge
issues while the adder is taken, that the search drains the slots in ring
order from the head, wrapped ones last, and that none is left.

The per-cycle model of the testbench runs in a process of its own, and the
scenario code hands it each cycle. Verilator inlines every task call, so
with the model called from each of its call sites the main initial block
became one C++ coroutine of about 120,000 lines, and the build took about
14 minutes. It is now about 20,000 lines, and the ``acc`` build of
``python3 dv/run_tests.py -k acc_`` took 102 s (83 s of CPU, coverage on)
on a loaded machine.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - ``acc_random_255``, ``acc_random_64``, ``acc_random_moduli``
     - random rows with 0 to 6 or up to 80 entries per matrix, products 0, 1,
       p-1 and p-2 mixed in, row backpressure, a zero-row job
   * - ``acc_stream_one_row``
     - one row taking a product every cycle, in one matrix and in all three.
       Gather holds its entries until the 256 tags are used, so the intakes
       run out of credits. Requires at least 0.98 products per cycle
   * - ``acc_merge``
     - bursts of one row inside the loop latency, requires merges
   * - ``acc_release_rate``
     - empty and one-entry rows, requires at least 0.95 rows per cycle
   * - ``acc_kill``
     - kill above and at a held row, then a job that reuses every slot
   * - ``acc_abort``
     - abort while rows flow with ``kill_row`` left alone, abort while the
       head waits, abort with the output blocked and complete rows queued,
       abort with a sink that holds 32 rows and a full output buffer
       (reports row 32), abort in the cycle the last row would be taken
       (reports N - 1), abort after the last row (reports N), abort in the
       first cycle of a job, then a clean job. The reported row must equal
       the rows the sink had taken, and no row may follow it
   * - ``acc_kill_then_new_modulus``
     - a killed 255-bit job followed by a 64-bit job over every slot
   * - ``acc_ring_full``
     - heavy row backpressure, requires ``NumOpenRows`` rows open
   * - ``acc_merge_ring``
     - three products per (row, matrix) back to back over three turns of the
       ring, oldest entry first. Requires a merge per row and merges in slots
       below the head slot
   * - ``acc_lanes_merge_search``
     - all 256 slots waiting to merge with the head at slot 200 and at slot
       0, half of them with the head in the middle, a few with a random head
   * - ``acc_reset_traffic``
     - reset in mid-job, then a clean job

Measured by ``acc_stream_one_row``, ``acc_release_rate`` and
``acc_lanes_merge_search`` of ``python3 dv/run_tests.py -k acc_`` on the
256-slot ring, each on the seed derived from its name:

.. list-table::
   :header-rows: 1

   * - case
     - result
   * - one row, 3,000 products in one matrix
     - 1.000 products per cycle
   * - one row, 1,000 products in each matrix
     - 1.000 products per cycle
   * - 3,000 empty rows
     - 1.000 rows per cycle
   * - 3,000 rows of one entry
     - 0.984 rows per cycle
   * - 256 slots waiting to merge
     - 256 merges in 511 cycles
