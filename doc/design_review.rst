Design review
=============

The architecture was reviewed before design work began, by reviewers who had
only the requirements and the plan. They worked concrete cases through the
plan and reported the faults below, each with a failing case. The plan was
fixed before the RTL was written. A second reading of the plan against the
requirements, after the RTL was written, found DR10 to DR12. When a table
miss stopped parking its entry and the ring grew to 256 rows, the changed
plan was read once more, which found DR13 and DR14. The last column
names the tests and runs that cover each finding, with the result of each
when it was last run on the current RTL, by ``make test`` (every test on its
own seed) and by ``make model``. A rate is given with the target that its
test checks.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - A witness-cache lookup reads line 700 as pending one cycle before its
       primary tag returns. The primary dispatches and is freed with no
       waiter on record, and the lookup then links to the freed tag, so it
       reads another entry's element or never becomes ready. ksv_coef has
       the same race on a fill register.
     - high
     - Returns, frees and earlier lookups are writers inside the lookup
       bypass. A link is counted when the state is read. A primary or fill
       register is freed only when no waiter and no lookup in flight holds
       it.
     - ``make model`` (``gather_pipe``, no error or deadlock in 513,601
       states), the unit tests ``gather_cache_starve`` and ``coef_fill_race``
       (pass), and the top-level tests ``top_full_dr1_return_race_50``,
       ``top_full_dr1_return_race_143`` and their lite copies (pass)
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
     - ``make model`` (``gather_msg``, no error or deadlock in 983,816
       states), the unit tests ``gather_cache_dr2`` and ``gather_lite_dr2``
       (pass) and the top-level tests ``top_full_dr2_kill_waiter`` and
       ``top_lite_dr2_kill_waiter`` (pass)
   * - DR3
     - Job 1 (255-bit modulus) ends on an error in row 500 and leaves rows
       500 to 627 open. Job 2 (64-bit modulus) opens row 116 in slot 116 and
       adds to job 1's partial sum.
     - high
     - Opening a slot clears all of its state.
     - the unit test ``acc_kill_then_new_modulus``, the top-level tests
       ``top_full_dr3_error_new_modulus`` and ``top_lite_dr3_error_new_modulus``,
       and ``tb_selftest_dr3`` for the memory and reference models on the
       same case (pass)
   * - DR4
     - With the check enabled, an error at row 0 means no row is released,
       and a checker that waits for row N - 1 never finishes. N = 0 hangs
       the same way.
     - high
     - The checker is done when it has checked every row below
       min(kill_row, N), and it joins the idle condition.
     - the top-level tests ``top_full_dr4_check_kill`` (error at row 0 with
       the check enabled) and ``top_full_rows_zero`` (N = 0 with the check
       enabled), both pass. Their lite copies ``top_lite_dr4_check_kill``
       and ``top_lite_rows_zero`` run the same jobs without a checker and
       pass.
   * - DR5
     - On banded rows a cache of 2,048 one-element lines hits about 89.5%,
       below the 90% target, because merges count as misses.
     - high
     - 1,024 lines of 64 bytes filled by one beat, with a 32-byte read when
       the second element lies past the witness end.
     - the top-level test ``top_full_perf_banded_cache`` (94.0% hits against
       90%, and 0.973 nonzeros per cycle against 0.95, pass)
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
     - the unit test ``coef_stride_1024`` (no misses after warm-up, pass),
       the top-level tests ``top_full_dr6_table_stride`` and
       ``top_lite_dr6_table_stride`` (pass), and the performance tests
       ``top_full_perf_mixed`` and ``top_lite_perf_mixed`` (0.977 nonzeros per
       cycle against 0.85, pass) and ``top_full_perf_table_only`` and
       ``top_lite_perf_table_only`` (0.494 against 0.45, pass)
   * - DR7
     - A return write and a hit copy land in one witness RAM bank in the same
       cycle with RREADY tied high, so one write is lost. The two dispatch
       reads collide the same way.
     - high
     - A hit takes no tag and goes through a hit FIFO of its path. The
       witness and context RAMs have two 1R1W copies, one per dispatcher,
       which every write updates.
     - the top-level tests ``top_full_dr7_banded_returns`` and
       ``top_lite_dr7_banded_returns`` (pass). The port assertions on the
       witness and context RAMs of ``ksv_gather`` are active in every
       top-level test, and none fired in these runs.
   * - DR8
     - A standard-domain job of one-entry rows with the check enabled needs
       MontMul(Az, Bz) and MontMul(Cz, 1) per row, 4 cycles of the checker's
       multiplier for a row every 3 cycles.
     - medium
     - The checker's accumulator is preloaded with p - Cz, so one product
       per row gives zero exactly when the row is satisfied.
     - the top-level test ``top_full_dr8_standard_checker`` (0.934 nonzeros
       per cycle with the check on and 0.939 with it off, against the test's
       0.75, pass), ``top_full_check_fail`` and ``top_lite_check_fail``, and
       the unit tests ``out_check_mont`` and ``out_check_std`` (pass)
   * - DR9
     - The first row needs a pointer, entry, table and witness read in series
       (about 880 cycles), and 512 cold table misses cost about 8,000 cycles
       with 8 fill registers.
     - medium
     - 16 fill registers and a 64-entry miss buffer, and the budget counts
       both. Since a miss no longer parks its entry, the entry's witness
       read overlaps the fill, so the first row waits for the later of the
       two rather than both in series.
     - the performance tests, which count each job from its push to its
       completion interrupt. ``perf_mixed`` (0.983), ``perf_table_only``
       (0.494), ``rate_long_row`` (0.966), ``rate_wide_rows`` (0.966),
       ``rate_one_entry`` at 300 cycles (0.758 full, 0.757 lite, against
       0.75) and ``rate_one_entry_200`` (0.933) pass in both builds, and
       ``top_full_perf_mixed_varied`` (0.898),
       ``top_full_rate_long_row_window`` (0.970) and
       ``top_full_rate_wide_rows_window`` (0.967) pass. ``rate_one_a_200``
       (0.912 against 0.85) passes in both builds. It gave 0.813 while the
       open queue of ``ksv_struct`` held 256 rows, because rows then opened
       in the 256-row ring before their entries had landed.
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
     - the unit test ``gather_cache_merge_half`` (both orders, both paths,
       a 32-byte read at the witness end, a line replaced before the
       waiter's dispatch) and the top-level test ``top_full_line_race``
       (pass). A copy with the return writing only its own element failed
       ``gather_cache_merge_half`` when the finding was checked. That copy
       is not among the mutants of ``make mutants`` and was not run again.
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
     - the unit test ``gather_cache_miss_stream`` (one lookup per cycle with
       a return in almost every cycle) and the top-level test
       ``top_full_perf_mixed`` (0.977 nonzeros per cycle, pass). A copy with
       the allocation waiting for a free write port dropped the unit test to
       0.52 lookups per cycle when the finding was checked. That copy is not
       among the mutants of ``make mutants`` and was not run again.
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
     - the top-level tests ``top_full_abort_released``,
       ``top_full_abort_other_id``, ``top_full_abort_at_job_end``,
       ``top_full_abort_drain`` and their lite copies, and the unit tests
       ``regs_abort``, ``acc_abort`` and ``out_abort`` (pass)

Fill overlap and the 256-row ring
---------------------------------

One entry per row in A, B and C at 300 cycles of latency ran at 0.58
nonzeros per cycle, because a table miss parked its entry until the fill
returned and the row then waited for its witness read as well. The plan was
changed so that a missed entry leaves ``ksv_coef`` at once with its fill
number and generation, its witness read overlaps the fill, and the ring of
open rows grew from 128 to 256. The changed plan was read once more, and the
fill protocol was model-checked (``fill_msg``) before the RTL was trusted.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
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
     - the unit tests ``coef_dr13_slverr`` and ``coef_dr13_decerr``, the
       top-level tests ``top_full_coef_miss_stress`` and
       ``top_lite_coef_miss_stress``, in which the failing fill's beat goes
       out with all 256 witness reads outstanding and the allocating entry's
       element unread, and ``make model`` (``fill_msg``, a cover of the
       case). All pass.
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
     - ``make model`` (``fill_msg``, no error or deadlock in 1,699,848
       states, and a copy without the bypass deadlocks), the unit tests
       ``gather_cache_fill_window`` and ``gather_lite_fill_window``, which
       land the fill in each cycle around a return, and the formal run
       ``tags:fill`` (``p_wait_before_fill``, unbounded). All pass.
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
     - ``make model`` (``fill_msg``), the ``ksv_coef`` assertion that a
       register's result is sent before it is freed, and the ``ksv_gather``
       assertion that a result arrives only when no entry of the previous
       allocation is left. All pass.

Findings of the tests at the edges of the specification
-------------------------------------------------------

The top-level tests added at the edges of the specification found one
fault in the RTL, which is fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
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
     - fixed. ``ksv_regs`` clears the base bits below each alignment when
       it stages a job, so no unit sees them.
     - ``top_full_unaligned_bases`` and ``top_lite_unaligned_bases`` (pass,
       ``make test``)
