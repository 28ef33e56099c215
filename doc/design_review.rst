Design review
=============

The architecture was reviewed before design work began, by reviewers who had
only the requirements and the plan. They worked concrete cases through the
plan and reported the faults below, each with a failing case. The plan was
fixed before the RTL was written. A second reading of the plan against the
requirements, after the RTL was written, found DR10 to DR12. The last column
names the tests and runs that cover each finding, with their result in the
last full run of ``make test`` and ``make model``.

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
     - ``make model`` (``gather_pipe``, no error or deadlock), the unit tests
       ``gather_cache_starve`` and ``coef_fill_race``, and the top-level tests
       ``top_full_dr1_return_race_50`` and ``top_full_dr1_return_race_143``
       (pass)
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
     - ``make model`` (``gather_msg``, no error or deadlock), the unit test
       ``gather_cache_dr2`` and the top-level tests ``top_full_dr2_kill_waiter``
       and ``top_lite_dr2_kill_waiter`` (pass)
   * - DR3
     - Job 1 (255-bit modulus) ends on an error in row 500 and leaves rows
       500 to 627 open. Job 2 (64-bit modulus) opens row 116 in slot 116 and
       adds to job 1's partial sum.
     - high
     - Opening a slot clears all of its state.
     - the unit test ``acc_kill_then_new_modulus`` and the top-level tests
       ``top_full_dr3_error_new_modulus`` and ``top_lite_dr3_error_new_modulus``
       (pass)
   * - DR4
     - With the check enabled, an error at row 0 means no row is released,
       and a checker that waits for row N - 1 never finishes. N = 0 hangs
       the same way.
     - high
     - The checker is done when it has checked every row below
       min(kill_row, N), and it joins the idle condition.
     - the top-level tests ``top_full_dr4_check_kill`` (error at row 0 with
       the check enabled) and ``top_full_rows_zero`` (N = 0) (pass)
   * - DR5
     - On banded rows a cache of 2,048 one-element lines hits about 89.5%,
       below the 90% target, because merges count as misses.
     - high
     - 1,024 lines of 64 bytes filled by one beat, with a 32-byte read when
       the second element lies past the witness end.
     - the top-level test ``top_full_perf_banded_cache`` (94.0% hits, pass)
   * - DR6
     - 512 table values at random indices of a 2^20-entry table miss 21% in a
       direct-mapped cache, and eight fill registers cap the mixed workload
       near 0.65 nonzeros per cycle. A stride of 1,024 maps every value to
       one line.
     - high
     - 4 ways of 256 sets with an XOR-folded set index and pseudo-LRU, 16
       fill registers and a 64-entry miss buffer.
     - the unit test ``coef_stride_1024`` (no misses after warm-up), the
       top-level test ``top_full_dr6_table_stride`` and the performance tests
       ``top_full_perf_mixed`` and ``top_full_perf_table_only`` (pass)
   * - DR7
     - A return write and a hit copy land in one witness RAM bank in the same
       cycle with RREADY tied high, so one write is lost. The two dispatch
       reads collide the same way.
     - high
     - A hit takes no tag and goes through a hit FIFO of its path. The
       witness and context RAMs have two 1R1W copies, one per dispatcher,
       which every write updates.
     - the top-level test ``top_full_dr7_banded_returns`` and the port
       assertions on the witness and context RAMs of ``ksv_gather`` (pass)
   * - DR8
     - A standard-domain job of one-entry rows with the check enabled needs
       MontMul(Az, Bz) and MontMul(Cz, 1) per row, 4 cycles of the checker's
       multiplier for a row every 3 cycles.
     - medium
     - The checker's accumulator is preloaded with p - Cz, so one product
       per row gives zero exactly when the row is satisfied.
     - the top-level test ``top_full_dr8_standard_checker`` (0.918 nonzeros
       per cycle with the check on, pass), ``top_full_check_fail`` and the unit
       tests ``out_check_mont`` and ``out_check_std`` (pass)
   * - DR9
     - The first row needs a pointer, entry, table and witness read in series
       (about 880 cycles), and 512 cold table misses cost about 8,000 cycles
       with 8 fill registers.
     - medium
     - 16 fill registers and a 64-entry miss buffer, and the budget counts
       both.
     - the performance tests, which count each job from its push to its
       completion (pass)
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
       (pass). With the return writing only its own element, on a copy,
       ``gather_cache_merge_half`` fails.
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
       ``top_full_perf_mixed`` (pass). With the allocation waiting for a
       free write port, on a copy, the unit test drops to 0.52 lookups per
       cycle and fails.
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
       ``top_full_abort_drain`` and their lite copies, and the unit tests of
       ``ksv_regs`` and ``ksv_acc`` for the abort
