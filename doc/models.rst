Protocol models
===============

The gather tag and witness-cache protocol is checked by two Murphi models in
``model/``, and the fill protocol between ``ksv_coef`` and ``ksv_gather`` by a
third. ``make model`` installs rumur if needed, translates each model to C,
compiles it with ``cc -O2 -mcx16`` and runs it under a five-minute limit.
The target fails on any error, invariant violation, deadlock or cover
statement that is never reached. It is not part of CI.

The two gather models use the smallest size at which requests collide: two
tags, so a third entry must wait for a recycled tag, and columns that share a
cache line both as the two elements of one beat and as different line tags.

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

What it leaves out: timing, the two dispatch paths, credits, queue order and
the fill protocol. Dispatch order is free, which covers any order the queues
can produce. Every entry arrives with its coefficient value, as a hit or a
small coefficient does, and entries whose coefficient is pending are left to
the fill model.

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

Fill message model
------------------

``fill_msg.m`` models the fill protocol between ``ksv_coef`` and
``ksv_gather`` as atomic steps, like the gather message model. An entry goes
through the cache read, the decision against the fill register, the lookup
FIFO and output slice, the gather input queue, its witness read, the return
pipeline and the dispatcher. Both units keep lookup order up to the tag
allocation, so each of these steps takes the entries in order. Witness
returns, fill returns, result arrivals, cache writes and evictions, releases
and kills can fire at any time they are enabled.

.. list-table::
   :header-rows: 1

   * - item
     - size
   * - entries
     - 3, in rows 0, 1 and 2, in lookup order
   * - table indices
     - 0 and 1, chosen freely for each entry (8 start states)
   * - fill registers
     - 1 with its generation bit, so a miss on the other index waits for the
       register and then allocates it again
   * - tags
     - 2
   * - fill returns
     - OKAY, or an error
   * - witness returns
     - any order, OKAY or an error
   * - coefficient cache
     - one line per index, written in a later step than the fill return and
       evicted at any time
   * - kill
     - a report lowers the kill row in a later step, and other units lower
       it at any time

The decision reads the live register, so a fill return is a writer inside
the coefficient lookup bypass. A lookup that missed the cache and finds the
register returned takes its data and leaves as a hit. The count is taken at
the decision, by the allocation or the join, and the register is freed by
the rule given under the decisions below. The return pipeline reads the
fill buffer when the witness returns and links the tag in a later step. A
fill arrival between the two sets the return's fill-seen bit, which is the
bypass that fixes DR14 of the design review, and the link then sends the
tag to the ready queue. An arrival wakes every tag linked to its number and
generation.

Messages that a state does not expect are errors where they happen. These are
a count given back to a register that the entry does not hold, a result out
of allocation order or overwriting one that an entry still needs, a tag
ready without its own result in the buffer, and a register freed while an
entry of its allocation is unreleased. Every allocation also gets a number
within the job, which the RTL does not have. A tag that reads the result of
another allocation is an error even when the generation bits match, and
this is how the model checks that one generation bit is enough. Invariants
check that every unreleased entry with the number belongs to the register's
current allocation, that the count equals those entries, that the cache and
every looked-up value hold the table image, and that an entry of a failed
fill lies at or above the reported row. A dispatched entry must carry the
coefficient of its own index.

The drain step fires when every entry is finished, the register is free, no
result is on its way and every report has reached the kill row. It checks
that every entry below the kill row was dispatched exactly once and that the
reported row was not, and then restarts the job. The register keeps its
generation bit across jobs, so both values are explored. Twenty cover
statements make the run fail unless each case is reached. Among them are a
fill that fails while its allocating entry is inside ``ksv_coef`` (DR13), a
result that arrives between a return's buffer read and its link (DR14),
results before and after an entry reaches ``ksv_gather``, a killed entry
released before it takes a tag, and a later allocation that dispatches from
the buffer.

What it leaves out:

- The witness cache, which a pending entry never uses in the full build.
  Tags are only counted, and the gather message model checks their IDs.
- More fill registers. Registers meet only at the stall on a free register,
  and every rule is per number.
- Cache ways and replacement, for which eviction at any time stands in.
- Range errors, the two dispatch paths, credits and all timing. A release
  reaches ``ksv_coef`` in the step of its dispatch or discard, and a later
  release can only delay a free.
- The rate of the wake. An arrival wakes all its waiters in one step, where
  the RTL wakes at least one per cycle.
- Early discard of a killed tag that waits on its fill.

We kept the fill protocol out of ``gather_msg.m``. The fill model alone has
1.7 million states, and each of the three entries would carry its fill state
on top of its witness-cache state, so a joint model would be far past the
five-minute limit. This is an estimate, and no joint model was run.

Results
-------

The figures below are from one run of ``make model`` with all three models,
each on two threads. The machine was shared with other builds at a load
average of about 24 on 8 cores, and the times vary with that load. The whole
target, with the three C compiles, took 5 min 36 s of wall time and 2 min
52 s of CPU time. An earlier run of the two gather models alone, on a less
loaded machine, took 7 s and 41 s.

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
     - 27 s
     - no error
   * - ``gather_pipe``
     - 513,601
     - 10,021,883
     - 157 bits
     - 134 s
     - no error
   * - ``fill_msg``
     - 1,699,848
     - 7,346,696
     - 130 bits
     - 126 s
     - no error, every cover reached

We also ran two larger copies once, outside ``make model``. The message
model with three tags explored 2,180,636 states in 78 s with no error. The
pipeline model with four entries (1,296 start states) was stopped by a
ten-minute limit after 2,220,000 states with no error, so that run is not
exhaustive.

Neither gather model found a fault in the protocol as designed. The first pipeline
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

The fill model was checked in the same way, on copies with one rule broken
at a time. These runs are not part of ``make model`` either.

.. list-table::
   :header-rows: 1

   * - broken rule
     - result
   * - a fill arrival between a return's buffer read and its link is not
       seen by the link, so there is no bypass (DR14)
     - deadlock. The tag links as a waiter after its result has arrived and
       is never woken, so its register is never freed
   * - the count is taken when an entry leaves ``ksv_coef``, so an entry
       inside the unit does not hold its register
     - "register freed while an entry of its allocation is unreleased".
       With the other ownership checks and invariants taken out, "fill
       result overwrites a result that an entry still needs", and with the
       checks on results also taken out, "tag ready without its fill
       result"
   * - the register is freed when its fill has returned and its count is
       zero, before its result reaches the fill buffer
     - "tag reads the result of another allocation", described below
   * - a failed fill reports no row, and ``ksv_gather`` reports each tag
       that it discards on the failed result (DR13)
     - invariant "an entry of a failed fill is at or above the reported
       row". The allocating entry is dropped inside ``ksv_coef`` and no
       row is reported
   * - a lookup takes the data of a failed register through the bypass
       (DR13)
     - invariant "a lookup value is the table image"
   * - the witness return compares the fill buffer's valid bit but not its
       generation
     - "tag ready without its fill result"
   * - a killed entry in the gather input queue is dropped without a
       release
     - count invariant
   * - the wake does not compare the generation
     - no error
   * - the free rule has no term for a lookup between its cache read and
       its decision
     - no error
   * - entries of a failed register leave ``ksv_coef`` and are discarded
       by ``ksv_gather``
     - no error. Only the cover of the drop inside ``ksv_coef`` is not
       reached
   * - the fill buffer is not cleared at job start
     - no error in 3,615,002 states, with the allocation numbers of the
       checks kept across jobs
   * - the fill buffer is not cleared and the generation bit is reset at
       job start
     - "tag reads the result of another allocation"

The buffer needs no clear at job start as long as the register keeps its
generation bit, because the first allocation of a job toggles it. The wake
needs no generation compare, because every tag linked to a number
belongs to the register's current allocation. The register is freed only
when every entry of that allocation is released and its result is in the
buffer. We keep the compare, which costs one bit per waiter. The term for a
lookup in flight is not needed by the fill protocol. Without it, a lookup
that missed the cache just before the line was written finds the register
free and fills the same index again. The model has one line per index and
cannot see the second copy of the line that this would leave in another
way, so the term stays for the cache. Dropping the entries of a failed
register inside ``ksv_coef`` only saves tags and witness reads, because
``ksv_gather`` discards and releases them as well.

Decisions
---------

The gather models settled these rules, which the RTL follows.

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

The fill model needed the rules below. They were checked while the RTL of
the fill protocol was being written. The tests and assertions that cover
them are named under DR13, DR14 and MC1 of the design review.

- The count is taken at the lookup decision that assigns the number, by the
  allocation or by a join. It covers the entry until ``ksv_gather`` releases
  it, or until ``ksv_coef`` drops it and gives the count back. A lookup that
  takes a returned fill through the bypass carries the value and takes no
  count.
- A lookup of a killed row neither allocates nor joins. ``ksv_coef`` drops a
  killed entry, and an entry whose register failed in its allocation, at the
  output head and gives its count back. ``ksv_gather`` never releases these
  entries.
- A register is freed only when its line is written or its fill failed, its
  count is zero, no lookup between its cache read and its decision has its
  index, and its result has been written into the fill buffer of
  ``ksv_gather``. The free rule first reviewed did not have the last term
  (MC1 of the design review). A result path of fixed latency meets it when
  the free follows the fill return by at least that latency.
- Results of one number therefore reach ``ksv_gather`` one at a time and in
  allocation order, and a result overwrites only a result whose entries are
  all released.
- One generation bit is enough under that free rule. While an entry of
  allocation k is unreleased, the buffer entry of its number holds the
  result of allocation k-1 until the result of k arrives, and the two differ
  in generation.
- The fill buffer is cleared at job start, and the register keeps its
  generation bit across jobs. Either one is enough. A register whose bit is
  reset at job start needs the clear.
- A witness return reads the fill buffer, and the tag is ready only when the
  entry is valid with the tag's own generation. Otherwise it waits on the
  fill. A result that arrives between the read and the link sets the
  return's fill-seen bit when its number and generation match, and the link
  then sends the tag to the ready queue.
- A tag whose result failed before its witness read returned keeps its tag
  until that read returns, because the read cannot be cancelled. It then
  finds the failed result and is discarded at the dispatcher, and its
  release goes back at that point. ``ksv_gather`` reports no row for this
  discard, because ``ksv_coef`` has already reported the allocating row,
  which is at or below the tag's row. A witness error on such a tag is still
  reported with the tag's own row.
- A tag linked as a waiter leaves the wait only when its fill arrives, also
  when its row is killed. The model does not discard a killed waiter
  earlier, so an early discard is not checked.
- A killed entry in the gather input queue takes no tag and is released.
- A failed fill reports the row of its allocating entry when the error
  returns, whether or not that entry has left ``ksv_coef``. The failed data
  is never written into the cache and never served through the bypass.
- A report lowers the kill row a few cycles after it is made. Lookups of the
  rows in between can still allocate the register, which the model includes.

Counterexamples and tests
-------------------------

No counterexample of the gather protocol was found. The broken-rule runs were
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

With the free rule as it was first reviewed, the fill model found one case
that breaks its checks. The register was freed when its line was written or its
fill failed, its count was zero and no lookup was in flight, while its
result could still be on its way to ``ksv_gather``. The case appeared once a
report lowered the kill row in a later step, because it needs two
allocations by rows above the reported row before the kill arrives:

1. Rows 0, 1 and 2 each hold one entry of table index 0, the register is
   free and its generation bit is 0.
2. Row 0 misses and allocates the register (generation 1). The fill fails,
   ``ksv_coef`` reports row 0 and drops the entry at its output head. The
   count is zero and the register is freed, while the failed result is
   still on its way.
3. Before the kill arrives, row 1 allocates the register again
   (generation 0). That fill fails too, and the entry is dropped.
4. Row 2 allocates the register a third time (generation 1) and leaves
   ``ksv_coef``.
5. The result of the first allocation arrives and the fill buffer holds
   generation 1, failed.
6. Row 2 takes a tag and its witness read returns. The return finds
   generation 1 in the buffer and the tag is made ready with the result of
   the first allocation.

With the checks on the buffer relaxed for rows at or above the reported row,
a copy found the same pattern with an OKAY fill, in which row 2 (index 1)
was dispatched with the coefficient of index 0 before the kill arrived. With
the coefficient check relaxed in the same way, the copy had no error in
1,807,336 states. Every such tag belongs to a row at or above the reported
row, and that row never completes, so the case gives no wrong output and no
hang. It does break the rule that a tag is dispatched only with the result
of its own allocation, which an assertion in ``ksv_gather`` would check. The
free rule now waits until the result is in the fill buffer (see the
decisions above), and the run in the table has no error.

The RTL cannot form this sequence. A fill result leaves ``ksv_coef`` in the
cycle after the fill return, with no backpressure and with the generation
taken at the return, and a register is freed no earlier than the cycle in
which its result is on ``fill_result_o``. A later allocation of the register
must wait for a fill of its own, so its result never overtakes an earlier
one.

``coef_gather_full_mc1`` and ``coef_gather_lite_mc1`` replay the case on
``ksv_coef`` and ``ksv_gather`` joined at their fill interface
(``dv/unit/coef_gather``). Each of 96 rounds is a job of three rows, in
which rows 2, 1 and 0 miss on fill register 0 in turn. The fills of rows 2
and 1 fail with SLVERR or DECERR, and row 0 takes the same or another index
with an OKAY fill. The rows run downwards, because a report lowers the kill
row within two cycles and only a row below every report can still allocate.
Row 0 must then be emitted, so a tag that took another allocation's result
would show as a missing or wrong pair. The rounds vary these points:

- the gap from each failed return to the next lookup, over 16 cycles;
- a held link between the units, so that row 2 waits in the output slice
  and leaves pending, or waits in the lookup FIFO and is dropped there on
  its failure (also in the return cycle) or on the kill;
- the witness read of row 2, returned 300 cycles late in some rounds so
  that its tag keeps the register;
- the fill result of row 0, before or after its witness read returns.

Every pair and every report is checked, and rows 2 and 1 must each be
reported with the code of the fill they allocated or met. The test also
fails unless at least 16 rounds allocate the register three times with the
first and third generations equal, unless the second allocation follows its
free by one cycle and the third comes in the first free cycle in some
round, and unless the tag of row 0 once returns while the buffer holds the
failed result of the second allocation.

A top-level version is not possible. ``ksv_struct`` sends rows in order, and
the kill follows the first report by at most two cycles, long before a
second fill of the register can return, so no third allocation by a live
row can follow in the same job.

We applied to a copy of the RTL a one-line fault that frees a failed
register at its fill return once its count is zero, a cycle before the
design does and before its result is sent. Both tests fail on the
``p_free_rule`` assertion of ``ksv_coef_fill``, in round 16, whose first
entry is dropped at the FIFO head in the return cycle. Built without
assertions, both pass, because the result still leaves in the next cycle
with its own generation and no pair or report changes.
