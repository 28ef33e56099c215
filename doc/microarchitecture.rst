Microarchitecture
=================

These notes give the contracts between the units inside ``ksv_top``. What is
seen at the block's ports and registers is in ``interface.rst``. Every type
named here is in ``rtl/ksv_pkg.sv``, and ``rtl/ksv_top.sv`` shows how the
units are connected.

Units and data flow
-------------------

.. code-block:: text

    APB4 --> ksv_regs -- job, job_start, kill_row, abort --> every unit
                 ^ err, idle, head, check, perf events
    port 0 <--> ksv_axi_rd_mux <--> ksv_struct (IDs 0-15)
                               <--> ksv_coef   (IDs 16-31)
    ksv_struct -- entry --> ksv_coef -- centry --> ksv_gather <--> port 1
    ksv_struct -- row_open, count --> ksv_acc
    ksv_gather --> ksv_small --> ksv_acc
    ksv_gather --> ksv_mont  --> ksv_acc
    ksv_acc -- rows in order --> ksv_out (checker) --> Az, Bz, Cz streams

Job control
-----------

``ksv_regs`` owns job sequencing. The other units see it through four signals.

.. list-table::
   :header-rows: 1

   * - signal
     - rule
   * - ``job``
     - Descriptor and modulus context of the running job. It takes the new
       job in the Setup cycle of ``ksv_regs``, one cycle before
       ``job_start``, and holds it until the Setup cycle of the next job.
   * - ``job_start``
     - One-cycle pulse. Every unit is idle when it is asserted and clears its
       per-job state on it (cache valid bits, pointers, counters). Work for
       the new job may start in the next cycle.
   * - ``kill_row``
     - Equal to ``num_rows`` at the start of a job, so nothing is killed. It
       only ever decreases within a job and follows an error report by at
       most two cycles. Every unit drops work for rows at or above it.
   * - ``abort``
     - One-cycle pulse to ``ksv_acc`` while a job runs.

Each unit that detects errors has an ``err`` output of type ``ksv_err_t``.
A report is a one-cycle pulse carrying the row and the status code. A unit
may report any number of errors, and ``ksv_regs`` keeps the lowest row with
its code. A later report replaces the recorded one only when its row is
strictly lower. A unit keeps ``idle`` low until every error it has found has
been reported.

.. list-table::
   :header-rows: 1

   * - unit
     - codes it reports
   * - ``ksv_struct``
     - ``StatusPointerOrder``, ``StatusStructSlverr``, ``StatusStructDecerr``
   * - ``ksv_coef``
     - ``StatusTableRange``, ``StatusTableSlverr``, ``StatusTableDecerr``
   * - ``ksv_gather``
     - ``StatusColumnRange``, ``StatusWitnessSlverr``, ``StatusWitnessDecerr``
   * - ``ksv_acc``
     - ``StatusAbort``

A unit is idle when it holds no work of the job: no read outstanding on its
port, no entry or tag in use, no product or row in its pipeline and every
credit returned. ``ksv_regs`` ends the job when ``head`` from ``ksv_acc`` has
reached ``min(kill_row, num_rows)`` and every unit has been idle for two
consecutive cycles.

Structure to accumulator
------------------------

- ``row_open`` (valid/ready) opens rows 0, 1, 2 and so on in order, each in
  ring slot ``row mod NumOpenRows``. Its ``empty`` bits mark the matrices
  with no entry in the row, which are closed at once. ``ksv_acc`` drops
  ready while the ring is full, except for an open at or above
  ``kill_row``, which it takes and drops. A kill at the head row would
  otherwise leave such an open waiting for a slot that never frees. The open of row r is accepted in an earlier
  cycle than the first count of row r.
- ``count`` (valid only) is sent in the cycle an entry is taken by
  ``ksv_coef``, one per entry. ``last`` marks the last entry of the row in
  that matrix. ``ksv_acc`` takes a count in every cycle.
- Entries leave ``ksv_struct`` row by row, and within a row A, then B, then
  C, in column order of the memory image. ``ksv_struct`` stops opening rows
  at ``kill_row``.

Coefficient decode
------------------

- ``entry`` (valid/ready) carries the raw coefficient word.
- ``centry`` (valid/ready) carries the decoded coefficient, in lookup
  order. A small coefficient is sign-extended to 256 bits with ``is_table``
  clear. A table coefficient that hit carries the whole table element with
  ``is_table`` set. A table coefficient that missed leaves at once with
  ``is_table`` and ``pending`` set, the number of its fill register in
  ``fill``, that allocation's generation in ``fill_gen`` and no value.
- ``fill_result`` (valid only, no backpressure) carries one result per
  allocation of a fill register: its number, generation, a failed flag and
  the element. The results of one register reach ``ksv_gather`` in
  allocation order.
- ``fill_release`` (two strobes, each with a number) returns one release per
  entry that left ``ksv_coef`` with ``pending`` set, when ``ksv_gather``
  dispatches or discards it, whether or not it ever took a tag.
- A fill register counts the entries that hold its number, from the lookup
  that gives it out until their release, or until ``ksv_coef`` drops them.
  It is freed only when its fill has returned, its count is zero, no lookup
  in flight holds its index and its result has been sent. Each allocation
  toggles its generation, so ``ksv_gather`` can tell the result of the
  allocation a tag waits on from that of the one before.
- A failed fill is never written into the coefficient cache. ``ksv_coef``
  reports the allocating entry's row and drops every entry of that
  allocation that is still inside the unit. An entry already offered on
  ``centry`` leaves pending, and ``ksv_gather`` discards it on the failed
  result.
- Entries for rows at or above ``kill_row`` may be dropped anywhere in
  ``ksv_coef`` or ``ksv_gather``.
- A table fill reads one element: ``ARADDR = table_base + 32 * index``,
  ``ARLEN = 0``, ``ARSIZE = 5``, ``ARID = 16 + fill register``. The element
  is on byte lanes ``32 * ARADDR[5]`` upwards of the returned beat.

Gather and multipliers
----------------------

- A witness read without the cache is ``ARADDR = witness_base + 32 * column``
  with ``ARSIZE = 5``, ``ARLEN = 0`` and ``ARID = tag``. The element is on the
  half of the beat selected by ``column[0]``.
- ``ksv_gather`` starts each job with ``SmallIntakeDepth`` and
  ``MontIntakeDepth`` credits. It takes one on each dispatch to ``ksv_small``
  or ``ksv_mont`` and gets one back on each ``small_credit`` or
  ``mont_credit`` pulse from ``ksv_acc``, which pulses when it pops the
  product from its intake FIFO. Products are dropped there for killed rows
  and still return their credit.
- ``ksv_small`` takes one pair in any cycle. ``ksv_mont`` takes one pair at
  most every second cycle. Neither stalls, and both have a fixed latency
  (``ksv_small`` at most 24 cycles, ``ksv_mont`` at most 64). The metadata
  (row, matrix) comes out with the product.
- ``ksv_mont`` computes ``(a * b + addend) * 2^-256 mod p`` for ``a < p``
  and ``addend < p``, with any ``b`` below 2^256. The two operands are not
  interchangeable. ``ksv_gather`` passes the table element as ``a`` and the
  witness element as ``b``, with a zero addend.
- ``ksv_small`` computes ``s * w mod p`` for a signed 31-bit ``s`` and
  ``w < p``. A zero result is always 0, never p.

Accumulator to output
---------------------

- ``row`` carries one released row with its three sums, as a push with a
  room signal. ``ksv_out`` raises ``row_room`` from flops when it can take a
  row, and ``ksv_acc`` raises ``row_push`` only in a cycle with room, so every
  push is taken. ``ksv_acc`` may withdraw its offer in the next cycle, which
  it does on an abort.
  Rows leave strictly in order from 0. ``ksv_acc`` releases row r only when
  r is below both ``kill_row`` and ``num_rows``.
- ``head`` is the next row to be released. It is 0 after ``job_start``.
- On ``abort`` ``ksv_acc`` reports ``StatusAbort`` at ``head`` and releases
  nothing more in the job.
- ``ksv_out`` drops room unless all three stream buffers have room and, when
  the checker is enabled for the job, the checker can take the row.
- ``check`` holds the first failing row of the job once one is found, and is
  cleared at ``job_start``. ``ksv_out`` is idle when its buffers are empty and
  the checker holds no row.

Performance events
------------------

Each event is a one-cycle pulse, at most one per cycle.

.. list-table::
   :header-rows: 1

   * - event
     - source
     - counts
   * - ``perf_nonzero``
     - ``ksv_struct``
     - entries taken by ``ksv_coef``
   * - ``perf_wit_read``
     - ``ksv_gather``
     - AR handshakes on port 1
   * - ``perf_cache_lookup``
     - ``ksv_gather``
     - witness-cache lookups (entries that reach the cache)
   * - ``perf_cache_hit``
     - ``ksv_gather``
     - lookups that find a valid line
   * - ``perf_cache_merge``
     - ``ksv_gather``
     - lookups that link to a pending line
   * - ``perf_coef_lookup``
     - ``ksv_coef``
     - table-coefficient lookups
   * - ``perf_coef_miss``
     - ``ksv_coef``
     - lookups that find their element neither in the cache nor in a
       returned fill
   * - ``perf_out_stall``
     - ``ksv_out``
     - cycles in which a stream holds TVALID with TREADY low

Unit sizes
----------

Two fields of ``ksv_cfg_t`` size the structure fetch and the coefficient
cache. The unit checks its field when it is elaborated and stops on an
illegal value. A Verilator build with ``-Wno-fatal`` only warns at
elaboration, so the unit checks again at time 0 and stops there.

.. list-table::
   :header-rows: 1

   * - field
     - unit
     - what it sets
     - legal values
     - full and lite
   * - ``StructBursts``
     - ``ksv_struct``
     - landing slots, one per burst in flight (ARID 0 to
       ``StructBursts`` - 1)
     - 8, 16
     - 16
   * - ``CoefLines``
     - ``ksv_coef``
     - 4 ways of ``CoefLines`` / 4 sets
     - 4 x S for S a power of two from 2 to 4,096
     - 1,024

In ``ksv_struct`` the slot ID width, the depth of the landing RAMs (16
beats per slot) and the pointer stream cap follow the slot count. A pointer
stream holds at most (``StructBursts`` - 4) / 3 slots, rounded down, which
is 4 at 16 slots and 1 at 8. Beyond max(cap - 1, 1) slots it takes one only
while the opener has queue slack. The cap makes the three pointer streams
leave a slot for every entry stream plus one, because the opener admits a
row only while more slots are spare than the row needs, and without that
margin it could wait on slots that only its own pointer reads would free.
At 4 slots the pointer streams would get none, and above 16 the IDs would
run into those of ``ksv_coef``.

In ``ksv_coef`` the ways are fixed at 4 by the pseudo-LRU tree. With S sets
the set of table index ``t`` is the XOR of the bits of ``t`` folded onto
log2(S) bits (bit b lands on set bit b mod log2(S)), and the tag is ``t``
above the set bits. The tag and data RAMs and the valid and pseudo-LRU
flops are S deep. At 256 sets this is the fold and the 12-bit tag of
``ksv_coef.rst``.

The unit tests simulate 16 and 8 slots and 256, 64 and 32 sets (builds
``struct_layout``, ``ksv_coef_layout`` and ``ksv_coef_lines128``). The
reduced builds run the functional cases only, because the rate and hit-rate
limits of the other cases are set for the full sizes.

Common blocks
-------------

.. list-table::
   :header-rows: 1

   * - block
     - use
   * - ``ksv_fifo``
     - flop FIFO, valid/ready both sides, synchronous clear
   * - ``ksv_ram_1r1w``
     - one read and one write port, registered read, a read of the address
       written in the same cycle returns the old contents
   * - ``ksv_ram_1rw``
     - one port, registered read
   * - ``ksv_credit``
     - credit counter
   * - ``ksv_rr_arb``
     - round-robin arbiter
   * - ``ksv_reg_slice``
     - register slice on a valid/ready channel
   * - ``ksv_rst_sync``
     - reset synchronizer
