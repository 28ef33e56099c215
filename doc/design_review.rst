Design review
=============

The architecture was reviewed before design work began, by reviewers who had
only the requirements and the plan. They worked concrete cases through the
plan and reported the faults below, each with a failing case. The plan was
fixed before the RTL was written. A second reading of the plan against the
requirements, after the RTL was written, found DR10 to DR12. When a table
miss stopped parking its entry and the ring grew to 256 rows, the changed
plan was read once more, which found DR13, DR14 and two budget corrections.

The covering tests are named as they appear in the test manifests, and the
formal runs as ``harness:task`` of ``make formal``. The result column gives
the outcome of one run of every named test on the present RTL by the runner
of ``make test`` (``python3 dv/run_tests.py -k``), each on the seed derived
from its name, and of the named formal runs alone. Model results are those of
``make model``. A rate is given with the threshold that its test checks.

.. list-table::
   :header-rows: 1
   :widths: 5 25 7 25 24 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - result
   * - DR1
     - A witness-cache lookup reads line 700 as pending one cycle before its
       primary tag returns. The primary dispatches and is freed with no
       waiter on record, and the lookup then links to the freed tag, so it
       reads another entry's element or never becomes ready. ``ksv_coef``
       has the same race on a fill register.
     - high
     - Returns, frees and earlier lookups are writers inside the lookup
       bypass. A link is counted when the state is read. A primary or fill
       register is freed only when no waiter and no lookup in flight holds
       it.
     - ``make model`` (``gather_pipe``). The unit tests
       ``gather_cache_window`` (a second and a third access to a primary's
       line in each cycle around its return), ``gather_cache_starve`` (the
       lookup waits for a tag past the primary's return and dispatch),
       ``coef_fill_race`` and ``coef_bypass_sweep`` (a matching lookup in
       each cycle around a fill return). The top-level tests
       ``top_full_dr1_return_race_50``, ``top_full_dr1_return_race_143``,
       ``top_lite_dr1_return_race_50`` and ``top_lite_dr1_return_race_143``.
     - ``gather_pipe``: no error or deadlock, 513,601 states (``make model``). Every test passes.
   * - DR2
     - Row 45 parks on a cold table miss, row 55 becomes primary for column
       c, and row 45 links to it after its fill returns. Row 52 has an
       out-of-range column, so the primary's return is dropped as killed and
       row 45 never completes.
     - high
     - Every return writes its element and updates the line. Each tag is
       dispatched or discarded by its own row, and a primary is freed only
       after its own entry and every waiter are done. An error reports the
       lowest row among the primary and its waiters.
     - ``make model`` (``gather_msg``). The unit tests ``gather_cache_dr2``
       (a row 45 waiter linked to a row 55 primary held for 300 cycles, row
       52 out of range, and the primary's read failing in alternate jobs)
       and ``gather_lite_dr2``. The top-level tests
       ``top_full_dr2_kill_waiter`` and ``top_lite_dr2_kill_waiter``. Since
       a table miss no longer parks its entry, entries reach ``ksv_gather``
       in row order and a pending entry never links, so the top-level jobs
       cannot link a waiter below its primary's row. They check a kill
       between rows that share a column, and only the unit testbench builds
       the case itself.
     - ``gather_msg``: no error or deadlock, 983,816 states (``make model``). Every test passes.
   * - DR3
     - Job 1 (255-bit modulus) ends on an error in row 500 and leaves the
       rows from 500 on open. Job 2 (64-bit modulus) opens row 116 in slot
       116 and adds to job 1's partial sum.
     - high
     - Opening a slot clears all of its state.
     - The unit test ``acc_kill_then_new_modulus``, the top-level tests
       ``top_full_dr3_error_new_modulus`` and
       ``top_lite_dr3_error_new_modulus`` (SLVERR on the last beat of a
       1 KiB entry burst in the middle of row 500 of a 700-row job, then a
       300-row job on the 64-bit modulus through every slot of the ring),
       and ``tb_selftest_dr3`` for the memory and reference models on the
       same case.
     - Every test passes.
   * - DR4
     - With the check enabled, an error at row 0 means no row is released,
       and a checker that waits for row N - 1 never finishes. N = 0 hangs
       the same way.
     - high
     - The checker is done when it has checked every row below
       min(kill_row, N), and it joins the idle condition.
     - The top-level tests ``top_full_dr4_check_kill`` (an error at row 0 of
       four kinds and a job of N = 0, all with the check enabled) and
       ``top_full_rows_zero`` (N = 0 with the check enabled). Their lite
       copies ``top_lite_dr4_check_kill`` and ``top_lite_rows_zero`` run the
       same jobs without a checker.
     - Every test passes.
   * - DR5
     - On banded rows a cache of 2,048 one-element lines hits about 89.5%,
       below the 90% target, because merges count as misses.
     - high
     - 1,024 lines of 64 bytes filled by one beat, with a 32-byte read when
       the second element lies past the witness end.
     - The top-level test ``top_full_perf_banded_cache``.
     - 92.9% hits against 90%, and 0.980 nonzeros per cycle against 0.95.
       Passes.
   * - DR6
     - 512 table values at random indices of a 2^20-entry table miss 21% in a
       direct-mapped cache, and eight fill registers cap the mixed workload
       near 0.65 nonzeros per cycle. A stride of 1,024 maps every value to
       one line.
     - high
     - 4 ways of 256 sets with an XOR-folded set index and pseudo-LRU, 16
       fill registers and a 64-entry miss buffer. The miss buffer was later
       removed, when a missed entry began to leave at once with its fill
       number (DR13, DR14).
     - The unit test ``coef_stride_1024`` (miss rate after warm-up at most
       0.5%), the top-level tests ``top_full_dr6_table_stride`` and
       ``top_lite_dr6_table_stride``, and the performance tests
       ``top_full_perf_mixed``, ``top_lite_perf_mixed``,
       ``top_full_perf_table_only`` and ``top_lite_perf_table_only``, whose
       512 values sit at random indices.
     - ``coef_stride_1024`` misses 0 of 12,000 lookups after warm-up.
       Mixed 0.983 in both builds against 0.85, table only 0.494 in both
       against 0.45. Every test passes.
   * - DR7
     - A return write and a hit copy land in one witness RAM bank in the same
       cycle with RREADY tied high, so one write is lost. The two dispatch
       reads collide the same way.
     - high
     - A hit takes no tag and goes through a hit FIFO of its path. The
       witness and context RAMs have two 1R1W copies, one per dispatcher,
       which every write updates.
     - The top-level tests ``top_full_dr7_banded_returns`` and
       ``top_lite_dr7_banded_returns``, with the assertion ``p_ram_ports``
       of ``ksv_gather_dispatch`` (one RAM read per dispatcher and cycle),
       which is active in every top-level test.
     - Both pass and the assertion did not fire.
   * - DR8
     - A standard-domain job of one-entry rows with the check enabled needs
       MontMul(Az, Bz) and MontMul(Cz, 1) per row, 4 cycles of the checker's
       multiplier for a row every 3 cycles.
     - medium
     - The checker's accumulator is preloaded with p - Cz, so one product
       per row gives zero exactly when the row is satisfied.
     - The top-level test ``top_full_dr8_standard_checker`` (the job with
       the check on and again with it off), ``top_full_check_fail`` and
       ``top_lite_check_fail`` (failing rows in both domains), and the unit
       tests ``out_check_mont`` and ``out_check_std``.
     - 0.934 nonzeros per cycle with the check on and 0.939 with it off,
       against the test's 0.75. Every test passes.
   * - DR9
     - The first row needs a pointer, entry, table and witness read in series
       (about 880 cycles), and 512 cold table misses cost about 8,000 cycles
       with 8 fill registers.
     - medium
     - 16 fill registers and a 64-entry miss buffer, and the budget counts
       both. Since a miss no longer parks its entry, the entry's witness
       read overlaps the fill, so the first row waits for the later of the
       two rather than both in series.
     - The performance tests, which count each job from its push to its
       completion interrupt. In both builds ``top_full_perf_mixed``,
       ``top_lite_perf_mixed``, ``top_full_perf_table_only``,
       ``top_lite_perf_table_only``, ``top_full_rate_long_row``,
       ``top_lite_rate_long_row``, ``top_full_rate_wide_rows``,
       ``top_lite_rate_wide_rows``, ``top_full_rate_one_entry`` and
       ``top_lite_rate_one_entry`` (300 cycles),
       ``top_full_rate_one_entry_200``, ``top_lite_rate_one_entry_200``,
       ``top_full_rate_one_a_200`` and ``top_lite_rate_one_a_200``. In the
       full build ``top_full_perf_mixed_varied``,
       ``top_full_rate_long_row_window`` and
       ``top_full_rate_wide_rows_window``.
     - Against 0.85 unless given, the same in both builds unless given:
       mixed 0.983, table only 0.494 (0.45), long row 0.966, wide rows
       0.966, one entry 0.758 full and 0.757 lite (0.75), one entry at 200
       cycles 0.933, one entry in A 0.912. Varied 0.898, long row window
       0.970 (0.95), wide rows window 0.967 (0.95). Every test passes.
   * - DR10
     - Column 0 misses and its primary reads the 64-byte beat of elements 0
       and 1. Before the return, column 1 links to that primary. If the
       return kept only the primary's own element in a 256-bit witness RAM,
       column 1 would be multiplied by z[0]. The cache line cannot stand in,
       because it may be replaced before the waiter is dispatched.
     - high
     - In the full build the witness RAM copies are 512 bits wide and hold
       the whole beat at the primary's tag. Every entry selects its half by
       its own column bit 0. The RTL already did this when the case was
       checked.
     - The unit test ``gather_cache_merge_half`` (both orders, both paths,
       a 32-byte read at the witness end, a line replaced before the
       waiter's dispatch) and the top-level test ``top_full_line_race``. A
       copy with the return writing only its own element failed
       ``gather_cache_merge_half`` when the finding was checked. That copy
       is not among the mutants of ``make mutants`` and was not run again.
     - Both pass.
   * - DR11
     - On uniform columns almost every lookup allocates, and an allocating
       miss writes line state twice, pending at lookup and valid at return.
       With one line-state write port and RREADY high, lookups would stall
       and the full build would settle near 0.56 nonzeros per cycle.
     - high
     - Pending and valid bits of each line sit in flops with separate
       lookup and return update ports, inside the lookup bypass. The tag and
       primary array is written only on allocation. The RTL already did
       this when the case was checked.
     - The unit test ``gather_cache_miss_stream`` (20,000 lookups on uniform
       columns with a return in most cycles, at least 0.95 lookups per
       cycle) and the top-level test ``top_full_perf_mixed``. A copy with
       the allocation waiting for a free write port dropped the unit test to
       0.52 lookups per cycle when the finding was checked. That copy is not
       among the mutants of ``make mutants`` and was not run again.
     - 1.000 lookups per cycle, with an allocation and a return in 16,297
       of 20,000 cycles. Mixed 0.983 against 0.85. Both pass.
   * - DR12
     - Job 5 has 20 rows and all of them are already in the stalled output
       buffers, with ``tlast`` on row 19, when software aborts. The abort
       reports row 20 and contradicts the ``tlast`` already sent. Written a
       little later it lands after job 5 has ended and ends job 6, because
       the abort names no job.
     - medium
     - The abort names its job in ``CTRL.ABORT_JOB`` and acts only while
       that job runs, compared when the write takes effect. A row is
       released when it enters the output buffers, and an abort after the
       last release reports at or above N and is ignored, so the job ends OK
       with ``tlast``.
     - The top-level tests ``top_full_abort_released``,
       ``top_full_abort_other_id``, ``top_full_abort_at_job_end``,
       ``top_full_abort_drain``, ``top_lite_abort_released``,
       ``top_lite_abort_other_id``, ``top_lite_abort_at_job_end`` and
       ``top_lite_abort_drain``, and the unit tests ``regs_abort``,
       ``acc_abort`` and ``out_abort``.
     - Every test passes.

Fill overlap and the 256-row ring
---------------------------------

One entry per row in A, B and C at 300 cycles of latency ran at 0.58
nonzeros per cycle, because a table miss parked its entry until the fill
returned and the row then waited for its witness read as well. The plan was
changed so that a missed entry leaves ``ksv_coef`` at once with its fill
number and generation, its witness read overlaps the fill, and the ring of
open rows grew from 128 to 256. The changed plan was read once more, and the
fill protocol was model-checked (``fill_msg``) before the RTL was trusted.
The same reading corrected two budgets, B1 and B2. The review gave them no
severity, and we rate them low because the targets hold by its own figures.

.. list-table::
   :header-rows: 1
   :widths: 5 25 7 25 24 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - result
   * - DR13
     - Every tag is busy, so entry e (row 7, table index 12) allocates fill
       register 0 while it is held inside ``ksv_coef``. The fill returns
       SLVERR. No entry has left with the number, so no row is reported, and
       e takes the failed data through the bypass and leaves as a hit, with
       the garbage also written into the cache. Az[7] is wrong and the job
       ends OK.
     - high
     - The register keeps the row of its allocating entry and reports it on
       an error, which is the lowest row of every entry that matched it. A
       failed fill is never written into the cache, and every entry of a
       failed allocation still inside ``ksv_coef`` is dropped there. An
       entry already offered to ``ksv_gather`` leaves pending and is
       discarded there on the failed result.
     - The unit tests ``coef_dr13_slverr`` and ``coef_dr13_decerr`` (the
       allocating entry and a join held in the lookup FIFO behind a stalled
       output when the error returns), ``gather_cache_fill_fail`` and
       ``gather_lite_fill_fail`` (pending tags of a failed fill discarded
       around the kill). The top-level tests ``top_full_coef_miss_stress``
       and ``top_lite_coef_miss_stress``, in which the memory holds the
       failing fill's beat until all 256 witness reads are outstanding and
       checks that the allocating entry's element is still unread. Also
       ``make model`` (``fill_msg``, a cover of the case).
     - Every test passes. The failing beats of jobs 1 and 2 went out with
       256 reads outstanding and the element unread, in both builds. Job 3
       fails a fill among rows that are mostly table coefficients, without
       that hold.
       ``fill_msg``: no error or deadlock, 1,699,848 states (``make model``).
   * - DR14
     - Tag 17 (fill register 3, generation 1) returns and reads buffer entry
       3, which still holds generation 0. Fill 3 generation 1 arrives in the
       next cycle and finds no waiter. Tag 17 is then linked as a waiter of
       fill 3 and no later event wakes it, so row 40 never completes and the
       job hangs.
     - high
     - The fill arrival is a writer inside the return pipeline's bypass.
       ``ksv_gather`` reads the buffer and links the tag in one cycle, and
       compares the result being written in that cycle.
     - ``make model`` (``fill_msg``, and a copy without the bypass, which
       deadlocks). The unit tests ``gather_cache_fill_window`` and
       ``gather_lite_fill_window``, which land the fill in each cycle around
       a return. The formal runs ``tags:fill`` (``p_wait_before_fill``,
       unbounded) and ``tags:fillcover`` (a fill reaching the buffer in the
       cycle a return checks it).
     - Both unit tests pass, each with one return meeting its fill as it
       arrives and 10 waiting per job. ``tags:fill`` PASS by k-induction
       at k = 4, ``tags:fillcover`` PASS. ``fill_msg``: no error or deadlock, 1,699,848 states (``make model``).
   * - MC1
     - Found by ``fill_msg``. The fill of row 0 fails and its register is
       freed while the failed result is still on its way to ``ksv_gather``.
       Row 1 reallocates the register (generation 0) and fails too, and row
       2 reallocates it (generation 1). The old result then arrives with
       generation 1, and row 2's tag takes it as its own.
     - low
     - A register is freed only after its result has been sent, so the
       results of one register reach ``ksv_gather`` in allocation order. It
       affects only rows at or above a reported row, so no output was wrong,
       but it breaks the rule that a tag uses only its own allocation's
       result.
     - ``make model`` (``fill_msg``), the assertions ``p_free_after_result``
       of ``ksv_coef_fill`` and ``p_result_after_release`` of
       ``ksv_gather``, active in every unit and top-level test that holds
       the unit, and the tests that reuse a number, ``coef_reuse_late``,
       ``gather_cache_fill_reuse`` and ``gather_lite_fill_reuse``. The
       replays ``coef_gather_full_mc1`` and ``coef_gather_lite_mc1`` join
       ``ksv_coef`` and ``ksv_gather``, and rows 2, 1 and 0 allocate fill
       register 0 in turn, the first two fills failing, over 96 rounds of
       swept timing.
     - Every test passes and no assertion fired. A copy of the RTL that
       frees a failed register at its fill return fails both replays, on
       the assertion ``p_free_rule`` only (known issues). ``fill_msg``:
       no error or deadlock, 1,699,848 states (``make model``).
   * - B1
     - A pending-coefficient entry reads its own element and bypasses the
       witness cache, about 2,500 per banded job rather than the 512 the
       plan counted, so the banded hit rate falls from about 94% to about
       93%.
     - low
     - None needed, because the 90% target holds.
     - The top-level test ``top_full_perf_banded_cache``.
     - 92.9% hits against 90%. Passes.
   * - B2
     - At the table-only target a fill register is held about 520 cycles as
       the normal case, with about 10 of 16 busy.
     - low
     - None needed while the table-only target holds. The register count
       grows if it misses.
     - The top-level tests ``top_full_perf_table_only`` and
       ``top_lite_perf_table_only``.
     - 0.494 in both builds against 0.45. Both pass.

Findings of the tests
---------------------

Two faults in the RTL were found by top-level tests after the RTL was
written, and both are fixed. RT1 was found by the tests added at the edges of
the specification, and RT2 by a rate test of one-entry rows in a single
matrix.

.. list-table::
   :header-rows: 1
   :widths: 5 25 7 25 24 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - result
   * - RT1
     - Software writes bases with bits below their alignment set, which the
       specification says the engine ignores. With ``table_base`` 17 bytes
       above a 32-byte boundary, table reads go out at ``table_base + 32 * t``
       unaligned to ``ARSIZE`` 5, and one crosses a 1 KiB boundary. With the
       low bits of the row-pointer bases set, an assertion in
       ``ksv_struct_stream`` stops the simulation, so the test never reaches
       its entry-base job. That job alone, run once in the lite build, stops
       on the same assertion. Low bits of ``witness_base`` are ignored as
       specified.
     - low
     - ``ksv_regs`` clears the base bits below each alignment when it
       stages a job, so no unit sees them.
     - The top-level tests ``top_full_unaligned_bases`` and
       ``top_lite_unaligned_bases`` (one job each with low bits in the
       witness, table, row-pointer and entry bases).
     - Both pass.
   * - RT2
     - 2^16 rows of one entry in A only, at 200 cycles of latency, ran at
       0.813 nonzeros per cycle against 0.85 while the open queue of
       ``ksv_struct`` held 256 rows, one ring. With the ring of ``ksv_acc``
       full, rows waited in the open queue and the pointer stream led the
       next open only by those rows, so the entry burst of a block left
       about 150 cycles before its first row opened. The first rows of
       each block then held their ring slots until their beat landed.
     - medium
     - The open queue and the emitter queue of ``ksv_struct`` hold twice
       the ring (512 rows), so entry bursts leave more than one latency
       ahead of the opens.
     - The top-level tests ``top_full_rate_one_a_200`` and
       ``top_lite_rate_one_a_200``, and the unit tests
       ``struct_ring_one_a`` (a ring model that keeps each row 280 cycles
       after its last entry, which holds any unit below its threshold) and
       ``struct_ring_one_a_lag200`` (one latency).
     - 0.912 in both builds against 0.85. Both pass.
       ``struct_ring_one_a`` fails as listed, at 0.866 against 0.951, and
       ``struct_ring_one_a_lag200`` passes at 0.955.

Reading before release
----------------------

Before the release the changed plan (no parked table misses, the 256-row
ring, the 512-row queues of ``ksv_struct`` and the tag picks) was read once
more against the requirements, by a reader who had not worked on it and did
not read the RTL. It found one fault, visible only in the counters and the
read size. The other cases below were worked through and hold, and each now
has a top-level test.

.. list-table::
   :header-rows: 1
   :widths: 5 25 7 25 24 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - result
   * - RV1
     - Table index t misses and takes fill register 0. A later entry on t
       reaches the last lookup stage in the cycle its fill returns, or
       before the line is written. It takes the element from the register
       and leaves ``ksv_coef`` as a hit, so in the full build it uses the
       witness cache and can hit, merge or make a 64-byte read, while
       ``COEF_MISSES`` counts it as a miss. The specification says that an
       entry whose table coefficient missed reads its own element with
       ``ARSIZE`` 5 and is never a hit or a merge. One job of 864 entries
       showed ``COEF_MISSES`` 318 against ``WIT_READS`` 296.
     - low
     - The specification now counts such an entry as a coefficient hit
       that carries its value and may use the witness cache, and the own
       read covers only entries counted in ``COEF_MISSES``. The miss event
       of ``ksv_coef`` leaves out the bypass. The outputs were correct
       before and did not change.
     - The top-level tests ``top_full_coef_bypass_counters`` and
       ``top_lite_coef_bypass_counters``. The unit test
       ``coef_bypass_sweep`` counts the miss events of each lookup around
       the return.
     - All pass. The same job now counts 290 misses against 296 reads
       in the full build.
   * - RV2
     - The ring holds rows 0 to 255 with row 256 offered. A witness SLVERR
       for row 10 returns after 2,000 cycles, or for row 200 with stream B
       held so that the head stays near row 36. The kill lands while the
       head row is below it.
     - none
     - None needed. ``ksv_acc`` takes and drops the offered open, and the
       rows below the kill and the next job are correct.
     - The top-level tests ``top_*_ring_kill_late``,
       ``top_*_ring_kill_hold``, ``top_*_ring_kill_pointer_ahead`` and
       ``top_*_ring_hold_pointer_ahead`` in both builds.
     - All pass.
   * - RV3
     - A table fill and the witness read of the same entry return in either
       order, with all 256 tags waiting on fills and all 16 fill registers
       busy.
     - none
     - None needed. The buffer check with the compare against the arriving
       result (DR14) orders the two, and a fill is issued when its register
       is taken, without waiting for a tag.
     - The top-level tests ``top_full_fill_wait`` and ``top_lite_fill_wait``
       (tags full for 748 and 569 cycles), and ``top_*_coef_miss_stress``
       for the fill-first order.
     - All pass.
   * - RV4
     - An abort, or a witness DECERR on a pending entry in row 100, while
       fills of 800 to 1,600 cycles are outstanding.
     - none
     - None needed. A kill never frees a fill register, and the job waits
       until ``ksv_coef`` is idle.
     - The top-level tests ``top_full_abort_slow_fills`` and
       ``top_lite_abort_slow_fills``, and job 3 of ``top_*_fill_wait``.
     - All pass.
   * - RV5
     - A second miss on the same index joins the open register, or is
       served from it after its return, and a second fill into the same set
       picks its way when it writes.
     - none
     - None needed. The hold count, and the rule that a register stays busy
       while a lookup in the last two stages carries its index, cover it.
     - Job 1 of ``top_*_fill_wait`` (19,500 joins) and
       ``top_*_coef_miss_stress``.
     - All pass.
   * - RV6
     - A 20,000-entry row of pending entries wakes about 40 tags per fill
       and keeps them queued for 40,000 cycles, so a lowest-first pick
       could starve a high tag.
     - none
     - None needed. The free-tag pick is lowest-first, which cannot starve
       a request, and woken tags are served round-robin.
     - The top-level tests ``top_full_woken_stream`` and
       ``top_lite_woken_stream``, with the wait bound of the fill checks
       bound in, and the formal run ``tags:fill``.
     - All pass.

The reading also recomputed the budgets at 200 cycles of latency. About 184
of the 256 tags are in flight at the mixed-coefficient target, and all of
them at the table-only target, where ``ksv_mont`` sets the rate. The ring
holds about 82 busy rows with one entry per row in each matrix, 21 with four
per row, and about 247 with one entry in A only (0.912 measured). At the
table-only target about 8 of the 16 fill registers are busy.

NTT engine
----------

The plan of the NTT engine was reviewed before its design, by one reviewer
with only the requirements and the plan. The pass decomposition was checked
on N = 2^5 with a tile of 2^3 (passes of 2, 2 and 1 stages). DR15 to DR17
are its findings. DR18 to DR32 were found later, while the specification
and the unit contracts were written and the units were designed and tested,
and the documents were fixed before the units were finished.

.. list-table::
   :header-rows: 1
   :widths: 5 25 7 25 24 14

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - result
   * - DR15
     - T = 3, N = 2^5, so three passes of 2, 2 and 1 stages. Row (k_0, k_1)
       of the last pass sits at offset 8 k_0 + 2 k_1, so a tile of four rows
       with consecutive k_0 is not one run. Reading four contiguous rows
       scatters the outputs to X[0, 4, 8, 12].
     - medium
     - A last-pass load is B segments of N_(P-1) elements at a stride of
       R_1 elements, one run only with two passes.
     - ``ntt_test_k11`` to ``ntt_test_k16`` (three and four passes at
       TileLog 6), with the memory model failing any burst outside the
       vector's regions, and ``ntt_seq_sweep`` (every command of every k
       against the specification's tables).
     - Every test passes (``make test``).
   * - DR16
     - k = 12, V = 8. Tile 3 is in the lanes and the last beat of tile 4
       returns SLVERR. Both ports are quiet, so the record is written and
       the next job (another modulus) rebuilds the twiddle table under
       tile 3, whose products are then stored into the old destination.
     - medium
     - At the first event every tile loading or in the lanes is abandoned
       and never stored. The job ends only when both ports are quiet and
       the lanes, the scale and twiddle units and the three buffers are
       empty.
     - ``ntt_test_dr16_lanes`` and ``ntt_ship_dr16_lanes`` (a read error
       with a tile in the lanes, then at once a job on another modulus,
       with the memory model failing any write to the first job's regions
       after its record), and the abandon tests of every unit.
     - Every test passes (``make test``).
   * - DR17
     - V = 1, k = 12. The last AW and W leave at t, the response returns at
       t + 200 and software aborts at t + 100. The record would report a
       first tile not stored that does not exist. Events in one cycle had
       no rank.
     - medium
     - An abort after the job's last AW handshake is ignored. Events in
       one cycle rank by (pass, vector), then read before write, then
       errors before an abort. Only the first event is recorded.
     - ``ntt_test_abort_last_aw``, ``ntt_test_abort_last_aw_single``,
       ``ntt_test_abort_last_b``, ``ntt_test_abort_last_b_werr``,
       ``ntt_test_same_cycle_read``, ``ntt_test_same_cycle_write``,
       ``ntt_seq_abort_last`` and ``ntt_seq_rank``.
     - Every test passes (``make test``).
   * - B3
     - A coset job's pass 0 needs two factor products per element, so at
       m = 8 the scale and twiddle streams are just short of the compute
       time. The load and store rates halve when a factor is on.
     - low
     - The coset target runs one pass (k = 12). The two-pass coset rate is
       measured and reported without a threshold.
     - ``ntt_ship_perf_coset``, ``ntt_ship_perf_coset_two_pass``,
       ``ntt_load_rate_factor`` and ``ntt_store_rate_factor``.
     - Every test passes. The coset rate is 1.832 and the two-pass coset
       rate 1.886 butterflies per cycle (``make test``).
   * - DR18
     - An abort whose abort cycle is the record cycle of job A is delayed a
       cycle for ranking and reaches job B, which starts next with the
       same id and ends ABORTED.
     - medium
     - The abort window ends the cycle before the record, and the
       sequencer drops an abort that arrives in or after the record cycle.
     - ``ntt_seq_abort_end`` (aborts from the last response to past the
       record, with the next job queued).
     - Every test passes (``make test``).
   * - DR19
     - The last B of a job returns SLVERR. A record written on the last
       acknowledgement could go out before the event, which arrives a
       cycle later, and report OK.
     - medium
     - For every job the record waits until every unit has been idle for
       two cycles after the last acknowledgement.
     - ``ntt_test_abort_last_b_werr`` and ``ntt_seq_events``.
     - Every test passes (``make test``).
   * - DR20
     - Under abandon the store holds beats of an unraised burst and an
       element that waits in the scale unit for a factor the twiddle unit
       has dropped, so it never goes idle and the record hangs. A beat FIFO
       below 16 beats could never raise a 16-beat AW.
     - medium
     - Under abandon the store stops reading its buffer and drops the beats
       of unraised bursts and the elements it still expects, and the scale
       unit drops the waiting inputs of both sides. The beat FIFO holds 64
       beats.
     - ``ntt_store_abandon_partial``, ``ntt_store_abandon``,
       ``ntt_scale_w256_abandon``, ``ntt_scale_w64_abandon`` and
       ``ntt_load_abandon``.
     - Every test passes (``make test``).
   * - DR21
     - While one tile ends and the next begins, two buffers are in one
       phase, so routing an access by phase writes a tile's tail into the
       next buffer. Scaled results of one tile and direct beats of the
       next can meet, three writes on a two-element port.
     - medium
     - Every port group names its buffer, and the tile unit checks that
       buffer's phase. The load gives the scaled results the write port
       and holds the direct beat.
     - ``ntt_load_overlap``, ``ntt_load_test_overlap`` and the
       ``ksv_ntt_tile_*_ports`` tests.
     - Every test passes (``make test``).
   * - DR22
     - The B error of burst 50 and the address error of burst 64 of one
       vector fall in one cycle, and no rule ranked them.
     - medium
     - On either side the response error of a raised burst ranks before
       the address error of a burst not yet raised.
     - ``ntt_store_rank``, ``ntt_load_rank`` and their test-configuration
       copies.
     - Every test passes (``make test``).
   * - DR23
     - A flush in the cycle the head job is handed over, a push to a full
       queue as a job starts, a pop of an empty queue as a record arrives
       and a context write in the record cycle had no outcome.
     - medium
     - Refusals and the flush act on the state of the setup cycle. The job
       handed over in the cycle of a flush runs.
     - ``ntt_test_flush_start``, ``ntt_test_push_full`` and
       ``ntt_test_record_meet`` (each request in every cycle around the
       hand-over or the record, found from ``STATUS`` reads),
       ``ntt_test_regs`` and ``ntt_test_enable_flush``.
     - Every test passes (``make test``).
   * - DR24
     - The store's ``aw_done`` had no timing, so the sequencer could not
       tell whether the last AW handshake was before the abort cycle.
     - low
     - ``aw_done`` follows the handshake by exactly one cycle, like the
       events.
     - ``ntt_seq_abort_last`` and ``ntt_test_abort_last_aw``.
     - Every test passes (``make test``).
   * - DR25
     - The descriptor's context field has two bits, so at four contexts
       the context check can never fire.
     - low
     - None in the RTL. The specification says the check fires only in a
       configuration of fewer than four contexts, and that the registers of
       an absent context are unmapped.
     - ``ntt_ctx2_jobs`` and ``ntt_ctx2_regs`` in a build of two contexts
       (jobs on contexts 2 and 3 among good jobs, and the absent contexts'
       registers), and ``ntt_seq_bad`` for the other descriptor faults.
     - Every test passes (``make test``).
   * - DR26
     - The unused columns of the last single-pass tile hold stale data,
       possibly at or above p, which a result assertion could trip on.
     - low
     - Every assertion on a result below p is gated by its inputs being
       below p.
     - The ``ntt_bfly_*_padding`` tests of the lane testbench, and the
       batch tests ``ntt_test_batch_k3`` and ``ntt_test_batch_3000``.
     - Every test passes (``make test``).
   * - DR27
     - The two factor streams share one multiplier. A full load stream
       could stall it and starve the store stream, whose buffer the next
       load waits for.
     - low
     - Each stream reserves its own output space before a product enters,
       and a factor command goes out with its transfer command.
     - ``ntt_twiddle_t6_w64_l2_factors_tight`` (random ready on both
       streams) and ``ntt_seq_sweep``.
     - Every test passes (``make test``).
   * - DR28
     - One twiddle copy per lane makes the table 1 Mbit, not 512 kbit,
       and nothing checked that the largest k of a configuration fits four
       passes.
     - low
     - The budget says so (``ntt_microarchitecture.rst``), and the
       sequencer stops elaboration when the split needs more passes than
       ``MaxPasses``.
     - ``make elab-stops``, which elaborates the sequencer of the shipped
       configuration at MaxLog 45 (five passes) and 44 (four), and
       ``make lint`` and ``make elab`` on both configurations.
     - ``make elab-stops`` passes. slang stops at MaxLog 45 with
       "MaxLog 45 needs more than 4 passes" and elaborates at 44.
       ``make lint`` and ``make elab`` pass.
   * - DR29
     - The store offered W only after the AW handshake. A subordinate that
       holds AWREADY until it sees WVALID, as AXI4 allows, then never takes
       either, and the job hangs.
     - high
     - W is offered from the cycle in which its AW is raised and never
       waits for AWREADY.
     - ``ntt_store_aw_after_w`` and ``ntt_store_aw_stall`` in the store's
       unit test, and ``ntt_test_aw_wait_first``, ``ntt_test_aw_wait_all``
       and ``ntt_ship_aw_wait_all`` against a memory that holds AWREADY for
       the first or every W beat.
     - Every test passes (``make test``).
   * - DR30
     - A one-beat burst whose beat was pushed into the store's beat FIFO two
       cycles earlier had its AW raised a cycle before the beat reached the
       FIFO output, against the rule that W beats are offered from the AW's
       cycle.
     - low
     - The store counts a beat as available for an AW one cycle after its
       push, and ``p_w_before_aw_ready`` now requires WVALID in the AW's
       first cycle.
     - ``ntt_store_w_first`` and ``ntt_store_test_w_first`` (the first W
       beat in the AW's cycle), written from the specification.
     - Every test passes (``make test``).
   * - DR31
     - In the cycle of the lanes' last ``done``, which comes after the
       tile's last write, the sequencer still counted the tile as held, so
       ``TILE_WAITS`` missed one cycle of every gap in the lanes' work.
     - low
     - The sequencer counts a tile as held up to the cycle before its
       ``done``, and the unit contract states the rule.
     - ``ntt_seq_tile_wait``, ``ntt_seq_tile_wait_done`` and
       ``ntt_seq_shipped_tile_wait`` check the tile-wait event in every
       cycle of every job, written from the unit documents.
     - Every test passes (``make test``).
   * - DR32
     - ``wlast_o`` compared the store's beat count with the head of the
       burst-length FIFO, whose storage has no reset, so it was unknown
       after reset while ``wvalid_o`` was low.
     - low
     - ``w_last`` is gated by the FIFO's valid, which every W handshake
       already needs.
     - The gate-level reset test of ``make gl BUILD=ntt_test``, which
       failed on ``wlast_o`` before the change.
     - ``make gl BUILD=ntt_test`` passes.
