Formal proofs
=============

We check the three correctness invariants of the engine with SymbiYosys at
reduced sizes: 4 gather tags, 4 open rows and an 8-bit or 16-bit element.
Every tag returns and is consumed exactly once, every row is emitted once per
matrix and in order, and every sum and output lies below the modulus. Beside
them we check that nothing is lost or duplicated and that a returned tag and a
waiting output row make progress within a bound.

Each property lives in a checker module that keeps shadow state from the
unit's own events. The same checker is used twice:

- A formal harness in ``formal/`` instantiates the unit with a reduced
  ``ksv_cfg_t``, constrains its inputs to the unit's contract with ``assume``
  and instantiates the checker. The harness adds strengthening assertions
  that relate the shadow state to the unit's counters, pointers and queues,
  so that k-induction closes.
- ``dv/top/ksv_fv_bind.sv`` binds the checkers into ``ksv_gather``,
  ``ksv_acc`` and ``ksv_out`` of the top-level testbench, so every top-level
  test of both builds runs them with assertions on.

Yosys reads the harnesses through ``read_slang``, which takes immediate
assertions and no SVA sequences. Each check is therefore written twice in its
checker: as an immediate assertion under ``FORMAL`` and as a concurrent
property for Verilator. The properties use no ``or``, ``within`` or
``[->N]``.

Checkers
--------

.. list-table::
   :header-rows: 1

   * - checker
     - bound into
     - properties
   * - ``ksv_fv_gather_check``
     - ``ksv_gather``
     - ``p_alloc_free``, ``p_claim_primary``, ``p_link_to_claimed``,
       ``p_read_in_range``, ``p_read_once``, ``p_consumed_once``,
       ``p_waiter_consumed_once``, ``p_done_distinct``,
       ``p_in_flight_owned``, ``p_idle_owns_nothing``,
       ``p_return_consumed_in_bound``, and for pending coefficients
       ``p_pending_no_link``, ``p_pending_own_element``,
       ``p_wait_after_return``, ``p_wait_before_fill``,
       ``p_wake_own_fill``, ``p_waiter_woken``, ``p_dispatch_after_fill``,
       ``p_pending_on_mont``, ``p_coef_own_allocation``,
       ``p_failed_fill_discarded``, ``p_release_on_done``,
       ``p_release_carried``, ``p_idle_released``, and on the inputs
       ``p_pending_is_table``, ``p_entry_one_allocation``,
       ``p_result_after_release``, ``p_result_once``
   * - ``ksv_fv_acc_check``
     - ``ksv_acc``
     - ``p_rows_in_order``, ``p_rows_opened``, ``p_rows_in_job``,
       ``p_outputs_reduced``, ``p_release_complete``,
       ``p_head_released_in_bound``, and on the inputs ``p_count_in_ring``,
       ``p_small_counted``, ``p_mont_counted``
   * - ``ksv_fv_out_check``
     - ``ksv_out``
     - ``p_stream_in_order`` and ``p_stream_progress`` for each stream

The shadow state follows events only. A tag is owned from its allocation to
the done strobe of its own entry, in flight from AR to R, and returned from R
to done. A waiter is claimed by its lookup's count strobe and released by its
own done strobe, and a tag with claims may not be allocated. A row is opened
by an accepted open below the kill row, counts and products change what is
owed per slot and matrix, and emitted rows are counted from the job start.
A stream counts admitted rows and sent beats.

Some events are not visible at the unit ports, so the bind takes them by
name inside the unit: the allocation, link and done strobes of
``ksv_gather`` with ``alloc_entry``, ``u_tags.table_q`` and ``credit_ok`` of
both dispatchers, the fill link (``fill_check`` without ``fill_ready``, with
``ret_tag``) and the wake vector ``u_fill.match``,
``release_go``, ``prod_add`` and ``aborted`` of ``ksv_acc``, and ``accept`` of
``ksv_out``. The harnesses also read queue, intake, lane, bank and stream
state by name for their strengthening assertions. A rename breaks the bind or
a harness at compile time, not silently.

Pending coefficients
--------------------

An entry whose table coefficient is still being filled reaches
``ksv_gather`` with its fill number and generation, and the gather checker
keeps that pair for its tag from the allocation. It also keeps its own copy
of the fill results seen at the unit's input (valid, generation, failed and
value per number, cleared at a job start) and, per number, how many entries
taken at the input still wait for their release. From these it checks:

- A pending tag never links to a primary and reads its own element with
  ARSIZE 5.
- A tag starts to wait on its fill only after its own read has returned
  without an error, once per allocation, and only while its own result has
  not arrived (``p_wait_before_fill``). A result that arrives in the cycle of
  the return counts as arrived, so this is the DR14 case of the design
  review.
- A waiting tag is woken exactly in the cycle its own result (number and
  generation) reaches the fill buffer, and never by another result or twice.
- A pending tag whose read succeeded is dispatched or discarded only after
  its own result has arrived and it is no longer waiting. When it is
  dispatched, the ``ksv_mont`` coefficient equals the value of that result,
  so it cannot be the value of an earlier or later allocation of its
  number. A tag whose result failed is never dispatched.
- Every pending tag is released exactly once, on release port 1 in the
  cycle after its done strobe, with its number. Neither port releases a
  number more often than entries carrying it were taken, and when the unit
  reports idle every such entry has been released. This also covers an entry
  dropped in the lookup before it took a tag, which is released on port 0.
- On the inputs, entries of one number carry one generation until all of
  them are released, a result never arrives while entries of the other
  generation are held, and each allocation sends one result.

The progress bound also covers pending tags. The age of a tag starts when it
can leave, which for a pending tag with a good read is when its own result
has arrived as well, so the bound states that a tag waits on nothing but its
own read and its own fill.

Bounds
------

The progress properties count only the cycles in which the unit can move.

- A tag whose read has returned is dispatched or discarded within
  2 × NumTags cycles in which its path has a credit (``credit_ok``), without
  the witness cache. The ready queue is in order and holds each tag at most
  once, and ksv_mont takes one pair per two cycles, so a tag waits for at
  most NumTags - 1 others at two cycles each. The strengthening assertion
  that closes the proof is that age + 2 × position + the interval counter
  stays at or below 2 × NumTags - 1 for a tag in the ksv_mont queue, and
  age + position at or below NumTags - 1 in the ksv_small queue. With the
  witness cache the round-robin arbiter also serves hits and waiters, so the
  cache harness uses 6 × NumTags there.
- With pending coefficients the ``ksv_mont`` dispatcher has one more source,
  the woken tags, so the bound is 2 × Sources × NumTags with one source
  added, plus 2 cycles (4 × NumTags + 2 without the cache and
  8 × NumTags + 2 with it). The 2 cycles are there because a woken tag can
  leave one cycle before the wake, when its result arrives, and reaches the
  head register of the woken tags one cycle after it. A woken tag then waits
  for at most NumTags - 1 woken tags ahead of it and for one ready tag
  before each of them and before itself, at two cycles each. The top-level
  bind uses 1,026 and 2,050 cycles, because the fill ports are always
  connected there. ``tags:fill`` proves the bound of 18 cycles at 4 tags
  without the cache. The strengthening assertions that close it are that
  age + 4 × position + 2 × first + interval counter stays at or below
  4 × NumTags - 1 for a tag in the ksv_mont ready queue, and
  age + 4 × rank + 3 - 2 × first + interval counter at or below the bound
  minus 1 for a woken tag, and age + 2 - 2 × first + interval counter for
  the tag in the head register. Here first is set when the round-robin
  arbiter serves a woken tag before a ready one, and rank counts the head
  register and the tags that the round-robin pick of woken tags can still
  take before this one. With the cache the bound is an argument only.
- A stream that holds an admitted row sends a beat within 2 cycles in which
  its TREADY is high, independent of the buffer depth, because a row reaches
  the output slice two cycles after its RAM read. The bind checks 3.
- A complete head row (every matrix closed and every counted product
  received) leaves the ring within 256 cycles in which ksv_out can take a row
  and no product add holds the adder. This bound is checked in simulation
  only (see below).

Results
-------

All figures were measured by one ``make formal JOBS=2`` on the present
RTL, on the shared machine (8 cores at a load average of 12 to 16, so each
run had less than one core). The time is the wall time of each run. The
whole target, before the NTT runs were added, took 4 min 30 s with two
runs at a time. It was not measured
on an idle machine or with 8 jobs. There its wall time is bounded below by
the longest run, ``tags:fillcover``. The process time that sby reports over
all 15 runs is 424 s, and 180 s of it is spent in the three fill runs.

Since that run, ``tags:prove`` and ``tags:cache`` use bitwuzla and
``tags:fillcover`` uses yices, at the same mode and depth. One run of each,
old engine against new on the loaded machine, took 33.8 against 18.5, 69.9
against 34.0 and 121.4 against 70.4 CPU seconds. The wall times in the
table are of the old engines.

.. list-table::
   :header-rows: 1

   * - run
     - property
     - engine
     - depth
     - result
     - time
   * - ``tags:prove``
     - tags allocated only when free, read once, consumed once after their
       own return, dispatchers distinct, idle owns nothing, return to done
       within 2 × NumTags credited cycles (no witness cache)
     - smtbmc bitwuzla
     - unbounded, k-induction at k = 4
     - pass
     - 44 s with yices
   * - ``tags:cache``
     - the same checks with the witness cache, waiters and claims included
     - smtbmc bitwuzla
     - BMC, depth 12
     - pass
     - 90 s with yices
   * - ``tags:fill``
     - the tag checks with pending entries and fill results of numbers 0 and
       1: waits only after its own read and before its own fill, woken once
       by its own fill, dispatched with the value of its own allocation, a
       failed fill discarded, one release per pending entry, return to
       done within 4 × NumTags + 2 credited cycles (no witness cache)
     - smtbmc bitwuzla
     - unbounded, k-induction at k = 4
     - pass
     - 41 s
   * - ``tags:fillcache``
     - the same with the witness cache
     - smtbmc bitwuzla
     - BMC, depth 12
     - pass
     - 50 s
   * - ``rows:order``
     - rows leave from 0 in order, each once, only after they were opened,
       below the row count and the kill row
     - smtbmc yices
     - unbounded, k-induction at k = 4
     - pass
     - 10 s
   * - ``rows:values``
     - Az, Bz and Cz below the modulus, with every intake entry, partial sum,
       adder stage and output entry below it
     - smtbmc bitwuzla
     - unbounded, k-induction at k = 2
     - pass
     - 63 s
   * - ``rows:release``
     - a row leaves the ring only when all three matrices are closed and
       every counted product has arrived
     - smtbmc bitwuzla
     - BMC, depth 14
     - pass
     - 39 s
   * - ``out:prove``
     - each stream sends every admitted row once, in order, below the
       modulus, TLAST exactly on the job's last row, and a beat within 2
       TREADY cycles; job starts included
     - smtbmc bitwuzla
     - unbounded, k-induction at k = 2
     - pass
     - 8 s
   * - ``modadd:prove8``
     - every sum equals (a + b) mod p and the metadata follows it, Width 8
     - abc pdr
     - unbounded
     - pass
     - 3 s
   * - ``modadd:prove16``
     - the same at Width 16
     - smtbmc yices
     - unbounded, k-induction at k = 6
     - pass
     - 2 s

Each harness has a cover run, which must reach every cover point. The
cover runs took 39 s (tags), 124 s (tags with fills), 20 s (rows), 5 s
(output streams) and 1 s (adder).

- ``tags:cover`` (depth 17): all 4 tags in flight, both dispatchers done in
  one cycle, an AR with the whole pool owned, and a returned tag waiting more
  than NumTags credited cycles, so the bound is not vacuous.
- ``tags:fillcover`` (depth 16, no witness cache): a fill that
  reaches the buffer in the cycle a return checks it, which is the DR14 case
  (step 8), a tag waiting on its fill (step 9), a fill arriving in the cycle
  after a tag was linked as its waiter (step 9), a woken tag dispatched
  (step 12), a failed fill discarding both a tag that was waiting and a tag
  whose read returned after the failure (step 14), and a reused number,
  where a tag waits while the buffer still holds the result of the previous
  allocation and then leaves with its own (step 14).
- ``rows:cover`` (depth 13): a full ring taking a product from both paths
  (step 6), row 4 emitted, so the ring has wrapped (step 10), and a row with
  nonzero Az and Bz (step 12).
- ``out:cover`` (depth 8): a TLAST beat on one stream while another has sent
  nothing (step 6), and a full stream holding admission (step 7).
- ``modadd:cover`` (depth 6): a sum of p - 1 at the largest modulus, and a
  sum that wraps to zero.

A clocked immediate assertion is checked on the step before the last, so a
BMC run of depth N checks steps 0 to N - 2. The bounded runs stop where the
next step more than doubles their time on this machine. ``tags:cache`` at
depth 12 covers the allocation of all 4 tags, their reads and returns and the
first dispatches (the tag cover reaches all 4 tags in flight at step 9 and
both dispatchers in one cycle at step 11). ``tags:fillcache``
has no cover run of its own. Without the cache the first woken tag is
dispatched at step 12, so at depth 12 the run does not reach the dispatch
of a woken tag or a reused number. ``rows:release`` at depth 14 covers a
full wrap of the 4-slot ring and the first rows with products in every
matrix, which the row cover reaches at steps 10 and 12. It runs
without the strengthening assertions, which only serve the induction.

Assumptions and what is left out
--------------------------------

- The tag proof is unbounded only without the witness cache. With the cache,
  hits, merges and claims are checked by BMC at depth 12 and by every
  top-level test of the full build, but k-induction was not tried because
  the line state and the merge queues need invariants of their own.
- With pending coefficients the tag invariants are proved by k-induction
  only without the witness cache (``tags:fill``). Its strengthening
  assertions relate the fill buffer, the arrival register, the waiting and
  woken tags, the head register, the round-robin state and the release
  counts to the shadow state and to the harness's fill registers. With the
  witness cache the fills are checked by ``tags:fillcache`` at depth 12
  only. The fill harness uses numbers 0 and 1 only, so the other 14 buffer
  entries are never written there.
- The waiters of a primary are not covered by the progress bound, because
  the merge queue is in order and a waiter can wait behind a waiter of a
  primary whose read has not returned.
- The release check is bounded. Its strengthening assertion (the unit's
  pending count equals the shadow count owed plus the products held in both
  intakes and the product slice) sums over all 80 intake entries. With
  bitwuzla k-induction at k = 2 did not finish in ten minutes, and with
  boolector it failed on an unreachable state that we did not resolve, so
  the relation is still missing an invariant.
- The progress of the head row is not proved. The adder gives a product add
  priority over a merge, so a steady stream of adds to later rows can hold a
  complete head row that still needs a merge. The bound is therefore stated
  over cycles without a product add, and the top-level bind checks it at
  256 such cycles.
- The tag harness narrows rows to 2 bits, columns and the witness length to 4
  bits and kill rows to 3 bits, and ties the coefficient and read data to
  zero. With the cache it has 4 lines of two elements (``WitnessCacheLines``
  8), so columns 8 apart meet on one line. ``ksv_gather_return`` does not
  elaborate with one line bit (2 lines), which the harness used before.
  Kills, range errors and SLVERR or DECERR returns are left free. The
  environment returns R only for IDs in flight, one beat each, and returns a
  credit only for a product it holds. Entries hold while stalled.
- In the fill runs the harness plays the fill side of ``ksv_coef`` for fill
  numbers 0 and 1 only, so that both numbers are reused with a toggled
  generation within a few cycles. Its rules are those of the interface
  between the two units:

  - A pending entry is a table entry and carries the present allocation of
    its number. The first allocation of a number takes a free generation,
    and every later one toggles it.
  - Each allocation sends one result, in any cycle after the allocation,
    before or after the entries that carry its number, with the failed bit
    free.
  - A number is allocated again only when its result has been sent, every
    entry of the allocation taken by ``ksv_gather`` has been released (a
    release in the same cycle counts), and no entry of it is being offered.
  - After a failed result no new entry of that allocation is offered. An
    entry already offered stays, because the valid and ready rule forbids
    taking it back.
  - Entries that are not pending carry a free number and generation, which
    must not cause a release.

  Results carry a value of 1, 3, 5 or 7 from the number and generation, so
  a coefficient taken from the wrong allocation differs at the ``ksv_mont``
  output. The harness compares the low 8 bits, which keeps the unused high
  bits of the 256-bit buffer out of the model.
- The row harness sends opens in row order below the job's row count, counts
  only for open, unclosed slots of the ring, at most 7 owed per slot and
  matrix, products only against counts already sent, and at most as many
  products as each intake holds. Values are below an odd modulus of at least
  3, and the modulus, row count and kill row are constant. Abort and output
  backpressure are free.
- The output harness sends rows in order below the job's row count, with
  values below the modulus, held until taken. A job start comes only when the
  streams are empty. The checker is left out (``SatChecker`` 0).
- The tag and row harnesses start from reset with ``job_start_i`` low, so the
  change from one job to the next is covered there only by the top-level
  tests. No harness covers reset under traffic.
- The row proofs check order, range and completeness of the outputs, not that
  each sum equals the sum of its products. The top-level tests check values
  against the reference model.

Top-level runs
--------------

``dv/top/full.f`` and ``dv/top/lite.f`` include ``formal/ksv_fv_top.f``, so
the checkers are compiled into both top-level builds and run in every
top-level test of ``make test``. A failing property stops its test like any
other assertion, so a top-level test that passes has also passed these
checkers. Early runs stopped on the first clock edge, on the range
assertions of ``ksv_ram_1r1w`` and once on ``p_return_consumed_in_bound``,
because the internal reset had not yet reached any flop. The testbench now
starts ``rst_n`` high and lowers it at 1 ns, so that the asynchronous reset
sees an edge, and the RAM wrapper assertions are held off during reset.

The fill properties are bound with the other gather checks, so every
top-level test runs them on the pending entries and fill results that
``ksv_coef`` sends. They also run under random stimulus in
``fv_tags_random``, whose harness sends pending entries and fill results by
the rules above.

Planted faults
--------------

``formal/plant_faults.py`` applies each one-line fault of
``formal/faults.txt`` to a scratch copy of ``rtl/`` under
``build/formal_faults/`` and reruns the run that must catch it, turned into
BMC at the depth the table gives and without the strengthening assertions.
A fault counts as caught only when sby reports FAIL, that is a real
counterexample from reset to a checker property.

.. list-table::
   :header-rows: 1

   * - unit
     - fault
     - run
     - caught by
   * - ``ksv_gather_tags``
     - ``own_done_q[i]`` removed from the release rule, so a tag returns to
       the pool before its own entry is done
     - ``tags:prove`` as BMC, depth 12
     - allocation only of a free tag, 19 s
   * - ``ksv_gather_return``
     - a failed return is not queued for dispatch, so its tag is never
       consumed
     - ``tags:prove`` as BMC, depth 18
     - the bound on the wait after a return, 393 s
   * - ``ksv_gather_tags``
     - the candidate tag is not reloaded after an allocation
     - ``tags:prove`` as BMC, depth 12
     - allocation only of a free tag, 17 s
   * - ``ksv_acc_rows``
     - the head advances by 2 on a release
     - ``rows:order`` as BMC, depth 12
     - rows in order, 27 s
   * - ``ksv_acc_rows``
     - a matrix counts as done with one product still pending
     - ``rows:release``, depth 10
     - release only with every product in, 29 s
   * - ``ksv_modadd``
     - the +1 of the two's complement of p dropped from the carry row
     - ``modadd:prove16`` as BMC, depth 6
     - the sum equals (a + b) mod p, 5 s
   * - ``ksv_out``
     - TLAST on the last two rows
     - ``out:prove`` as BMC, depth 10
     - the stream beat check, 14 s
   * - ``ksv_out_stream``
     - the write pointer does not advance on a push
     - ``out:prove`` as BMC, depth 10
     - the stream beat check, 14 s
   * - ``ksv_gather_fill``
     - a return does not compare the arriving fill result, so a fill that
       lands in the cycle of the return is missed (DR14)
     - ``tags:fill`` as BMC, depth 13
     - ``p_wait_before_fill``, 17 s
   * - ``ksv_gather_fill``
     - the buffer check ignores the generation, so a tag of a reused number
       takes the result of the previous allocation
     - ``tags:fill`` as BMC, depth 13
     - ``p_dispatch_after_fill``, 56 s

The modular adder fault is not caught by ``rows:values``, which checks only
that outputs are below the modulus. With the fault a sum of exactly p comes
out as p, and in the row harness that first reaches an output after more
steps than the BMC run covers. The progress fault needs depth 18 because the
bound of 8 credited cycles must pass after the first return.

Faults 1 and 3 to 8 were run before the last merge from main, which moved
the tag state of a return into the return register of
``ksv_gather_return``. Fault 2 was rewritten for the new text and rerun
after it. All eight fault texts still match the tree. Faults 9 and 10 were
run by ``python3 formal/plant_faults.py 9 10`` on the present tree. The
generation fault needs a reused number, so it fails only in the last step
that depth 13 checks.

With the strengthening assertions on, the same faults fail earlier on them
(for example the one-place-per-tag assertion of the tag harness).

The concurrent forms were tried the same way in Verilator. In scratch copies
with ``SYNTHESIS`` defined, so that the units' own assertions are left out,
the ``fv_rows_random`` test with the head advancing by 2 stops on
``p_rows_in_order`` at 635 ns, and the ``fv_tags_random`` test with the
candidate not reloaded stops on ``p_alloc_free`` at 135 ns. With the two fill
faults it stops on ``p_wait_before_fill`` at 1,115 ns (DR14) and on
``p_dispatch_after_fill`` at 465 ns (generation). Without ``SYNTHESIS`` the
generation fault stops first on the dispatcher's own ``p_fill_held``. A
planted fault was not built into the top-level testbench, because one
top-level build takes more than half an hour on the shared machine.

NTT engine
----------

We check five parts of the NTT engine with SymbiYosys: the burst walk
``ksv_ntt_bursts`` of the load and the store, the released queue
``ksv_ntt_queue`` of the twiddle and scale units, the job and completion
queues of ``ksv_ntt_regs``, the pass barrier of ``ksv_ntt_seq`` and the
modular subtractor ``ksv_modsub``. These are where simulation most easily
misses an ordering, a lost or duplicated burst, entry, job or record, or a
read that comes too early. The burst, queue and register block checkers
follow the SpMV pattern. Each keeps shadow state from the unit's own ports,
holds every check once as an immediate assertion under ``FORMAL`` and once
as a concurrent property for Verilator, and is instantiated by its harness.

.. list-table::
   :header-rows: 1

   * - checker
     - bound into
     - properties
   * - ``ksv_fv_bursts_check``
     - ``ksv_ntt_bursts``
     - ``p_burst_in_order``, ``p_burst_owned``, ``p_idle_empty``,
       ``p_accept_fits``, ``p_burst_progress``, ``p_burst_held``
   * - ``ksv_fv_queue_check``
     - ``ksv_ntt_queue``
     - ``p_out_in_order``, ``p_empty_exact``, ``p_out_progress``,
       ``p_out_held``
   * - ``ksv_fv_ntt_regs_check``
     - ``ksv_ntt_regs``
     - ``p_job_offer``, ``p_job_fields``, ``p_push_refused``,
       ``p_pop_refused``, ``p_status_counts``, ``p_record_head``,
       ``p_irq_causes``, ``p_irq_line``, ``p_record_kept``, and on the
       inputs ``p_record_of_taken``

The burst checker keeps the commands accepted and not yet walked (at most
three, one per stage of the unit) and the position of the walk in the
oldest one: segment, beat, segment start address and its carry past 2^64,
and vector. A burst that is offered must be the next piece of the oldest
command. It carries that command, segment, beat, vector and address, and
exactly as many beats as fit before the segment end or the next 1 KiB
boundary, so it has 1 to 16 beats and never crosses a 1 KiB or 4 KiB
boundary. ``burst_last`` is set exactly on the burst that ends the last
segment. Because the walk advances only by the beats actually sent and the
command leaves only on its last burst, the bursts of a segment cover it
once, in address order, and nothing is lost or sent twice. The checker also
requires ``idle_o`` exactly when no command is held, a burst only while a
command is held, a burst held until taken, and at most 2 cycles in a row
in which a command is held and no burst is offered.

The queue checker keeps every entry pushed and not yet taken, oldest first,
and the number released. The entry offered must be the oldest one held and
must have been released. ``empty_o`` must be set exactly when nothing is
held, an offered entry must stay offered until taken, and a released entry
may wait at most 2 cycles before it is offered.

The register block checker follows the APB requests, the hand-off and the
records. It keeps its own copy of the jobs still in the job queue, oldest
first, each with the staged descriptor of its push and the value of the
context it names at that cycle. It also keeps the job that has left the
queue and is not yet taken, and the records not yet popped. A push with a
nonzero ``PSTRB`` is accepted when fewer than ``JobDepth`` jobs are queued
in its setup cycle, and a pop when a record is held. A job leaves in every
cycle in which ``CTRL.ENABLE`` is set, a job is queued, fewer than
``JobDepth`` records are held and no job that left is without its record,
which is the rule of the specification. A ``FLUSH`` removes the jobs still
queued after that cycle's leave. From this it checks:

- ``job_valid`` is high exactly from the second cycle after a leave until
  the take, and the offered job carries the descriptor of the oldest job
  that left. Its context equals the one the job named at its push, unless
  the index is at or above ``NumContexts``. Since a job leaves the copy only
  once, every accepted job starts once, in push order, and a flushed job
  never starts.
- A push returns PSLVERR exactly when the queue was full in its setup
  cycle, and a pop exactly when the completion queue was empty, whatever
  leaves or arrives in that cycle.
- A ``STATUS`` read returns ``BUSY`` and the counts, full and empty flags
  of both queues, and a ``CMP_INFO`` or ``CMP_POS`` read returns the fields
  of the oldest record held, or 0 when none is.
- ``IRQ_STATUS`` follows a record (``DONE``, and ``ERROR`` for a status
  other than OK) and a clear, and a cause raised in the cycle of its clear
  stays set. ``irq_o`` equals the OR of the enabled causes of the cycle
  before.
- A record never arrives at a full completion queue, so no record is lost.
  The specification lets no job leave while the completion queue is full,
  and only one job runs at a time.

The barrier harness drives ``ksv_ntt_seq`` with stand-ins for the other
units. It checks the rule of the microarchitecture notes (the first load of
vector v in pass p + 1 waits for every ack of vector v in pass p) in the
form of the sequencer's own ``p_barrier``. When such a load issues, the
acks counted since the job start must number at least the tiles of every
pass before p and of vectors 0 to v of pass p. Because the store acks
tiles in load order, this count is the rule. The concurrent form is
``p_barrier`` in the assertion section of ``ksv_ntt_seq``, which every
sequencer unit test runs.
The subtractor harness compares every difference with (a - b) mod p from a
reference, and ``p_diff_value`` in the assertion section of ``ksv_modsub``
does the same in the unit tests.

Concurrent forms
~~~~~~~~~~~~~~~~

``formal/ksv_fv_ntt_bind.sv`` binds the checkers into every instance of
``ksv_ntt_bursts``, ``ksv_ntt_queue`` and ``ksv_ntt_regs``, and
``formal/ksv_fv_ntt.f`` lists it with the checkers. The NTT top-level
testbench (``dv/ntt/ntt.f``) and the unit testbenches of the load, store,
scale and twiddle units include it, so every one of their tests runs with
the checkers on the traffic of whole jobs. Only the top-level testbench
contains ``ksv_ntt_regs``, so the register block checker runs in the NTT
top-level tests of the three builds. It reads ``staged`` and ``contexts``
inside the unit by name. ``dv/unit/ntt_formal`` also drives the harnesses
alone:

- ``fv_ntt_bursts_random`` drives the burst harness for 40,000 cycles with
  commands of 1 to 6 segments of up to 128 beats, starts near 1 KiB
  boundaries and near 2^64, random strides and about one clear per 500
  cycles, and fails unless at least 1,000 commands end, 1,000 bursts start
  inside a segment, 100 lie past 2^64 and 20 clears happen.
- ``fv_ntt_queue_random`` and ``fv_ntt_queue104_random`` drive the queue
  harness at Depth 5 and at the default Depth 104 with rates redrawn every
  2,000 cycles, and fail unless the queue was full, held back unreleased
  entries and was cleared often enough.

The register block harness has no such test, so its checker runs only in
the NTT top-level tests. We ran all 60 tests of the ``ntt_test`` build,
both of the ``ntt_ctx2`` build, and ``ntt_ship_regs``,
``ntt_ship_sizes_queued``, ``ntt_ship_reset_traffic``,
``ntt_ship_abort_random`` and ``ntt_ship_write_error`` with it, and every
one passed. The other tests of the shipped build were not run with it. In a scratch copy with
the ``DONE`` fault of the table below, ``ntt_test_irq_meet`` stops on
``p_irq_line``.

Results
~~~~~~~

All figures were measured by one ``make formal JOBS=2`` of all 25 runs on
the present RTL, on the shared machine at a load average of 9 to 23. The
time is the wall time of each run, and the process time that sby reports
is given after it. The ten NTT runs took 79 s of process time, and the
whole target took 10 min 44 s of wall time and 584 s of process time. In
an earlier run of the NTT runs alone, at a load average near 23, the
longest wall times were 76 s (``seq:barrier``) and 96 s (``seq:cover``).
The three register block runs were added later. Their figures come from a
second ``make formal JOBS=2`` of all 28 runs on the present RTL, at a load
average of 10 to 15, in which every run passed. The register block runs
took 98 s of process time, and the whole target took 11 min 21 s of wall
time and 662 s of process time.

.. list-table::
   :header-rows: 1

   * - run
     - property
     - engine
     - depth
     - result
     - time
   * - ``bursts:prove``
     - every burst is the next piece of the oldest command, 1 to 16 beats
       inside one 1 KiB block, ``burst_last`` exact, idle exact, held until
       taken, at most 2 cycles without a burst while a command is held
     - smtbmc bitwuzla
     - unbounded, k-induction at k = 4
     - pass
     - 25 s (14 s)
   * - ``queue:prove``
     - the offered entry is the oldest held and released, empty exact,
       held until taken, offered at most 2 cycles after its release, Depth 5
     - smtbmc bitwuzla
     - unbounded, k-induction at k = 4
     - pass
     - 3 s (1 s)
   * - ``queue:prove2``
     - the same at Depth 2, below the skid depth
     - smtbmc bitwuzla
     - unbounded, k-induction at k = 4
     - pass
     - 2 s (1 s)
   * - ``ntt_regs:jobs``
     - a job is offered exactly from the second cycle after it leaves by
       the rule of the specification until it is taken, with the
       descriptor of its push and the context it named then, so every
       accepted job starts once and in push order. A push is refused
       exactly when the queue was full in its setup cycle. ``JobDepth`` 2,
       two contexts
     - smtbmc bitwuzla
     - unbounded, k-induction at k = 3
     - pass
     - 92 s (75 s)
   * - ``ntt_regs:records``
     - records are read at ``CMP_INFO`` and ``CMP_POS`` oldest first and
       popped once each, a pop is refused exactly when none was held, a
       record never meets a full queue, ``STATUS`` counts and flags, and
       ``IRQ_STATUS`` and ``irq_o`` as specified, with a cause raised in
       the cycle of its clear kept. ``JobDepth`` 2
     - smtbmc bitwuzla
     - unbounded, k-induction at k = 3
     - pass
     - 7 s (6 s)
   * - ``seq:barrier``
     - the first load of vector v in pass p + 1 issues only after every
       ack up to vector v of pass p
     - smtbmc bitwuzla
     - BMC, depth 28
     - pass
     - 32 s (20 s)
   * - ``modsub:prove8``
     - every difference equals (a - b) mod p and the metadata follows it,
       Width 8
     - abc pdr
     - unbounded
     - pass
     - 9 s (3 s)
   * - ``modsub:prove16``
     - the same at Width 16
     - smtbmc yices
     - unbounded, k-induction at k = 6
     - pass
     - 2 s (1 s)

The cover runs took 7 s (bursts), 3 s (queue), 42 s (barrier, with
yices), 2 s (subtractor) and 31 s (register block, 17 s of process time).

- ``bursts:cover`` (depth 12): a 32-beat segment whose third burst starts
  at beat 26, three commands held while the first issues, a burst of
  segment 2 past 2^64 from a command without the carry, a 16-beat last
  burst, a clear with two commands held, and the whole bound of 2 cycles.
- ``queue:cover`` (depth 16): every place full with the oldest entry
  offered, an entry taken while later ones wait for their release, the
  whole bound of 2 cycles, and both pointers wrapped.
- ``seq:cover`` (depth 28): a load held at the barrier (step 10), the
  barrier load of vector 0 in pass 1 (step 19) and that of vector 1 (step
  26).
- ``modsub:cover`` (depth 6): a difference of p - 1 at the largest modulus,
  a zero difference, and a difference that wraps.
- ``ntt_regs:cover`` (depth 16): a push refused by the full queue in the
  cycle a job leaves it (step 10), a push accepted in a leave cycle (step
  9), a full completion queue (step 13), a pop meeting an error record
  (step 12), a refused pop meeting a record (step 8), a record meeting the
  clear of its ``DONE`` (step 12), a flush of more than one queued job in a
  leave cycle (step 10), both job queue pointers wrapped with a job queued
  and one running (step 12), and an offer held back by ``job_ready``
  (step 7).

Harness sizes and assumptions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The burst harness runs the unit at its real widths. Commands are free
  apart from ``p_cmd_shape`` (a nonzero segment count and size, beat-aligned
  address and stride), so the proof holds for every segment count, every
  segment size up to 2^14 beats, every address and stride and the carry
  flag. A clear is free in every cycle and drops every held command. Its
  strengthening assertions relate the command register, the segment stage
  (address halves, carry, index, segments left, vector) and the split stage
  to the shadow commands and walk position.
- The queue harness uses a 4-bit entry, Depth 5 and Depth 2. The writer
  pushes only into a free place and releases only what it has pushed, this
  cycle's push included, which is the unit's own contract
  (``p_push_fits``, ``p_release_held``). The strengthening assertions place
  the shadow entries in the skid, the read in flight and the RAM in that
  order and tie the released count to the unit's.
- The register block harness runs ``ksv_ntt_regs`` with ``JobDepth`` 2
  and ``NumContexts`` 2 and every other field of the shipped ``Cfg``. At
  that depth the job RAM is 2 x 1,578 bits, so ``ksv_ram_1r1w`` builds it
  from flops. The APB inputs are free apart from APB4 itself (the access
  phase follows the setup phase with the same address, direction, data and
  strobes). ``job_ready`` is free, and a record (with free fields) may
  arrive in any cycle after the take of a job that has none yet, which is
  the sequencer's contract. The counter events are 0, and there is no
  reset after the first cycle. Two proofs share the harness. ``jobs``
  asserts the job side (offer, fields and push refusal) and ``records``
  the rest. One proof of all of them took 91 s of process time, close to
  the two-minute limit of a run, and the two take 75 s and 6 s. The
  strengthening assertions place the shadow jobs in
  the RAM slots, valid bits and context indices from the read pointer on,
  tie the hand-off state to the job that has left or runs, hold every named
  context at its pushed value, and place the shadow records in the FIFO.
- The barrier harness uses ``TileLog`` 3 and ``MaxLog`` 4, the smallest
  legal tile, with jobs of any ``log_n`` from 0 to 7 and 0 to 3 vectors, so
  single-pass jobs, two-pass jobs and bad descriptors all occur. The
  stand-ins take commands when their free ready inputs say so and report
  done only for tiles they took, in order, naming the buffers round robin.
  The store acks a tile only after its AW. There are no events and no
  abort, and the twiddle and scale units are always idle.
- The subtractor harness is the adder's, with a - b for a + b. Operands are
  below the modulus, and the run starts in reset.

What is left out
~~~~~~~~~~~~~~~~

- The barrier is checked by BMC only. At depth 28 the run covers the first
  job after reset up to the barrier load of vector 1 in pass 1. It does
  not reach the barrier of a third vector or a second job. We did not write strengthening assertions for
  the sequencer's buffer phases, generator and counters, and ``abc pdr`` on
  the same harness had not finished after 6 minutes, so it was stopped.
  Deeper bounds were tried in a scratch copy. Depth 34 passed in 74 s and
  depth 36 in 117 s of process time, but a cover run to depth 36 reached
  neither a barrier load of vector 2 nor one of pass 2. The deeper runs
  check the same two barrier loads under more timings, so we kept 28.
- The progress of the barrier is not proved. A load held at the barrier
  waits on acks that the stand-ins may delay forever.
- The register block proofs run at ``JobDepth`` 2, a power of two, with
  the job RAM in flops. The shipped depth of 8 places the RAM on
  ``fakeregfile_32x46`` macros, whose model the proofs do not read, and a
  depth that is not a power of two was not run. Both occur only in the
  top-level tests, which run the checker at ``JobDepth`` 8.
- The register block checker takes the staged descriptor from
  ``staged`` inside the unit. The staging and context register writes
  themselves, the refusal of a context write and ``abort`` are left to the
  register tests.
- The proofs show that a job leaves in exactly the cycles the leave rule
  gives. They put no bound on how long a job waits, because the sequencer
  and software may hold it back forever.
- The bursts are checked against the walk of their own command. That the
  load and the store hand ``ksv_ntt_bursts`` the right commands is left to
  the sequencer and top-level tests.

Planted faults
~~~~~~~~~~~~~~

The NTT faults are lines 11 to 16 of ``formal/faults.txt``, run by
``python3 formal/plant_faults.py 11 12 13 14 15 16`` as described above.

.. list-table::
   :header-rows: 1

   * - unit
     - fault
     - run
     - caught by
   * - ``ksv_modsub``
     - the +1 of the two's complement of b dropped from the carry row
     - ``modsub:prove16`` as BMC, depth 6
     - the difference equals (a - b) mod p
   * - ``ksv_ntt_bursts``
     - a segment counts as ending only when fewer beats are left than
       the block has room for
     - ``bursts:prove`` as BMC, depth 12
     - ``p_burst_in_order`` (immediate form)
   * - ``ksv_ntt_bursts``
     - the vector does not advance from one segment to the next
     - ``bursts:prove`` as BMC, depth 12
     - ``p_burst_in_order`` (immediate form)
   * - ``ksv_ntt_queue``
     - an entry is offered before its release
     - ``queue:prove`` as BMC, depth 10
     - ``p_out_in_order`` (immediate form)
   * - ``ksv_ntt_queue``
     - the RAM is read when the skid and the read in flight already fill
       the skid, so an entry is lost
     - ``queue:prove`` as BMC, depth 20
     - ``p_out_in_order`` (immediate form)
   * - ``ksv_ntt_seq``
     - the barrier lets one more tile than allowed stay unacked
     - ``seq:barrier``, depth 28
     - the barrier check, at step 17

The concurrent forms were tried the same way. In a scratch copy the burst
vector fault stops ``fv_ntt_bursts_random`` on ``p_burst_in_order``, and
the release fault stops ``fv_ntt_queue_random`` and
``fv_ntt_queue104_random`` on ``p_out_in_order``.

The register block faults are lines 17 to 21, run by ``python3
formal/plant_faults.py`` with their numbers. Each failed its run as BMC
without the strengthening assertions, and the step is that of the
counterexample. Process times are those that sby reports.

.. list-table::
   :header-rows: 1

   * - fault
     - run
     - caught by
   * - a push to a full queue is accepted
     - ``ntt_regs:jobs`` as BMC, depth 14
     - ``p_push_refused`` (immediate form) at step 9, 36 s
   * - the job count is not lowered when a job leaves
     - ``ntt_regs:jobs`` as BMC, depth 12
     - ``p_push_refused`` (immediate form) at step 9, 24 s
   * - the hand-off takes the context index of the write slot rather than
       of the read slot
     - ``ntt_regs:jobs`` as BMC, depth 12
     - ``p_job_fields`` (immediate form) at step 11, 215 s
   * - a job leaves while the completion queue is full
     - ``ntt_regs:records`` as BMC, depth 18
     - ``p_status_counts`` (immediate form) at step 15, 52 s
   * - ``DONE`` raised by a record is lost when a clear of ``DONE`` meets it
     - ``ntt_regs:records`` as BMC, depth 12
     - ``p_irq_line`` (immediate form) at step 10, 19 s

A first version of the second fault, in which a ``FLUSH`` in a leave cycle
set the write pointer to the leaving job's slot, needs about 18 steps
before a later job shows the stale descriptor. Its BMC run had reached step
10 after 263 s of wall time and was stopped, so it counts as not caught and
was replaced by the fault above.
