Protocol models
===============

The gather tag and witness-cache protocol is checked by two Murphi models in
``model/``. ``make model`` installs rumur if needed, translates each model to
C, compiles it with ``cc -O2 -mcx16`` and runs it under a five-minute limit.
The target fails on any error, invariant violation or deadlock. It is not
part of CI.

Both models use the smallest size at which requests collide: two tags, so a
third entry must wait for a recycled tag, and columns that share a cache line
both as the two elements of one beat and as different line tags.

Message model
-------------

``gather_msg.m`` models the protocol as atomic steps, with no timing. The
steps are a lookup, a return, a dispatch of a hit, a dispatch of a tag, a tag
release, a kill from another unit and the drain at the end of the job. Any
enabled step can fire next, so entries arrive in any order, returns come back
in any order and dispatches happen in any order.

.. list-table::
   :header-rows: 1

   * - item
     - size
   * - tags
     - 2
   * - entries
     - 3, in rows 0, 1 and 2, arriving in any order
   * - columns
     - 0 to 5 with a witness length of 5, chosen freely for each entry
       (216 start states)
   * - cache lines
     - 2, so column 4 maps onto the line of columns 0 and 1 with another
       line tag and is read with 32 bytes, and column 5 is out of range
   * - returns
     - OKAY, or an error, on any return
   * - kill
     - lowered by the unit's own reports and at any time by other units

A return for a tag that expects none, a waiter that links to a tag that is
not a busy primary, a tag taken twice and an ARID reused while in flight are
errors where they happen. Invariants check that a busy tag is held by its
own entry, that no waiter names a free tag, that a primary's waiter count
equals its linked waiters, that a pending line names a busy primary whose
read is in flight, and that a valid line holds the memory image. Every
dispatched entry must carry the element of its own column. The drain step
fires only when every entry is dispatched or dropped and every tag is free.
It checks that every entry below the kill row was dispatched exactly once and
then restarts the job, so a state with work left and no way forward is
reported as a deadlock.

What it leaves out: timing, the two dispatch paths, credits and queue order.
Dispatch order is free, which covers any order the queues can produce.

Pipeline model
--------------

``gather_pipe.m`` models the lookup pipeline cycle by cycle, as the RTL
builds it. One rule is one clock edge. Its parameters are the environment in
that cycle: whether an entry is offered, which outstanding read returns and
whether with OKAY or an error, whether a credit is there, which eligible
dispatch source wins, and whether another unit kills row 1 and above.

The model has the input register, the lookup stage with its snapshot of line
state and its bypass register, the line-state flops, the line RAM and data
RAM with registered reads, the per-tag state with waiter counts, the ready,
merge and hit queues, the dispatch register and the release rule. It uses
only the stalls of the design: no free tag, and a full hit queue. A link is
counted in the first cycle the lookup holds the pending state.

.. list-table::
   :header-rows: 1

   * - item
     - size
   * - tags
     - 2
   * - entries
     - 3, each in row 0 or 1, columns chosen freely (216 start states)
   * - columns
     - 0 and 1 on line tag 0, and 2 on line tag 1, all on one line.
       Column 2 is read with 32 bytes
   * - hit queue
     - 1 entry, so it fills

The checks are those of the message model, plus two writers of the line
flops in one cycle, a waiter dispatched against a free primary, and a tag
released with its read outstanding.

What it leaves out: the second dispatch path, the credit counter (a credit is
an environment choice), the AR queue (a read is in flight as soon as it
issues, which only widens the return timing), the candidate tag register
(tags are reused in the cycle after release, earlier than in the RTL), range
errors and more than one line. The RTL reads a returning tag's line and
path as its beat arrives, a cycle before the return, and the model reads
them at the return. The two agree because a tag with a read in flight is
never allocated, which an assertion in ``ksv_gather_tags`` checks.

Results
-------

The figures below are from ``make model``. Both runs use two threads. The
times vary with the load on the machine. The slowest run so far had both
threads on one core of a loaded machine. It took 31 s for the message model and 104 s for the pipeline model, and the
whole of ``make model``, with the install of rumur and both C compiles, took
2 min 52 s at a peak of 101 MB.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - state size
     - time
     - result
   * - ``gather_msg``
     - 983,816
     - 2,634,632
     - 120 bits
     - 7 s
     - no error
   * - ``gather_pipe``
     - 513,601
     - 10,021,883
     - 157 bits
     - 41 s
     - no error

We also ran two larger copies once, outside ``make model``. The message
model with three tags explored 2,180,636 states in 78 s with no error. The
pipeline model with four entries (1,296 start states) was stopped by a
ten-minute limit after 2,220,000 states with no error, so that run is not
exhaustive.

Neither model found a fault in the protocol as designed. The first pipeline
run reported an entry that was never dispatched, but the fault was in the
model. An outside kill of row 1 raised the kill row after an error report had
lowered it to 0 in the same cycle. The kill now only lowers it.

To show that the checks can fail, we ran copies of the models with one rule
broken at a time. These runs are not part of ``make model``.

.. list-table::
   :header-rows: 1

   * - broken rule
     - model
     - result
   * - a primary is released at its own dispatch, whatever its waiters
     - message
     - "no waiter links to a free tag"
   * - a return for a killed row is dropped without writing (DR2)
     - message
     - a lower row on the same read is never dispatched
   * - a valid line hits without comparing its line tag
     - message
     - an entry dispatched with another column's element
   * - no bypass of the previous lookup's allocation
     - pipeline
     - two primaries on one line, found as a lookup and a return writing
       the line flops in one cycle
   * - a link counted only when the waiter gets its tag (DR1)
     - pipeline
     - a link counted on a tag that is no longer a primary
   * - line valid bits read at the decision, not with the RAMs
     - pipeline
     - waiter count invariant
   * - no same-cycle guard in the release rule
     - pipeline
     - no error

The last result shows that the release guard against a link counted in the
same cycle is redundant at the present dispatcher depth. A lookup that saw a
primary pending counts the link within one cycle of its RAM read, and the
primary cannot be released sooner than two cycles after its return. We keep
the guard so that the rule does not depend on the dispatcher's depth.

Decisions
---------

The models settled these rules, which the RTL follows.

- The valid and pending bits of a line are flops. The line tag and primary
  tag are in a RAM that only a lookup allocation writes. A return writes the
  flops and the data RAM, never the line RAM, so no line write can lose
  arbitration and no write buffer is needed.
- A lookup samples the flops in the cycle it reads both RAMs, so it sees one
  consistent state. The only write it can miss is the allocation made by the
  previous lookup in that cycle, which a one-entry bypass register supplies.
- A return in or after that cycle is ordered after the lookup. A lookup that
  saw the line pending links to the primary, counts as a merge and reads the
  primary's data at dispatch.
- A link is counted in the first cycle the lookup holds the pending state,
  even when it must then wait for a tag. A counted lookup is no longer
  dropped by a kill. It takes its tag and is discarded at the dispatcher.
- A tag is released when its own entry has been dispatched or discarded,
  its waiter count is zero and no lookup counts a link to it in that cycle.
- Every return writes its data and updates its line, whatever the row of its
  entry. Each entry on a failed read is reported with its own row when the
  dispatcher discards it, so the lowest row among the primary and its waiters
  is among the reports.

Counterexamples and tests
-------------------------

No counterexample of the protocol was found. The broken-rule runs were
matched against the unit testbench, and one of them escaped it at first. A
link counted only when the waiter gets its tag passed every test, because no
test held a lookup at a pending line without a free tag while the primary
returned. ``gather_cache_starve`` now does that. It keeps all 256 tags busy
with slow reads behind a primary of latency 400 and sends a second access to
the primary's line, which waits for a tag past the primary's return and
dispatch. The broken rule fails that test on an assertion.

The unit testbench also covers both review cases directly:
``gather_cache_dr2`` links a row 45 waiter to a row 55 primary whose read is
held for 300 cycles, while row 52 reports an out-of-range column, and in
alternate jobs fails that read. ``gather_cache_window`` sends a second and a
third access to a primary's line in every cycle from before to after its
return.
