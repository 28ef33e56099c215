Verification
============

We check the engine by simulation in Verilator, by SymbiYosys proofs at
reduced sizes (``doc/formal.rst``) and by mutation of the RTL. Every
simulation is a self-checking SystemVerilog testbench. Expected values come
from a transaction-level reference model with wide integers, from wide
integer arithmetic in a unit testbench, or from galois, and never from the
design. Matrices and jobs for the top level are built in Python with SciPy
CSR structures by ``dv/gen/build_case.py``.

Testbenches
-----------

Each testbench has a manifest (``tests.txt``) in its folder that names its
builds and tests. ``dv/run_tests.py`` reads every manifest, builds each
testbench once per build and runs its tests. A test passes when the
simulation exits 0 and prints ``TEST PASSED``. Assertions are on in every
build, and every simulation starts from random initial register values
(``+verilator+rand+reset+2``).

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - testbench
     - builds
     - checks
   * - ``dv/top``
     - ``top_full``, ``top_lite``
     - ``ksv_top`` against the reference model, with the AXI4 memory (50 to
       300 cycles, any return order, injected SLVERR, DECERR and EXOKAY), the APB host
       and stream sinks with random backpressure. Every row of every stream,
       each completion record, the checker result, the interrupt line and the
       performance counters are compared with the model
   * - ``dv/top`` self-test
     - ``tb_selftest``
     - the memory model and the reference model alone, on cases that the
       top-level tests use
   * - ``dv/unit/ksv_regs``
     - full, lite, 2 contexts
     - register access, queues, sequencing and kill row, see ``doc/ksv_regs.rst``
   * - ``dv/unit/ksv_struct``
     - 16 slots, the layout configuration (8 slots, 128-bit beat), a
       256-bit beat
     - pointer and entry fetch, row interleave, errors, see ``doc/ksv_struct.rst``
   * - ``dv/unit/ksv_coef``
     - 1,024 lines, 128 lines, 64-bit elements, the layout configuration
     - coefficient cache, fill registers and their results and releases, see ``doc/ksv_coef.rst``
   * - ``dv/unit/ksv_gather``
     - with and without the witness cache, and the layout fields (64 tags,
       33-bit elements) on the layout's 128-bit beat and on the 512-bit beat
     - tags, witness cache, dispatch, see ``doc/ksv_gather.rst``
   * - ``dv/unit/coef_gather``
     - with and without the witness cache
     - ``ksv_coef`` and ``ksv_gather`` joined at the fill interface, replaying
       the fill model's reuse counterexample, see ``doc/models.rst``
   * - ``dv/unit/ksv_mont``
     - 256, 96, 64 and 32 bits
     - Montgomery products, see ``doc/ksv_mont.rst``
   * - ``dv/unit/ksv_small``
     - 256, 64 and 48 bits
     - small products and Barrett reduction, see ``doc/ksv_small.rst``
   * - ``dv/unit/ksv_modadd``
     - 256-bit and 64-bit
     - the modular adder against wide integers and galois
   * - ``dv/unit/ksv_acc``
     - 256 and 8 open rows, the layout configuration, ``ksv_acc_lanes``
       alone
     - lanes, merges, release order, kill and abort, see ``doc/ksv_acc.rst``
   * - ``dv/unit/ksv_out``
     - full, lite, and both at 64 entries and 32 bits
     - streams, shared admission and the checker, see ``doc/ksv_out.rst``
   * - ``dv/unit/ksv_ram``
     - one
     - the RAM wrappers at every depth, width and kind that the two builds
       use, against a reference array, at one access per port and cycle
   * - ``dv/unit/formal``
     - ``fv_tags``, ``fv_rows``
     - the formal harnesses under random stimulus, with their assumptions
       checked as assertions

Top-level testbench
~~~~~~~~~~~~~~~~~~~

The case file of a top-level test names a flow. The main initial block of
``ksv_tb_top`` loads the case, resets the engine and calls that flow's task
(``flow_<name>``) from one ``case`` statement. A flow is a module task built
from the helper tasks, such as ``reg_write``, ``push_job``, ``wait_records``,
``pop_record`` and ``check_job``. A new flow is one more task and one more
line in that ``case`` statement.

Verilator inlines a task into every place that calls it, and a task that
waits on a clock becomes part of a C++ coroutine, which
``--output-split-cfuncs`` cannot split. With every flow and helper inlined,
the main initial block was one C++ function of 169,000 lines, and gcc spent
most of the build on it. We therefore keep every task out of line, by this
rule:

- Every task of the top-level testbench, in ``ksv_tb_top.sv`` and in every
  file it includes, has ``/*verilator no_inline_task*/`` as the first line
  of its body, before its declarations. So does every function with a loop.
- Short functions without a loop may stay inline.

Tasks out of line read and write the module's variables, which Verilator
reports as IMPURE. The warning is turned off in ``ksv_tb_top``. That such
accesses simulate correctly rests on the suite passing with unchanged
results after the change and on small examples, not on the tool's
documentation. Each task is then its own C++ function, and the
largest testbench function has about 1,300 lines.

The flows that time a job (``perf_job``, ``abort_end`` and ``counted_job``)
read ``irq_rise_cycle``, the rising edge at which ``irq_o`` was first
sampled high. The monitor latches it on the falling edge before that rising
edge, so a flow that resumes on the rising edge after its last APB
transfer reads the rise of its own job even when its poll ends one cycle
after the record. A value written on the rising edge itself would still
hold the job before. A check on every rising edge fails the test when
``irq_o`` is sampled high after a low sample and ``irq_rise_cycle`` has not
changed. In a copy of the testbench whose monitor wrote the value on the
rising edge, this check failed on every rise of ``irq_o`` in
``top_full_regs_irq`` and ``top_full_regs_counters``.

The drain of reads at the end of a job is checked at the AXI ports. For
every job the case builder writes the byte ranges of its row pointers,
entries, witness and table, and the testbench fails a case in which two
jobs share memory. Each read accepted on either port is given to the job
whose ranges it touches, and a read that touches no job's ranges fails. A
job's reads have all returned when its record is written, and the next job
leaves the job queue in the cycle after the record at the earliest. The
testbench therefore fails when a read of one job is accepted while a read
of another job is in flight, including a read accepted in the cycle of the
other job's last beat. Once a flow has seen a record, no read of its job may be in
flight. ``expect_drained`` checks this right after the poll that saw the
record, and ``check_job`` checks it again for every job.

The record sets ``IRQ_STATUS.DONE``, so where ``DONE`` is enabled and clear
when a job is pushed, the first rise of ``irq_o`` after the push follows
that job's record. There every read of the job must have returned its last
beat before the cycle that first samples ``irq_o`` high. This check runs in
the performance tests, in ``regs_counters``, for the first job of each
``abort_end`` pair and for job 0 of each ``iface_flush_edge`` pair.

Two cases escape these checks:

- The record's cycle is not visible at any port, and records are polled
  every 16 cycles. A read of the finished job whose last beat arrives after
  the record but before the poll sees it is caught only when the next job
  issues a read before that beat, or, in the flows above, when the beat
  arrives no earlier than the rise of ``irq_o``. The specification does not
  give the cycles from the record to that rise.
- Two runs of the same job read the same memory, so their reads cannot be
  told apart when one run directly follows the other. Only
  ``iface_flush_edge`` does this, when a flush removes job 1 and job 0 runs
  again.

``OUT_STALLS`` is checked against the streams. The testbench logs every
cycle in which at least one stream holds ``tvalid`` high with ``tready``
low, once, under the position on its stream of the row that the first
stalled stream offers. The rows of a job leave before its record, and the
next job leaves the job queue after the record, so two jobs never share the
streams in time and the position tells the job. The counter is cleared at
the end of the cycle after the next job leaves the job queue, so it is
compared with the logged cycles of a job's rows only where it can
still be read, and it must then be equal:

- after every job that runs alone, which covers ``run_one`` and most flows,
  including the held streams of ``hold_stream`` and the abort flows;
- after the last job of a queued run and the second job of each
  ``abort_end`` pair;
- in ``regs_counters`` and in every performance test.

Outside ``regs_counters``, which runs each job alone, ``STATUS`` must show
no job running and exactly one record waiting before the counter is read,
or the test fails. Jobs with a successor already queued are not checked.

The memory self-test ``tb_selftest_odd`` runs on a case of four rows, whose
image has too few adjacent lines for bursts of several beats. Its
``+burst_lines=64`` adds 64 lines of random data in 1 KiB-aligned blocks
above the image, so bursts of up to 16 beats meet on the R channel. Every
self-test fails when no beat interleaves with an unfinished burst, and the
data of every beat is compared with the image.

Reference model
---------------

The top-level model computes each job from the memory image and the
descriptor as written to the registers, by these rules:

- EXOKAY counts as success, SLVERR and DECERR as errors.
- The address bits below each base's alignment are cleared before use.
- Every cause in an entry is a cause of its row, so an entry with a table
  index and a column both out of range accepts either status.
- The model can stop at a row limit. After an abort the limit is the highest
  row the abort can report, so a job of 2^32 - 1 rows is checked on the rows
  below that bound only.

On a case of up to 40,000 nonzeros, other than ``rows_max``, the case
builder also computes every job's status, rows, sums and check result in
its own field model and writes them to ``expect.txt``. It uses galois for
the BLS12-381 scalar field and the prime 2^64 - 59, and Python integers for
other moduli. Before the design runs, ``cross_check_model`` compares the
reference model with these results and fails the test on any difference.

Memory model
------------

The AXI4 memory of the top-level testbench (``dv/tb/ksv_tb_axi_mem.sv``)
checks every AR request against the read shapes of the specification and
against the memory image, which holds exactly the data a job may read.

In the full build a 32-byte witness read (``ARSIZE`` 5) is accepted in three
cases only:

- the other element of its beat lies at or past ``witness_len``,
- its cache line (column bits 10:1) was busy with a read of other columns,
  counted as busy until 1,024 cycles after that read returned,
- an entry of the same job with a table coefficient below ``table_len``
  names the column.

The last case covers an entry whose table coefficient missed, because such an
entry reads its own element without the witness cache. The ports do not show
which lookups missed, so any table entry of the job allows the read, and a
32-byte read for an entry whose coefficient hit the cache is not caught. The
job is found from the witness address, and its entries are walked in the
image once, at its first read that needs the walk.

Every failed table beat is printed with the witness reads outstanding on port
1 and whether the element of the job's first entry naming that index has been
read. With the knob ``fill_error_busy`` at N, port 0 holds back the first
failed table read of each job that the bit mask ``fill_error_jobs`` selects
until N witness reads are outstanding, and port 1 returns no data while such a
read waits with N outstanding. The beat must then find N reads outstanding and
that element not yet read, or the test fails. A read held for 20,000 cycles is
answered anyway and fails the same check. Holding a read is only extra latency,
which AXI allows.

Top-level test groups
---------------------

A top-level test runs in the full and in the lite build under the same
name after its ``top_full_`` or ``top_lite_`` prefix. Six run in the full
build only: ``perf_banded_cache``, ``perf_mixed_varied``, ``line_race``,
``rate_long_row_window``, ``rate_wide_rows_window`` and
``errors_last_beat``. The case builder's own seed is fixed in the manifest
for each test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - tests
     - what they check
   * - ``basic``, ``case_*``, ``modulus_64``, ``modulus_255``
     - results of small jobs, the committed cases in ``dv/tests/cases`` and
       the extremes of the modulus range
   * - ``empty_matrices``, ``dup_column``, ``long_row``, ``neg_one_zero``
     - the corner cases of the requirements: empty matrices, a duplicated
       column in one row, a row longer than all 256 tags, -1 against a zero
       element
   * - ``errors_row0``, ``errors_mid``, ``errors_last``, ``two_errors``,
       ``errors_last_beat``
     - every error kind at row 0, in mid-job and on the last row, the status
       and row of the record, the rows emitted before the error. In
       ``errors_last_beat`` the entry beat with the DECERR holds only the
       last row's entries
   * - ``errors_queued``
     - every error kind in mid-job with each job queued behind the one
       before, so that each job ends early with reads in flight and the next
       one is ready to leave the job queue, under stream backpressure
   * - ``dr1_*`` to ``dr8_*``
     - the failing cases of the design review, one test each
   * - ``domains``, ``check_fail``, ``rows_zero``
     - the checker in both witness domains, a failing row, N = 0
   * - ``abort_*``, ``enable_clear``, ``reset_traffic``, ``hold_stream``
     - abort while idle, running, draining and before a push, ENABLE cleared
       while running, reset under traffic, one stream held
   * - ``regs_*``
     - the queues, context refusal, flush, interrupt causes, register access
       and the generated reset-value and hole sweep through ``ksv_top``
   * - ``random_*``
     - random jobs, queued jobs, and an injected error on a structure beat
   * - ``perf_mixed``, ``perf_table_only``, ``perf_banded_cache``
     - the rate targets of the requirements on 2^14-row matrices, and the
       witness-cache hit rate (full build only for the banded case)
   * - ``perf_mixed_varied``, ``rate_long_row``, ``rate_wide_rows``
     - the first target's coefficients at 200 cycles of latency on other row
       shapes, at least 0.85 nonzeros per cycle: 2^14 rows of 0 to 8
       entries, one row of 32,768 entries per matrix, and 50 rows of 256 to
       1,024 entries
   * - ``rate_long_row_window``, ``rate_wide_rows_window``
     - the same long and wide rows with the columns of row r in a
       1,024-element window that moves by 16 per row, at least 0.95 nonzeros
       per cycle with the witness cache
   * - ``line_race``
     - both elements of one witness line, the second asked for by another
       row while the first one's read is pending, with 300-cycle witness
       reads and 50-cycle structure reads
   * - ``rate_one_entry``
     - one entry per row in A, B and C over 2^14 rows with the first target's
       coefficients at 300 cycles of latency, at least 0.75 nonzeros per
       cycle. The 256 tags are each held for at least the 300-cycle latency,
       which bounds every row shape near 0.83, and job start, drain and the
       512 cold table fills take the rest, so 0.85 was never reachable at this
       latency
   * - ``rate_one_entry_200``, ``rate_one_a_200``
     - at 200 cycles and at least 0.85 nonzeros per cycle, one entry per row
       in A, B and C over 2^14 rows, and one entry per row in A only over
       2^16 rows with B and C empty. The second opens one row per nonzero,
       so it needs most of the 256-row ring, and both need the witness read
       of a missed table entry to overlap its fill
   * - ``coef_miss_stress``
     - table coefficients from 4,096 values at random indices against the
       1,024-entry coefficient cache, with port 1 at 1,500 to 3,000 cycles
       and port 0 at 10 to 20. Jobs 1 and 2 fail a table fill (SLVERR, then
       DECERR) in rows of few table coefficients, where every tag waits on a
       witness read, and the memory holds each failed fill until 256 witness
       reads are outstanding and checks that the allocating entry's element
       is not yet read. In job 2 the failed index is also named in another
       matrix of its row and in later rows. Job 3 fails a fill among rows of
       60% table coefficients, and job 4 runs on the 64-bit modulus. Every
       emitted row, the status and row of each record, the absence of rows at
       and above the error row and the results of job 4 are checked. No rate
       is measured
   * - ``table_limit``, ``witness_limit``
     - table indices 2^20 - 1 and 2^20 in a table of 2^20 elements, indices
       with bits above bit 19 set, a table coefficient with ``table_len`` 0,
       columns 2^32 - 1 and 2^31 of a witness of 2^32 elements, the last
       element of odd witness lengths (2^32 - 1 and 33) and the first column
       past it, and jobs with ``witness_len`` 0
   * - ``coef_extremes``
     - small coefficients -2^30, 2^30 - 1, -1, 0 and 1 and table values
       p - 1, 0 and (p + 1) / 2 against elements 0, 1, p - 1 and p - 2, sums
       that cancel to 0, on the odd moduli 2^63 + 1, 2^64 - 1, 2^254 + 1 and
       2^255 - 1, with the checker on
   * - ``rows_max``
     - jobs of 2^32 - 1 rows, one aborted with the streams held and one ended
       by a column error at row 50, then a job whose row pointers start at
       entry indices 2^33 + 3, 2^36 and 2^40 + 12,345
   * - ``unaligned_bases``
     - jobs whose witness, table, row-pointer or entry bases have every bit
       below their alignment set, one kind per job
   * - ``same_row_causes``
     - two causes on one row: in one entry (table index and column out of
       range, table DECERR and witness SLVERR), in two matrices, a pointer
       error beside an entry error, and both on row 0
   * - ``context_switch``
     - ten queued jobs that run back to back on the four contexts in turn,
       on the same columns and table indices at other addresses, with an
       error job and a job of no rows among them. Every read of the odd jobs
       answers EXOKAY, and one of them meets a DECERR among those beats.
   * - ``regs_counters``
     - every performance counter of each job against the model and the
       transfers seen at the ports, counters after a job of no rows and
       after the record, writes with ``PSTRB`` 0 to a hole, to an RO
       register, to a named context, to ``JOB_PUSH`` with the queue full and
       to ``CMP_POP`` with the queue empty, and accesses with ``PADDR[1:0]``
       and ``PPROT`` set
   * - ``iface_error_irq``
     - a job ending on each error code 1 to 9, a clean job and an aborted
       job, with ``IRQ_STATUS`` read after each record and ``irq_o`` checked
       with only ``ERROR`` enabled
   * - ``iface_irq_race``
     - a write that clears ``DONE``, or ``DONE`` and ``ERROR``, moved by one
       cycle per run across the record that raises them, under fixed
       latency. Earlier writes must see the causes raised again and later
       ones leave them clear, and exactly one write between them must keep
       them set with ``irq_o`` high throughout
   * - ``iface_strobe0``
     - writes without ``PSTRB[0]`` to ``IRQ_ENABLE``, to ``CTRL`` while idle
       and while a job runs with another queued (no enable, disable, abort or
       flush may follow), and to ``IRQ_STATUS`` with all its causes pending
   * - ``iface_strobe_partial``
     - pushes and pops on every single-byte strobe and on mixed strobes, a
       push refused on a full queue and a pop refused on an empty one, both
       on a partial strobe
   * - ``iface_apb_b2b``
     - APB transfers with no idle cycle between them: writes followed by
       reads of the same register, refused accesses, context writes,
       descriptors, pushes, the enable, record reads and pops. The APB host
       runs such a batch with each setup phase in the cycle after the
       previous access phase
   * - ``iface_flush_edge``
     - a flush moved by one cycle per pair across the end of a job, with a
       second job waiting on another context, under fixed latency. The
       second job must be removed by every flush before some cycle and run
       after every later one, both outcomes must occur, and its context
       must then accept a write
   * - ``iface_cmpq_wait``
     - two jobs waiting on a full completion queue with no read, row or
       ``BUSY``, an abort naming a waiting job, and one job started by each
       pop
   * - ``iface_moduli_64``, ``iface_moduli_128``, ``iface_moduli_192``
     - random odd moduli of 64, 65, 127, 128, 129, 191, 192, 193 and 255 bits
       and the moduli 2^65 - 1, 2^129 - 1 and 2^193 - 1, in both domains with
       the checker on, against elements and table values 0, 1, p - 1, p - 2
       and 2^64k mod p, with small coefficients at both ends of their range
   * - ``iface_shared_fail``
     - one pointer array and one entry array read by A, B and C from
       different row offsets, with a failing pointer beat, entry beat,
       witness read and table read that rows of all three matrices need,
       the lowest of those rows in a different matrix from job to job, then
       the same sharing without an error
   * - ``iface_top_entries``, ``iface_top_pointers``, ``iface_top_witness``,
       ``iface_top_table``
     - every base in the top 16 MiB of the address space, with the entries
       of C, the row pointers of A, the witness or the table ending at 2^64,
       so that its last burst ends just below it
   * - ``iface_top_end_*``
     - one array of a job (A's row pointers, C's entries, the witness or the
       table) placed 0 or 32 bytes below 2^64, with the other arrays at their
       usual place and odd witness and table lengths

The sweeps of ``iface_irq_race`` and ``iface_flush_edge`` place their write
from a timing calibrated in one run at fixed latency. They therefore check
the order of the outcomes and one kept cause, not the cycle at which the
outcome changes.

Not covered at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Some cases are tested only in a unit testbench, or not at all:

- the ``_LO``/``_HI`` counter shadow across a carry, only in the
  ``ksv_regs`` unit testbench, which forces a counter value;
- structure arrays across 2^64 and entry indices of 2^61 or more, only in
  the ``ksv_struct`` unit testbench (``struct_wrap``);
- every layout configuration, only in its unit testbench and only at the
  sizes it uses (``doc/layout.rst``);
- the elaboration and time-0 checks of an illegal unit size or width, which
  fire only in ``make elab-stops`` (part of ``make elab``). It builds a
  wrapper of the unit from ``dv/elab/`` for every size stop in ``rtl/``,
  at one illegal size and at the nearest legal one. slang elaborates the
  wrappers of the generate-block stops, and the checks in initial blocks
  are run to time 0 in one Verilator model built with ``-Wno-fatal``, as
  the test builds are. The target passes when every illegal size stops
  with its own message at its own line and no legal size stops. It fails
  on a stop in ``rtl/`` that is neither a case nor one of the per-cycle
  assertions it lists. The latency check of ``ksv_ntt_bfly`` compares
  package constants, so its illegal build reads a copy of ``ksv_ntt_pkg``
  with a twiddle read latency of 3. The log_n check of ``ksv_ntt_seq``
  never fires alone, because at a legal TileLog every MaxLog of 64 or more
  also needs more than four passes. The latency half of the ``ksv_small``
  check cannot fire, because the latency is the constant 15, so only its
  width half is run.

Performance counters
--------------------

``regs_counters`` reads every counter after each job and checks it against
the model and against transfers counted at the ports during the job. Jobs
that end on an error are checked only on ``WIT_READS``, ``OUT_STALLS``,
``CYCLES`` and the cache counters of the lite build.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - counter
     - check
   * - ``NONZEROS``, ``COEF_LOOKUPS``
     - equal to the model's entries and table-coefficient entries
   * - ``WIT_READS``
     - equal to the read requests accepted on port 1. It is also at least
       the distinct witness lines (full build) or columns (lite build), and
       at most the entries in the lite build.
   * - ``COEF_MISSES``
     - between the table reads accepted on port 0 and ``COEF_LOOKUPS``. The
       table reads are at least the distinct table indices. With the knob
       ``coef_miss_reads`` (the ``coef_bypass`` cases), also at most
       ``WIT_READS``, because every entry counted as a miss reads its own
       element.
   * - ``CACHE_LOOKUPS``, ``CACHE_HITS``, ``CACHE_MERGES``
     - full build: lookups equal the entries, and a job with status OK
       must give ``CACHE_HITS + CACHE_MERGES + WIT_READS = CACHE_LOOKUPS``
       exactly. Lite build: 0.
   * - ``OUT_STALLS``
     - equal to the cycles in which at least one stream had ``tvalid`` high
       and ``tready`` low, each counted once
   * - ``CYCLES``
     - at least the cycles from the first read on port 0 to the last stream
       transfer, at most the cycles from the push to the rise of ``irq_o``
       plus 2

``CYCLES`` is checked only within these bounds, because neither the third
cycle after the job leaves the job queue, where the count begins, nor the
cycle of its record write is seen at the ports.

The sum of the full build and the zero cache counters of the lite build are
also checked after every job that runs alone, at the points where
``OUT_STALLS`` is read (see above). Jobs with a successor already queued are
not checked, because the next start clears the counters.

After a job of no rows every counter but ``CYCLES`` must read 0, and every
counter must read the same 100 cycles after its record is popped.

Seeds
-----

Each test runs the simulator on its own seed, the CRC-32 of the test name
(plus one, because Verilator reads seed 0 as a request for a random seed).
The random backpressure, latency and return order of the models therefore
differ from test to test, while a given test repeats exactly. The seed is
printed on every result line, and the testbench prints the seed it got.
A failure is rerun on its own with
``python3 dv/run_tests.py --rerun NAME``, and ``--seed N`` runs the selected
tests on another seed. Coverage is taken only from runs on each test's own
seed.

Coverage
--------

Every test binary is built with ``--coverage-line --coverage-user``, so the
run of ``make test`` also writes one coverage file per test
(``build/sim/tests/NAME/coverage.dat``). The instrumentation only counts, and
the RTL compiled into the test binaries is the shipped RTL. ``make coverage``
merges the files with ``verilator_coverage``, writes annotated sources into
``build/cover/annotated`` and prints a table per file under ``rtl/``.

- A line is a source line inside a Verilator line-coverage block. It is hit
  when any block that contains it was entered in any test of either build.
- A branch is an ``if``, ``else``, ``case`` or ``?:`` arm from Verilator's
  branch points, including the implied ``else`` of an ``if`` without one.
  A branch that exists in one build only counts in that build.
- Only files under ``rtl/`` count. The testbenches and the bind files do
  not.
- Code under ```ifndef SYNTHESIS`` is excluded, because it holds the
  assertions, and Verilator counts the failure action of every assertion
  as a block that a passing test never enters.
- Every exclusion is listed in ``dv/cover/exclusions.txt`` with its reason.
  An exclusion that matches no point fails the target.

The target fails when lines or branches are below 90%, when a cover point
is not hit, or when the data is missing or stale. The data of a test is
stale when its binary is older than any file that Verilator read for it
(the list in the build's ``__ver.d`` file), when the binary was rebuilt
after the run, when the test's manifest line or its input generator
changed, or when it ran on another seed or in a build without coverage
(``--no-coverage``). A test listed in the README's known issues that fails
without writing data is named in the output.

Cover points
------------

The cover points are ``cover property`` statements in bind files under
``dv/cover/``, which bind to unit ports and to a few clearly named signals
inside the units. Verilator counts them with ``--coverage-user``, and
``make coverage`` reads the counts from the merged coverage file, because
``get_coverage()`` returns 0 in Verilator. A point is hit when its count is
nonzero in any test of either build, counting the unit testbenches.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - bind file
     - points
     - condition
   * - ``ksv_cover_regs.sv``
     - ``cov_<status>_row0``, ``cov_<status>_mid``, ``cov_<status>_last``
     - a completion record with each error status (``column_range``,
       ``pointer_order``, ``table_range``, ``struct_slverr``,
       ``struct_decerr``, ``table_slverr``, ``table_decerr``,
       ``witness_slverr``, ``witness_decerr``, ``abort``) at row 0, at a
       row inside the job and on row N-1. Verilator counts a cover inside
       a generate loop once for all iterations, so the 30 points are
       written out
   * -
     - ``cov_status_ok``, ``cov_status_ok_no_rows``
     - a clean record, with rows and with N = 0
   * -
     - ``cov_kill_<unit>_busy``, ``cov_abort_<unit>_busy``
     - the first lowering of ``kill_row`` in a job, and an abort, while
       ``ksv_struct``, ``ksv_coef``, ``ksv_gather``, ``ksv_acc`` or
       ``ksv_out`` is not idle
   * -
     - ``cov_check_mont``, ``cov_check_standard``,
       ``cov_record_check_pass``, ``cov_record_check_fail``
     - a checked job started in each witness domain, a checked job recorded
       as passing and as failing
   * -
     - ``cov_job_queue_full``, ``cov_push_refused``, ``cov_cmp_queue_full``
     - the 8-deep job queue full and a push refused, the completion queue
       full
   * - ``ksv_cover_struct.sv``
     - ``cov_landing_full``, ``cov_landing_full_after_issue``
     - every landing slot reserved
   * - ``ksv_cover_coef.sv``
     - ``cov_coef_hit``, ``cov_coef_miss``
     - a table lookup that hits and one that misses
   * -
     - ``cov_fill_alloc``, ``cov_fill_merged``, ``cov_fill_bypass``,
       ``cov_fill_error``, ``cov_fill_failed_match``, ``cov_fill_stall``,
       ``cov_fills_full``, ``cov_fill_two_releases``, ``cov_fill_result``
     - a miss taking a fill register, a miss merged into an open fill, a
       miss that meets its fill's return, a failed fill, a lookup meeting a
       failed register, a miss held for want of a register, all 16 fill
       registers busy, two releases in one cycle, a fill result sent
   * -
     - ``cov_coef_head_failed``, ``cov_coef_head_killed``
     - a pending entry dropped at the head of the lookup FIFO for a failed
       fill and for a kill
   * - ``ksv_cover_gather.sv``
     - ``gen_cache`` ``cov_cache_hit``, ``cov_cache_merge``,
       ``cov_cache_miss``, ``cov_cache_no_alloc_read``
     - a witness-cache hit, a merge into a pending line, a miss that
       allocates the line, a read that does not allocate (pending line of
       other columns)
   * -
     - ``cov_column_range``, ``cov_lookup_stall``
     - an out-of-range column, the lookup held by a full hit queue or no
       tag
   * -
     - ``cov_tags_full``
     - all 256 tags held
   * -
     - ``gen_small`` and ``gen_table``: ``cov_from_ready``,
       ``cov_credit_stall``, and in the cache build ``cov_from_hit``,
       ``cov_from_merge``
     - each coefficient kind (small, table) dispatched to its multiplier
       from a returned read, from a cache hit and from a merged waiter, and
       a dispatch held for lack of intake credit
   * -
     - ``cov_fill_buffered``, ``cov_fill_bypass``, ``cov_fill_wait``,
       ``cov_fill_wake``, ``cov_fill_wake_several``,
       ``cov_fill_wake_failed``
     - a pending tag's return that finds its fill result in the buffer,
       meets it arriving in the same cycle, or must wait, a wake, a wake of
       several tags in one cycle, a wake by a failed result
   * -
     - ``cov_release_lookup``, ``cov_release_dispatch``,
       ``cov_release_both``
     - a fill release from the lookup (an entry dropped before its tag),
       from the dispatcher, and from both in one cycle
   * - ``ksv_cover_small.sv``
     - ``cov_coef_zero``, ``cov_coef_positive``, ``cov_coef_minus_one``,
       ``cov_coef_negative``, ``cov_coef_max``, ``cov_coef_min``
     - small coefficients 0, positive, -1, below -1, 2^30 - 1 and -2^30
   * - ``ksv_cover_acc.sv``
     - ``cov_ring_full``, ``cov_open_killed``, ``cov_abort``,
       ``cov_empty_row``
     - a row open refused because all open-row slots are taken, an open of
       a killed row, an abort while rows are live, an empty row
   * - ``ksv_cover_out.sv``
     - ``cov_buffer_<a,b,c>_full``, ``cov_stream_<a,b,c>_held``,
       ``cov_only_a_held``, ``cov_only_c_held``, ``cov_release_held``,
       ``cov_tlast``
     - each 32-row output buffer full, backpressure on each stream, on one
       stream alone, release held by admission, TLAST sent.
       ``cov_release_held`` is excluded as unreachable, because ``ksv_acc``
       offers a row only while ``ksv_out`` has room
   * -
     - ``cov_pass_mont``, ``cov_fail_mont``, ``cov_pass_standard``,
       ``cov_fail_standard``, ``cov_input_full``
     - a checked row passing and failing in each witness domain, the
       checker's input full
   * - ``ksv_cover_top.sv``
     - ``cov_port0_ar_held``, ``cov_port1_ar_held``,
       ``cov_port0_contention``
     - ARREADY low on each read port, structure and fill requests meeting
       on port 0
   * - ``ksv_cover_ntt_seq.sv``
     - ``cov_passes_1`` to ``cov_passes_4``
     - a job started with one, two, three and four passes
   * -
     - ``cov_packed_tile``, ``cov_packed_rest``, ``cov_packed_rest_one``
     - a single-pass tile holding a full group of several vectors, a last
       tile holding fewer vectors than a group but more than one, and a
       last tile holding one vector where a group is larger
   * -
     - ``cov_status_<code>``, ``cov_range_on_read``, ``cov_range_on_write``
     - a record with each status (``ok``, ``aborted``, ``bad_descriptor``,
       ``address_range``, ``read_slverr``, ``read_decerr``,
       ``write_slverr``, ``write_decerr``), and an address-range event
       taken from the load and from the store
   * -
     - ``cov_abort_before_live``, ``cov_abort_loading``,
       ``cov_abort_computing``, ``cov_abort_storing``,
       ``cov_abort_at_barrier``
     - an abort taken that arrived before the job was live, while tiles
       only load, while a tile is in the lanes and none is stored, while a
       tile is being stored, and while the next tile waits at the pass
       barrier
   * -
     - ``cov_abort_at_last_aw``, ``cov_abort_after_last_aw``,
       ``cov_abort_at_last_response``, ``cov_abort_after_last_response``,
       ``cov_abort_in_record_cycle``
     - an abort taken in the cycle of the last AW handshake, and an abort
       ignored after it with responses outstanding, in the cycle of the
       last response, after the last response and in the record cycle
   * -
     - ``cov_both_ports_error``, ``cov_both_ports_read_first``,
       ``cov_both_ports_write_first``, ``cov_three_events``,
       ``cov_error_before_abort``, ``cov_abort_before_error``
     - a read and a write event in one cycle, ranked each way, both with an
       abort, and an abort meeting an error and losing or winning the rank
   * -
     - ``cov_buffers_all_busy``, ``cov_barrier_wait``,
       ``cov_lanes_wait_load``, ``cov_lanes_wait_table``,
       ``cov_lanes_two_tiles``
     - no free tile buffer, a tile held at the pass barrier, the lanes
       without a tile while one loads, a computed tile held for the
       twiddle table, and two tiles taken by the lanes
   * - ``ksv_cover_ntt_regs.sv``
     - ``cov_ntt_job_queue_full``, ``cov_ntt_push_refused``,
       ``cov_ntt_push_refused_at_pop``, ``cov_ntt_push_during_job``,
       ``cov_ntt_cmp_queue_full``, ``cov_ntt_job_waits_for_record_room``,
       ``cov_ntt_pop_refused``
     - the job queue full, a push refused, refused in the cycle a job
       leaves the queue, a push accepted while a job runs, the completion
       queue full, a queued job held for want of record room, a pop of an
       empty completion queue
   * -
     - ``cov_ntt_context_refused``, ``cov_ntt_flush_queued``,
       ``cov_ntt_disabled_queued``, ``cov_ntt_abort_other_job``,
       ``cov_ntt_abort_no_job``, ``cov_ntt_irq``
     - a context write refused, a flush of queued jobs, queued jobs held by
       a low ``ENABLE``, an abort naming another job and one with no job
       running, ``irq_o`` high
   * - ``ksv_cover_ntt_load.sv``
     - ``cov_read_split_1k``, ``cov_read_split_4k``, ``cov_ar_held``,
       ``cov_read_slots_full``, ``cov_read_range``, ``cov_read_slverr``,
       ``cov_read_decerr``, ``cov_read_dropped``, ``cov_prescale_held``,
       ``cov_load_abandon_busy``
     - a segment cut at a 1 KiB boundary inside a 4 KiB page and at a 4 KiB
       boundary, ARREADY low, all 64 read bursts in flight, a burst at or
       above 2^64, each error response, a beat dropped after an event, an
       element held at the pre-scale, an abandon while busy
   * - ``ksv_cover_ntt_store.sv``
     - ``cov_write_split_1k``, ``cov_write_split_4k``,
       ``cov_aw_wait_beats``, ``cov_aw_wait_response_slot``,
       ``cov_aw_held``, ``cov_w_before_aw``, ``cov_write_range``,
       ``cov_write_slverr``, ``cov_write_decerr``,
       ``cov_response_after_event``, ``cov_postscale_held``,
       ``cov_store_abandon_busy``
     - the same cuts on the write side, a burst waiting for its beats and
       for a response slot (64 awaiting their response), AWREADY low, a W
       beat taken before its AW, each error response, a response after an
       event, an element held at the post-scale, an abandon while busy
   * - ``ksv_cover_ntt_scale.sv``
     - ``cov_pre_wait_factor``, ``cov_pre_wait_element``,
       ``cov_pre_no_credit``, ``cov_pre_result_held`` and the same four
       ``cov_post_*``, ``cov_streams_meet``, ``cov_scale_abandon_busy``
     - on each stream an element without its factor and the reverse, a pair
       held for lack of output credit, a result held by its consumer, both
       streams offering a pair in one cycle, an abandon while busy
   * - ``ksv_cover_ntt_twiddle.sv``
     - ``cov_pre_restart``, ``cov_pre_advance``, ``cov_post_restart``,
       ``cov_post_advance``, ``cov_inter_restart``, ``cov_inter_advance``,
       ``cov_pre_factor_held``, ``cov_post_factor_held``,
       ``cov_twiddle_abandon_busy``
     - a factor command of each kind that restarts and that advances, each
       factor stream held, an abandon while busy
   * - ``ksv_cover_ntt_bfly.sv``
     - ``cov_cols_0`` to ``cov_cols_11``, ``cov_tile_padded``,
       ``cov_tile_back_to_back``, ``cov_hazard_stall``,
       ``cov_lanes_abandon_busy``
     - a tile of 2^c columns for c from 0 to 11 (a build reaches c up to
       TileLog - 1, so c of 6 or more come from the TileLog 12 builds), a
       tile of fewer than 2^TileLog elements (a single-pass tile of fewer
       vectors than it holds), a tile taken as the last one ends, a
       butterfly held by the stage hazard, an abandon while busy
   * - ``ksv_cover_ntt_top.sv``
     - ``cov_port_errors_same_cycle``, ``cov_rready_low``,
       ``cov_wready_low``
     - an error beat on R and an error response on B in one cycle,
       ``rready`` low, WREADY low

Run time
--------

``dv/run_tests.py`` builds and runs in one queue with as many workers as
jobs. A test starts as soon as its build is done, and the work expected to
take longest starts first. The expected times come from the previous run in
``build/sim/results.json``, or on a clean tree from a short table in the
runner. The runner prints the wall and CPU time of every build and test,
the totals and the ccache hits. Verilator's C++ goes through ccache when it
is installed (``.ci/run`` installs it), with the cache in ``build/ccache``.
Within one clean run this shares the Verilator runtime objects between the
builds, and a later run or a mutant copy reuses every file that did not
change.

Several tests list the same input generation command. Every full-build
top-level case has a lite twin, and the NTT lane and twiddle tests of one
width share one field file. The runner runs each distinct command once per
run, in a folder of its own under ``build/sim/gen/<pid>`` of that run, and
copies that folder into the folder of every test that lists it, so 209
commands run for the 359 listed generations. The mutant runs start several
runs in one copy at once, and each removes only its own folder. A build counts as current only if it started after
every input it read was last changed.

Most of the build time is in the testbenches, not in the RTL. A unit
testbench drives its stimulus from one initial block, and Verilator turns
that block into one C++ function with every task inlined (150,000 lines in
the ``ksv_acc`` one). gcc needs most of a build's time for that one
function, and no Verilator option splits it. The unit testbenches are
therefore compiled at ``-O0``, which cuts the ``ksv_acc`` build from
1,194 s to 116 s of CPU time and costs its tests a few seconds. The NTT
testbenches whose tests run longest (the twiddle and lane testbenches at
``TileLog`` 12 and 256 bits, the twiddle ones at ``TileLog`` 6 and the
sequencer's at the shipped size) are the exception and use the settings of
the top-level builds, because their tests run about ten times faster for
one to two minutes more of build (the lane moduli test at ``TileLog`` 12
took 14 s of CPU time instead of 107).

The top-level testbench keeps its tasks out of line (see Top-level
testbench above). Its builds compile the code that runs every cycle and the
Verilator runtime at ``-O1``, because ``top_full_perf_table_only`` takes
446 s at ``-O0`` instead of 74 s. The code that runs once (constructors,
coverage set-up and the settle at time 0) keeps Verilator's default of no
optimization. We measured the builds with ccache off, as the CPU time of
Verilator and the C++ compiler that ``run_tests.py`` prints, on the shared
8-core machine under a load of about 25:

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - build
     - tasks inlined, all code at ``-O1``
     - tasks out of line, code that runs once unoptimized
   * - ``top_full``
     - 2,747 s (3,944 s wall)
     - 222 s (389 s wall)
   * - ``top_lite``
     - not measured
     - 181 s (311 s wall)

The budget below uses the 879 s that the inlined ``top_full`` build took
earlier on a less loaded machine.

``make ci`` runs ``lint`` and ``elab``, then ``test`` with ``formal`` and
``mutants`` beside it, because neither reads what ``test`` writes, and then
``coverage``. It prints a summary of each target's result and wall time
(``build/ci/summary.txt``) and fails if any target failed.

Budget
------

We measured each target once on the shared 8-core machine while other
builds and a synthesis run were using it (load about 14), so the wall times
there are about twice the CPU times. The budget is worked from the CPU
times. The 8-core figure is the longest chain of work that cannot be split
(one top-level build and its longest test), and the 2-core figure is the
total CPU time over two cores.

.. list-table::
   :header-rows: 1
   :widths: 16 40 14 14 16

   * - target
     - measured CPU time
     - 8 cores
     - 2 cores
     - how
   * - ``lint``
     - 9 s
     - 0.2 min
     - 0.2 min
     - measured, ``make lint``
   * - ``elab``
     - 57 s, two Yosys runs in series
     - 1.2 min
     - 1.2 min
     - measured, ``make elab``
   * - ``test``
     - builds: ``top_full`` 879 s, ``top_lite`` taken as the same, ``acc``
       37 s, ``acc_ring8`` 39 s, the other 18 builds 590 s together. Tests:
       ``top_full`` 336 s (``top_full_perf_table_only`` 74 s of it),
       ``top_lite`` taken as the same, the unit and formal-harness tests
       161 s, the ``acc`` tests 81 s
     - 16 min
     - 28 min
     - builds and tests measured with ``run_tests.py -j 2`` in subsets and
       summed. On 8 cores one top-level build and its longest test set the
       time. On 2 cores the two top-level builds take both cores for
       15 min, and the rest follows
   * - ``coverage``
     - 4 s to merge and count 190 files
     - 0.2 min
     - 0.2 min
     - measured with the script of ``make coverage`` on a partial set
   * - ``formal``
     - 224 s, seven runs in series
     - beside ``test``
     - beside ``test``
     - measured, ``make formal``
   * - ``mutants``
     - about 1,300 s, not measured here
     - beside ``test``
     - beside ``test``
     - estimated as 30 unit builds at ``-O0`` of about 40 s and one test
       each
   * - ``make ci``
     - about 4,900 s
     - about 18 min
     - about 43 min
     - the chain above on 8 cores, and all CPU time over two cores on 2,
       against limits of 30 min and 2 hours

The table is the estimate made before the targets were complete, and
before the NTT engine's tests. The README gives the latest clean
``.ci/run``. On the present tree, from an empty compiler cache on 8 cores,
with a layout run that was stopped after the first 6 minutes and nothing
else running, it took 29 min 36 s of wall time and 207 minutes of CPU time
(194 user and 13 system), with ``test`` 1,554 s (5,053 s of build and
3,836 s of test CPU time), ``formal`` 1,088 s and ``mutants`` 836 s beside
it, ``elab`` 153 s, ``lint`` 39 s and ``coverage`` 18 s. The tree before,
with 19 fewer tests, three fewer proofs and without the savings of the
runner, took 30 min 44 s and 216 CPU minutes in the same way. (``make elab-stops``
alone took 36 s of wall time and 27 s of CPU time from an empty compiler
cache on two pinned cores at a load of 18.) It left about 4 GB
in ``build/``, because the runner deletes the precompiled headers and
objects of each build once it is linked. No 2-core run was made on this
tree, and its CPU time over two cores gives about 103 minutes. An earlier
tree, before the NTT engine's proofs and mutants, took 31 min 5 s and 187
CPU minutes on 8 cores beside two unit syntheses and a layout router.
On the released tree, run with
two CPUs (``taskset``, so ``make ci`` ran two jobs) beside a six-thread
layout router, it took 58 min 31 s of wall time and 114 minutes of CPU
time, with ``test`` 3,360 s, ``formal`` 2,412 s and ``mutants`` 1,216 s
beside it, ``elab`` 100 s, ``lint`` 25 s and ``coverage`` 14 s. An earlier clean ``.ci/run`` of
the whole ``make ci`` on a clone with an empty HOME took 42 min 59 s of
wall time on 8 cores, with a four-thread detailed router of
``make pnr`` on the same machine for all of it. In that run ``test`` took
2,481 s (6,390 s of build CPU time and 1,861 s of test CPU time) with
``formal`` (617 s) and ``mutants`` (455 s on 8 jobs) beside it, ``elab``
58 s, ``lint`` 13 s and ``coverage`` 11 s. The whole run took 165 minutes
of CPU time (159 user and 7 system), or about 83 minutes on 2 cores by the
rule above. A run before that, with lighter load on the machine, took
28 min 21 s and about 180 minutes of CPU time.
In that run the two top-level builds, whose testbench still had its tasks
inlined into one C++ function, set the wall time of ``test``.

Lint
----

``make lint`` runs four checks, and ``make format`` formats every file of
``rtl/`` in place with the same Verible flags, outside CI:

- every file of ``rtl/`` is formatted by Verible with the flags in
  ``.verible-format``;
- Verilator ``-Wall`` on ``ksv_top_syn`` of both builds, with the waivers
  of ``rtl/ksv_lint.vlt``;
- slang on both builds;
- the generated register files match the register table.

The formatter leaves 15 lines of ``rtl/`` over 100 columns (up to 108),
which its line wrapping does not fix, and its ``--verify`` exits 0 on a
syntax error. The format check therefore runs it file by file and fails on
any message.

Gate-level test
---------------

``make gl BUILD=lite`` and ``make gl BUILD=full`` check the yosys netlist of
the whole block, whose top is ``ksv_top_syn``. By default the netlist is the
one that ``make synth BUILD=<build>`` writes, and ``NETLIST=<file>`` names
another. Like ``make synth`` the target runs outside CI. The release
requirement is that the netlist passes one top-level test and that, started
from X in Icarus, it leaves reset with every control output known. The two
Icarus checks below meet it, and ``make gl`` runs them in that order.

The third check, a top-level test of ``make test`` in Verilator, is not run
by default, because its build of the lite netlist ran out of memory on the
24 GB machine (see the results below). ``GL_ARGS=--verilator`` adds it after
the Icarus checks. ``make gl`` without it prints a ``NOT RUN gl top`` line
with this reason before the first check and again after the summary.

``dv/gl/run_gl.py`` runs the checks in turn and prints the wall time, CPU
time and peak memory of every step, then a summary line. It fails on a
missing netlist, cell model or tool, on a difference in the cell comparison
described below, on a compile error, on a failed check,
on a time-out and on a simulation log without its result line. When the
Verilator check is asked for, it fails the same way when that build or run
fails. ``GL_ARGS`` passes options to it: ``--only xreset``, ``--only case``
or ``--only top`` runs one check, ``--case-dir DIR`` runs a case folder
written by ``build_case.py`` instead of generating the default case,
``--test NAME`` another top-level test of the same build, ``--cells
platform`` places the platform model of every cell instead of the models
described below, ``--timeout S`` bounds each simulation (4 hours by
default) and ``--memory-limit GB``
limits the address space of each process, so that a step too large for a
shared machine fails alone. Before the first step the runner prints the
memory that the Icarus compile and each simulation should take, from the
elaborated cell count and the figures below, with the memory available at
that moment, and a warning when the compile may not fit.

Icarus checks
~~~~~~~~~~~~~

Both Icarus checks are in one testbench, ``dv/gl/ksv_gl_tb.sv``, which the
runner compiles once into ``build/gl/<build>/gl.vvp`` and runs twice, as two
``vvp`` processes. Each run starts from X, so the two checks stay
independent. ``+xreset`` selects the reset test and ``+case_dir=<dir>`` the
case test. If the compile fails, both checks fail.

- The reset test runs with the cell models described in the next section
  and our own macro models from ``rtl/macros``. Every flop, every macro
  word and the reset input start at X. The clock runs, every input is idle (valids, readies and data at 0),
  and reset is held low for 16 cycles and released. For the next 500 cycles
  every control output is sampled on the falling clock edge: ``pready_o``,
  ``pslverr_o``, ``irq_o``, ``m0_arvalid_o``, ``m0_rready_o``,
  ``m1_arvalid_o``, ``m1_rready_o`` and ``tvalid`` and ``tlast`` of the three
  streams. An X or Z on any of them fails the test, which prints each such
  output with its first unknown cycle and its number of unknown cycles.
  Icarus cannot read ``ksv_pkg``, so the testbench repeats the port widths,
  and the runner fails on any port width warning.
- The case test runs one generated case on the netlist, with the same cell
  and macro models. By default the case is built with ``--seed 12``, for
  the lite build from ``dv/tests/cases/tiny_montgomery.txt`` (three rows,
  small and table coefficients, one job on context 0) and for the full
  build from ``dv/tests/cases/tiny_check_standard.txt`` (five rows, table
  coefficients 3 and -1 beside small ones, the check on in the standard
  domain). In the full case rows 2 and 3 fail the check, so
  ``CMP_CHECK_ROW`` must read 2 rather than the 0 of a record without a
  failure, and in row 1 ``p - Cz`` borrows across the lowest 64-bit piece.
  ``--case "ARGS"`` gives other ``build_case.py`` arguments.
  ``dv/gl/case_to_gl.py`` turns the case into files for ``$readmemh``: the
  APB operations, the memory image as sorted pairs of line address and
  512-bit data, the expected beats of each stream (``tdata``, ``tuser``,
  ``tlast``) and a list of counts. The expected beats and the completion
  record come from the builder's ``expect.txt``, which its galois model of
  the field computes from the case, never from a run of the design. The APB
  operations write the contexts, enable the DONE interrupt and the engine,
  write the descriptor and push it as ``dv/top/ksv_tb_top.sv`` does, wait
  for ``irq_o``, read ``CMP_INFO``, ``CMP_ROW`` and ``CMP_CHECK_ROW`` and
  compare each exactly, pop the record, clear DONE and check that ``irq_o``
  falls.
- In the case test both read ports keep ``arready`` high and answer their
  bursts in order, one beat per cycle, after the case's ``lat_min`` knob
  (16 cycles by default). ARLEN and ARSIZE set the beats and their
  addresses, and every AR request is checked for INCR bursts, ARSIZE 5 or
  6, alignment and 1 KiB crossings. The three sinks keep ``tready`` high and
  compare every beat with the expected list. The test fails on a mismatch,
  a missing or extra beat, an unknown bit in a beat or AR request, an X on
  a valid, ``irq_o`` or ``rready``, an APB wait state or PSLVERR, and on the
  watchdog (5,000 cycles plus 400 per row and 50 per APB operation). It
  prints ``TEST PASSED`` only after every operation is done, 200 further
  cycles have passed and every expected beat arrived and matched. Outputs
  are sampled a quarter cycle before the rising clock edge and inputs
  change a quarter cycle after it, because the netlist runs with zero
  delay. The same testbench runs on the RTL in Verilator, which is how it
  was brought up:

  .. code-block:: sh

     python3 dv/gen/build_case.py file --file dv/tests/cases/tiny_montgomery.txt --seed 12 \
         --knob lat_min0=16 --knob lat_max0=16 --knob lat_min1=16 --knob lat_max1=16 \
         --knob reorder=0 --knob interleave=0 --out build/glcase/case
     python3 dv/gl/case_to_gl.py build/glcase/case --out build/glcase/files --build lite
     verilator --binary --timing --timescale 1ns/1ps --top-module ksv_gl_tb -GLite=1 \
         -Mdir build/glcase/obj -o sim -f rtl/ksv_lite.f dv/gl/ksv_gl_tb.sv
     build/glcase/obj/sim +case_dir=build/glcase/files

  For the full build the same commands take ``tiny_check_standard.txt``,
  ``--build full``, ``-GLite=0`` and ``rtl/ksv_full.f``.

Cell models
~~~~~~~~~~~

Icarus gives every cell instance a scope of its own with a net for each
port, and that takes more of its memory than the gates inside the models.
The runner therefore writes every combinational cell in place in its copy
of the netlist, ``build/gl/<build>/netlist.v``. ``dv/gl/inline_cells.py``
takes each cell's function from the typical-corner Liberty files that
synthesis mapped to, the same files that ``lib_models.py`` reads, and
writes each output as one continuous assignment, with ``!``, ``*`` and
``+`` as ``~``, ``&`` and ``|``. These operators treat X and Z as the
``not``, ``and`` and ``or`` gates of the platform models do, and the Liberty
functions are the same sums of products from which those models are built.
Two cases differ:

- A function that is a single input or its inverse (the ``BUF``, ``HB``,
  ``INV`` and ``CKINVDC`` cells) becomes a ``buf`` or ``not`` gate with the
  instance's name, because an assignment would pass on a Z that the
  platform's gate turns into X.
- An input left unconnected is written as ``1'bz``, which is what the
  cell's port would carry.

Flops, latches and clock gates stay instances of the platform models
(the ``*RVT*.v`` files copied without their timing-only gates, see below,
and ``empty.v``). Their models hold UDP tables, and the order in which
Icarus evaluates them against the zero-delay clock and data nets is part of
their behaviour, so we have not replaced them. ``--cells platform``
(``GL_ARGS="--cells platform"``) places the platform model of every cell,
as the earlier runs below did.

The substitution is checked in every run, before the netlist is compiled.
For each combinational cell type that the netlist uses, the runner writes
into ``build/gl/<build>/cell_check.v`` the platform model beside the text
that stands in the netlist for such an instance, produced by the same
function. The bench drives all 4^n combinations of 0, 1, X and Z on the n
inputs, compares every output with ``!==`` one time step later and prints
the number of 0/1 combinations, of combinations with X or Z and of
differences, in a ``gl cells`` line. The run fails, and the netlist is not
compiled, on any difference, a compile error of the bench, a missing
summary line or a time-out. It also fails before any compile on a cell
that is neither written in place nor defined in the platform models, on a
pin line of a substituted instance that it cannot read (it takes one pin
per line, connected to a net, a bit of a net, a constant or nothing) and on
a pin that the cell does not have.

We ran the same bench over all 169 combinational cells of the five files,
used or not, and found no difference in 7,876 0/1 combinations and
2,176,146 combinations with X or Z (164 s). It fails when it should: on a
copy where the AO21x1 function read ``(A1 | A2) & B`` it reported 22
differences, and with a buffer written as an assignment it reported the
one combination where the platform model gives X and the assignment Z.
Both plants were made by a one-off script that changed the generator's
output, outside the runner. A plant through the runner is among the failing
runs below.

The comparison covers each cell type, not the rewriting of each instance.
We checked the rewriting once, outside ``make gl``, on the yosys netlist of
``make pnr UNIT=ksv_struct`` (39,269 cells, 31,235 of them written in
place). Yosys read the original netlist with the two-state models of
``lib_models.py`` for the combinational cells and the flops and macros as
black boxes, and the copy that the runner writes, flattened both and proved
every one of the 17,388 ``$equiv`` cells that ``equiv_make`` paired
(``equiv_simple``, then ``equiv_status -assert``, 1,533 s and 1.7 GB).
With one assignment of the copy changed from ``|`` to ``&`` the same script
left 39 ``$equiv`` cells unproven and failed. This is a two-state proof of the wiring, while the cell comparison above
covers X and Z. A random simulation of both copies side by side over 600
cycles, which compared every net, found no difference, but it also missed
a planted change of one assignment, because it toggled only 5,555 of the
39,426 nets. We therefore rely on the proof.

Icarus memory
~~~~~~~~~~~~~

Icarus elaborates every instance on its own, and most of its memory goes
into the netlist's instances and nets rather than into the cell models. We
measured this with a small testbench of our own that resets a unit
netlist and clocks it with idle inputs, outside ``make gl``, on the
``ksv_struct`` netlist (71,921 cells) and the full ``ksv_gather`` netlist
(222,664 cells) of ``make synth UNIT=<unit> BUILD=full``. On
``ksv_struct``, reading the netlist alone took 20% of the compile's peak,
and cell models cut down to their ports, a measurement only, saved 28%.
Compiling to no target (``-t null``) took as much as compiling to ``vvp``,
so the peak is in parsing and elaboration. The runner takes these steps,
none of which changes what is simulated:

- The Liberate models of the flops with asynchronous reset and set
  (``DFFASRHQNx1``, the only one of these cells in the unit netlists we
  read), of the scan flops and of the clock gates build the conditions of their timing checks from 5
  to 17 extra gates under the label ``Additional timing gates``. Icarus
  ignores specify blocks without ``-gspecify``, but places and evaluates
  those gates in every instance, five of them on every clock edge of a
  ``DFFASRHQNx1``. ``dv/gl/strip_timing.py`` copies the five ``*RVT*.v``
  files into ``build/gl/cells/`` without those gate lines, and leaves every
  other line of the platform's model, its specify block included. It fails
  if an output of a removed gate appears anywhere outside its declaration,
  the removed gates and the specify block, and we checked that it does so
  on a copy where the function read one of them. Over 600 cycles of random
  inputs and a random reset, the ``ksv_struct`` netlist gave the same
  outputs, X included, with both sets of models. In a one-off testbench the
  platform's ``DFFASRHQNx1`` and its copy, side by side, took 200,000 random
  changes of D, CLK, RESETN and SETN, with X and Z among the values, and
  their outputs never differed (``!==``). The same testbench found 38,388
  differences when the copy ignored SETN.
- ``build/gl/<build>/netlist.v`` is a copy of the netlist without the lines
  that hold only an attribute. Icarus copies an attribute into every
  elaborated instance of its module and acts on none but its own ``ivl_``
  attributes, which are kept.
- Both checks share one compile.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - option
     - ``ksv_struct``, 71,921 cells
     - ``ksv_gather`` full, 222,664 cells
   * - platform models, as before (compile peak, simulation peak, CPU per idle cycle)
     - 750 MiB, 265 MiB, 39 ms
     - 2,481 MiB, 917 MiB, 189 ms
   * - models without the timing-only gates
     - 733 MiB, 258 MiB, 31 ms
     - 2,282 MiB, 815 MiB (CPU not measured)
   * - netlist without attribute lines, platform models
     - 720 MiB (wall-clock run, CPU not measured)
     - 2,416 MiB
   * - both, as ``make gl`` runs them
     - 703 MiB, 257 MiB, 33 ms
     - 2,218 MiB, 815 MiB, 89 ms
   * - image load by ``vvp``, CPU time, before and with both
     - 8.4 s, 8.4 s
     - 34.9 s, 28.8 s
   * - ``-g2005-sv``, ``-g2009`` instead of ``-g2012``, ``-gno-xtypes`` with ``-gno-assertions``, ``-gno-io-range-error``
     - no change, within 1 MiB of ``-g2012``
     - not measured
   * - jemalloc through ``LD_PRELOAD``, not applied
     - 717 MiB, 259 MiB
     - not measured
   * - reading only the cell families that the netlist places, not applied
     - the five cell files take 14 MiB to parse, and Icarus elaborates only the cells placed
     - not measured

The compile figures are the peak resident memory of ``ivl`` and the
simulation figures that of ``vvp``, both from ``/usr/bin/time``. CPU per
idle cycle is the CPU time of a 1,000-cycle run less that of a run of no
cycles, over the 1,016 cycles of the longer run. The ``ksv_gather`` netlist
has 13,854 ``DFFASRHQNx1`` among 35,421 flops and ``ksv_struct`` 1,187
among 13,412, which is why the models save far more time on the first.
The machine was shared and loaded to about 20 runnable processes on 8
cores, so wall times were two to five times the CPU times and are not
given. Sharing one compile saves a whole compile and its time (163 s and
176 s for the two lite compiles in the results below), but not its peak.
Each of the two ``vvp`` runs loads the image, which took about 0.13 ms of
CPU time per cell with both steps.

With both steps and the platform models the compile took 10.0 kB per
elaborated cell on ``ksv_struct`` and 10.2 kB on ``ksv_gather``, and the
simulation 3.7 kB on both. A larger stand-in through the runner, a
``ksv_top_syn`` of 509,102 elaborated cells, took 9.6 kB and 3.6 kB per
cell. At that rate the full netlist needs more memory than the machine
has, which is what the first full run below found.

Writing the combinational cells in place saves more than any of these
steps. We measured it on the yosys netlist of ``make pnr UNIT=ksv_struct``
(module ``ksv_struct_pnr``, 39,269 cells of which 8,034 are flops, and 7
macros), with the same kind of idle testbench and the file list of
``make gl``. Both rows below also have the two steps above.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - cell models
     - compile peak
     - ``vvp`` peak
     - image load, CPU
     - CPU per idle cycle
   * - platform models (``--cells platform``)
     - 402 MiB
     - 148 MiB
     - 5.0 s
     - 18.5 ms
   * - combinational cells in place, flops as platform models (default)
     - 291 MiB
     - 95 MiB
     - 3.2 s
     - 12.5 ms
   * - every cell cut down to its ports, a measurement only
     - 299 MiB
     - not run
     - not run
     - not run
   * - flops also replaced by an assignment of D, a measurement only
     - 195 MiB
     - not run
     - not run
     - not run

The last two rows do not simulate the netlist. They show that the
instances alone, without any logic, take three quarters of the compile's
peak, and that the flops, a fifth of the cells, take about a third of it
once the other cells are written in place. The ``vvp`` load counts the
16 reset cycles, and CPU per idle cycle is the CPU time of a run of 1,000
cycles after reset less that of a run of none, over 1,000 cycles. The
runner's estimate takes 5.6 kB per cell written in place and 20 kB per
cell that stays an instance, and 2.3 kB per cell for each simulation,
fitted to the two whole-block runs below (1 kB is 1,024 bytes here). With
``--cells platform`` it takes 10 kB and 4 kB per cell, as before.

The two builds run one after the other on the 24 GB machine, because only
one step runs at a time. The full compile, the largest step, needs about
15 GiB, so it cannot run beside a whole-block synthesis at its timing step.
We use these commands:

.. code-block:: sh

   make gl BUILD=lite GL_ARGS="--memory-limit 13"
   make gl BUILD=full GL_ARGS="--memory-limit 18"

With ``--memory-limit`` the address space of ``ivl`` and ``vvp`` is bounded,
so a compile that outgrows it fails with its own error rather than through
the kernel's out-of-memory killer, which may end another process.

Verilator check
~~~~~~~~~~~~~~~

The top-level test runs ``top_lite_basic`` or ``top_full_basic`` of
``dv/top/tests.txt`` in Verilator on the netlist, with the case that its
manifest line builds, its seed and the flags of ``make test``.
``dv/gl/ksv_gl_top.sv`` is a module named ``ksv_top`` with the RTL's ``Cfg``
parameter and struct ports, which places the netlist's ``ksv_top_syn`` and
connects the fields as ``rtl/ksv_top_syn.sv`` does. Its file list
``dv/gl/top.f`` leaves out the formal checkers, which ``dv/top/full.f`` and
``lite.f`` bind into RTL hierarchy that the netlist does not have, and the
build defines ``KSV_GATE_LEVEL``. The netlist has lost the ``Lite``
parameter, so ``BUILD`` must be the netlist's own build. This check reads the
original netlist, not the copy of the Icarus checks.

The Verilator build does not read the platform's Verilog cell models. On
the ``ksv_out`` netlist their UDP tables and specify blocks made Verilator
need more memory and several times the C++ of plain models, and Verilator
has only two states, so the X behaviour of those models adds nothing there.
``dv/gl/lib_models.py`` therefore writes a two-state model of every cell from
the function, ``ff`` and ``latch`` groups of the typical-corner Liberty
files that synthesis mapped to, into ``build/gl/<build>/asap7_cells.v``. The
integrated clock gates have no such model, so a netlist that uses one fails
to build. We tried the whole top-level path of ``make gl`` (shim, file list
and these models) on a stand-in netlist, the RTL ``ksv_top_syn`` with its
``ksv_top`` renamed and the ``ksv_out`` lite netlist in place of
``ksv_out``, where ``top_lite_basic`` passed in 1,600 cycles.

Verilator elaborates every instance of a module separately, and the whole
block is far larger elaborated than in the netlist (the 16 digit stages of
``ksv_mont`` share one module, for example). Every module under
``ksv_top_syn`` is therefore built alone as a hierarchical block
(``--hierarchical``, listed in ``build/gl/<build>/hier_blocks.vlt``), and
``--flat`` turns that off.

Failing runs
~~~~~~~~~~~~

We tried the failure paths of the runner on a stand-in netlist of three
cells with the ports of ``ksv_top_syn``, in which a ``DFFASRHQNx1`` holds
its own value and drives ``sa_tvalid_o`` and every other output is tied to
0. Both checks compiled once and the reset test passed. Each of these then
failed the run with a nonzero exit code:

- a netlist path that does not exist
- a netlist with a syntax error, where the compile failed and both checks
  reported that they were not run
- the same netlist with the flop's reset removed by ``plant_fault.py``,
  where the reset test reported ``sa_tvalid_o`` unknown in all 500 cycles
- the reset test with ``--cycles 100000000 --timeout 5``, which ended on
  the time-out
- the default lite case, which the stand-in cannot answer
- ``--case-dir`` naming a folder without ``expect.txt``, which failed the
  case before any compile
- ``FLOW_HOME`` pointing at a copy of the cell models in which a gate of a
  ``DFFASRHQNx1`` function reads a timing-only net, where
  ``strip_timing.py`` stopped the run before the compile

Stopping the runner with SIGTERM during a compile also ended the compile.

Those runs used the platform models. With the combinational cells written
in place we ran the reset test on a new stand-in of six cells, where a
``DFFASRHQNx1`` holds its own value through an ``AO21x1`` and drives
``sa_tvalid_o`` through an ``INVx1`` and ``sb_tvalid_o`` through a further
``BUFx2``, a ``TIELOx1`` drives ``sc_tvalid_o`` and every other output is
tied to 0. The cell comparison passed for its five combinational types and
the reset test passed, with ``--cells platform`` too. Each of these then
failed the run with exit code 1:

- the flop's reset removed by ``plant_fault.py``, where the reset test
  reported ``sa_tvalid_o`` and ``sb_tvalid_o`` unknown in all 500 cycles
- ``FLOW_HOME`` pointing at a copy whose Liberty function of ``AND2x2`` read
  ``(A + B)``, where the cell comparison reported 10 differences and the
  netlist was not compiled
- the ``BUFx2`` renamed to a cell that no model defines, which stopped the
  run before any compile
- a second pin connection added to the line of an ``AND2x2`` pin, and a
  pin that ``AND2x2`` does not have, which stopped the run before any
  compile

We also ran the present runner on a second stand-in, the ``ksv_struct``
netlist of ``make synth UNIT=ksv_struct BUILD=full`` (71,887 cells and 34
macros) placed in a ``ksv_top_syn`` whose three ``tvalid`` outputs are its
row, count and entry valids and whose ``irq_o`` is its idle output, with
every input idle and every other output tied to 0 (``make gl BUILD=full
NETLIST=<stand-in> GL_ARGS="--only xreset --memory-limit 2"``). The runner
estimated 0.7 GB for the compile and 0.3 GB for the simulation, and
measured 704 MB and 259 MB. The reset test passed in 24 s. With the reset
of the entry slice's valid flop (``u_emit.u_slice.out_valid_o``) removed by
``plant_fault.py`` it reported ``sc_tvalid_o`` unknown in all 500 cycles and
failed, and with ``--memory-limit 0.5`` the compile ended on a failed
allocation and the run failed.

We checked that the reset test can fail on a real netlist.
``dv/gl/plant_fault.py`` writes a copy of a netlist in which one named flop
loses its reset (the ASAP7 flop with reset and set is replaced by the plain
flop with the same D, CLK and QN). We placed the ``ksv_out`` lite netlist in
a stand-in ``ksv_top_syn`` that ties the other outputs, and removed the
reset of the stream A slice's valid flop. The test then reported
``sa_tvalid_o`` unknown in all 500 cycles and failed. That run used the
separate reset testbench that ``ksv_gl_tb.sv`` has replaced, with the same
check. In the hierarchical netlist of the whole block the flop is named
within its module, which the three streams share:

.. code-block:: sh

   python3 dv/gl/plant_fault.py NETLIST build/gl/planted.v 'u_slice\.out_valid_o' --module ksv_out_stream
   make gl BUILD=lite NETLIST=build/gl/planted.v GL_ARGS="--only xreset"

We ran these two commands on the lite netlist of the present RTL with the
default cell models. The copy has three ``DFFHQNx1`` in place of the flop,
one for each stream. The cell comparison passed and the compile took 188 s
and 10,084 MiB. The reset test then failed with ``sa_tvalid_o``,
``sb_tvalid_o``, ``sc_tvalid_o`` and the three ``tlast`` outputs, which are
gated with ``tvalid``, unknown in all 500 cycles, and ``make gl`` exited
with an error.

We checked that the case test can fail, on the RTL in Verilator with copies
of the files that ``case_to_gl.py`` writes for the default case. One copy
had the last digit of the last expected beat of stream B changed, one had
the last expected beat of stream C removed and its count lowered, and one
expected ``CMP_INFO`` to read 01000002 instead of 01000001. Each run failed
on exactly that beat, extra beat or register, with a nonzero exit code, and
the unchanged files passed. With ``+max_cycles=250`` the test failed on the
time-out before the completion record. The first copy also ran on the lite
netlist of the present RTL, with the image that ``make gl`` had compiled
then. It failed on the same beat in cycle 286 with exit code 1, in 367 s at
4.7 GB. These runs used the case testbench before the reset test joined
it, and its case code is unchanged.

With ``ksv_gl_tb.sv`` we ran the full build's case on the RTL in Verilator
with the commands above. It passed in 523 cycles after reset, and the
reset test (``+xreset``) passed there too, which on two-state values shows
only that it runs. A copy of the case folder whose ``expect.txt`` had
``Cz`` of row 4 changed from 0 to 1 failed on that beat of stream C, in
cycle 262, with exit code 1. On a whole-block netlist such a copy runs
against the image that ``make gl`` compiled, without a second compile:

.. code-block:: sh

   cp -r build/gl/full/case build/gl/planted_case
   sed -i 's/^row 4 0 0 0$/row 4 0 0 1/' build/gl/planted_case/expect.txt
   python3 dv/gl/case_to_gl.py build/gl/planted_case --out build/gl/planted_files --build full
   vvp -n build/gl/full/gl.vvp +case_dir=build/gl/planted_files

``GL_ARGS="--only case --case-dir build/gl/planted_case"`` runs the same
through the runner, but compiles the netlist again.

Results
~~~~~~~

The netlists are those of ``make synth BUILD=lite`` and ``make synth
BUILD=full`` on the present RTL. The lite netlist holds 718,177 cells and
78 macros in 51 modules, which elaborate to 1,537,877 cells and 213
macros. The full netlist holds 839,545 cells and 189 macros in 60 modules,
which elaborate to 2,351,576 cells and 324 macros. In both every flop clock
pin is on ``clk_i``, and the only sequential cells are ``DFFHQx4`` and
``DFFASRHQNx1`` (113,321 of the lite cells and 146,917 of the full ones),
so 92.6% and 93.8% of the elaborated cells are written in place.

With the default cell models we ran ``make gl BUILD=lite
GL_ARGS="--memory-limit 13"`` and then ``make gl BUILD=full
GL_ARGS="--memory-limit 18"``, each beside layout runs of other blocks.
The lite run passed in 11 min 19 s and the full run in 14 min 3 s, with
peaks of 10,085 MiB and 14,950 MiB in the compile. Memory below is the
runner's peak resident figure in MiB (2^20 bytes).

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - check
     - result
     - time and peak memory
   * - cell comparison, lite
     - passes: 67 combinational cell types, 618 0/1 and 10,168 X or Z input
       combinations, no difference
     - under 1 s and 75 MiB
   * - Icarus compile, lite
     - both checks in one image
     - 201 s and 10,085 MiB (the runner estimated 9.0 GiB with the figures
       of the unit netlist)
   * - reset test, lite
     - passes: all 13 control outputs are known in every one of the 500
       cycles after reset
     - 216 s and 3,452 MiB
   * - case test, lite
     - passes: the default case (44 APB operations, 3 beats on each stream,
       9 and 13 reads on the two ports, and the completion record) matched,
       485 cycles after reset
     - 203 s and 3,452 MiB
   * - cell comparison, full
     - passes: 68 combinational cell types, 620 0/1 and 10,170 X or Z input
       combinations, no difference
     - under 1 s and 84 MiB
   * - Icarus compile, full
     - both checks in one image
     - 267 s and 14,950 MiB (the runner estimated 13.4 GiB with the
       figures of the unit netlist)
   * - reset test, full
     - passes: all 13 control outputs are known in every one of the 500
       cycles after reset
     - 248 s and 5,205 MiB
   * - case test, full
     - passes: the default case (44 APB operations, 5 beats on each stream,
       8 and 5 reads on the two ports, and the completion record with
       ``CMP_CHECK_ROW`` 2) matched, 523 cycles after reset, as on the RTL
     - 286 s and 5,205 MiB

Before this change the lite checks ran with the platform model of every
cell, as ``--cells platform`` does now (``make gl BUILD=lite
GL_ARGS="--memory-limit 20"``, on a netlist of the same cell counts). They passed with the same cycle counts in 13 min 22 s,
with a compile of 212 s and 14.8 GB and two simulations of 274 s and 303 s
at 6.1 GB each. The full compile then ran out of memory at the 21 GB
address limit (``make gl BUILD=full GL_ARGS="--memory-limit 21"``,
``realloc() ran out of memory`` in ``ivl``, 332 s and 21.5 GB resident),
so neither full check ran.

The top-level test in Verilator (``GL_ARGS="--only top"``) has not run on
a whole-block netlist. Its build of an earlier lite netlist peaked at
6.2 GB in the first Verilator pass, kept that memory while the hierarchical
blocks were built, two at a time at 3 GB or more each, and the kernel ended
it after 549 s.

Earlier runs of each check alone, on a lite netlist of the RTL with the
128-row ring (1,176,279 elaborated cells) and with the runner before the
steps of the memory section, passed too, with compiles of 11.4 GB and
simulations of 4.6 GB.

On that earlier RTL the same case passed in Verilator in the same 508 cycles.

The full build's case also passes on the RTL in Verilator, with the
commands above, in 523 cycles after reset on the present RTL (527 on the
RTL of an earlier run). With copies of its files that expect
``CMP_CHECK_ROW`` to read 3, or ``CMP_INFO`` to read without
``CHECK_FAIL``, it failed on that register there. Those copies have not run
on the full netlist. The copy with ``Cz`` of row 4 changed, made with the
commands of the failing runs above, ran against the image of the full run.
It failed on that beat of stream C in cycle 262, as on the RTL, with exit
code 1 (376 s and 5,205 MiB).

An earlier lite netlist, synthesized before ``tlast`` was gated with
``tvalid``, failed the reset test with ``sa_tlast_o``, ``sb_tlast_o`` and
``sc_tlast_o`` unknown in all 500 cycles. They came from a register slice
without a reset, which loads RAM data while it is empty.

Not checked by ``make gl``:

- a flop without a reset whose input does not depend on unknown state,
  because the reset test holds every input idle
- any top-level test of ``make test``, unless ``GL_ARGS=--verilator`` is
  given, and that check has not passed on a whole-block netlist
- timing, because the netlist runs with zero delay and both simulators
  ignore the cells' specify blocks and timing checks (``make synth`` and
  ``make pnr`` check timing). The gates that ``strip_timing.py`` removes
  feed only those checks
- the data outputs (``prdata_o``, the AR fields, ``tdata`` and ``tuser``),
  which may stay unknown while their valid is low
- the routed netlist of ``make pnr``
- the rewriting of each instance of the whole-block netlists. Every run
  compares each substituted cell type with its platform model, and the
  wiring of the rewrite was proven once, on a unit netlist
- X behaviour in the Verilator top-level test, because Verilator has two
  states and starts from random values. The Icarus case test checks it for
  its one case only
- every top-level test but one

NTT engine at its test configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The shipped NTT netlist (4.7 million cells) is too large for the Icarus
compile on this machine, so ``make gl BUILD=ntt_test`` checks the engine at
its test configuration instead: ``ksv_ntt_top_syn`` with ``Test=1``
(TileLog 6, MaxLog 16, ElemWidth 64). ``make synth BUILD=ntt_test`` writes
that netlist with the flow, config and SDC of ``make synth BUILD=ntt``, and
the build accepts no ``UNIT``. The runner, the cell models and the cell
comparison are those of the SpMV builds. The testbench is
``dv/gl/ksv_ntt_gl_tb.sv``, and there is no Verilator check for this build,
so ``--verilator`` and ``--only top`` are refused.

- The reset test is the one described above, on the nine control outputs
  of the engine: ``pready_o``, ``pslverr_o``, ``irq_o``, ``arvalid_o``,
  ``rready_o``, ``awvalid_o``, ``wvalid_o``, ``wlast_o`` and ``bready_o``.
- The case test runs one forward transform by default,
  ``build_ntt_case.py sizes --cfg test --ks 5 --vectors 2 --seed 600``: two
  vectors of 32 elements on a random 62-bit prime, which share one tile.
  ``dv/gl/ntt_case_to_gl.py`` turns its ``case.txt`` into the APB
  operations, the source image, the expected destination lines and a list
  of counts. The expected lines are the galois results that the builder
  writes into ``case.txt``, never a run of the design. The converter
  refuses what the fixed images cannot model: another configuration, a
  flow other than ``jobs``, a job of more than one pass, a vector without
  its galois result, injected bus errors, expected error records, round
  trips and a line that is both read and written.
- The APB operations write the contexts, enable the DONE and ERROR
  interrupts and the engine, write the descriptor and push it as
  ``dv/ntt/ksv_ntt_tb_top.sv`` does, wait for ``irq_o``, and read
  ``CMP_INFO``, ``CMP_POS``, ``IRQ_STATUS`` (DONE alone),
  ``PERF_BUTTERFLIES_LO``, ``PERF_READ_BEATS_LO`` and
  ``PERF_WRITE_BEATS_LO``, each compared exactly. They then pop the record,
  clear DONE and check that ``irq_o`` falls.
- ARREADY, AWREADY and WREADY stay high. Reads are answered in order, one
  beat per cycle, 20 cycles after the AR handshake, and B follows the last
  W beat of a burst after 20 cycles. Every AR and AW is checked for INCR
  bursts of 64-byte beats, line alignment, 4 KiB crossings and unknown
  bits. A read outside the source image fails, and every W beat is
  compared with its expected line, with WSTRB all ones and WLAST on the
  last beat. Every destination line must be written exactly once. The test
  also fails on an X on a valid or ``irq_o``, on ``rready_o`` low before
  the first read or unknown after it, on ``bready_o`` low, on an APB wait
  state or PSLVERR, and on the watchdog (20,000 cycles plus 50 per APB
  operation and 20 per butterfly).

The testbench was brought up on the RTL in Verilator, where the default
case passes in 800 cycles after reset, and so do
``dv/tests/cases/ntt_tiny_p17.txt`` (six jobs with pre- and post-scales, 2,528
cycles) and ``sizes --ks 6 --vectors 3`` (two tiles, 1,076 cycles). A copy
of the default case's expected lines with one value changed failed there on
that line.

.. code-block:: sh

   python3 dv/gen/build_ntt_case.py sizes --cfg test --ks 5 --vectors 2 --seed 600 --out build/glntt/case
   python3 dv/gl/ntt_case_to_gl.py build/glntt/case --out build/glntt/files
   verilator --binary --timing --timescale 1ns/1ps --top-module ksv_ntt_gl_tb \
       -Mdir build/glntt/obj -o sim -f rtl/ksv_ntt.f dv/gl/ksv_ntt_gl_tb.sv
   build/glntt/obj/sim +case_dir=build/glntt/files

We ran ``make synth BUILD=ntt_test`` and then ``make gl BUILD=ntt_test
GL_ARGS="--memory-limit 10"`` on the present RTL, beside a layout run of
another block, and both checks passed. Times are wall-clock times on the
loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - step
     - result
     - time and peak memory
   * - synthesis
     - 688,205 cells and 39 macros, worst setup slack +36.9 ps at the slow
       corner
     - 21 min in all, timing in OpenSTA at 1,837 MiB
   * - cell comparison
     - passes: 70 combinational cell types, 996 0/1 and 30,418 X or Z input
       combinations, no difference
     - 2 s and 36 MiB
   * - Icarus compile
     - both checks in one image
     - 81 s and 4,141 MiB
   * - reset test
     - passes: 9 of 9 control outputs known in all 500 cycles after reset
     - 135 s and 1,469 MiB
   * - case test
     - passes: 81 APB operations, 2 reads and 2 writes of 32 beats, all 32
       result lines match galois, 800 cycles after reset
     - 275 s and 1,469 MiB

The first run of the reset test, on the RTL before, failed because
``wlast_o`` was unknown in all 500 cycles. ``w_last`` in ``ksv_ntt_store``
compared the beat count with the head of the burst-length FIFO, whose
storage has no reset, so the head was X while the FIFO was empty and
``wvalid_o`` low. ``w_last`` is now gated by the FIFO's valid (DR32). This
changes it in no cycle where it is used, because every use is qualified by
the W handshake, which needs that valid.

Both checks fail on a planted fault. These runs were made on the netlists
of the first runs, 688,040 and 688,150 cells. With the cell of ``add_full[3]`` in
``ksv_modadd`` (instance ``_2981_``, placed in both lanes) changed from
XNOR2 to XOR2 by ``dv/gl/swap_cell.py``, the case test failed on the first W
beat (line ``0x10004000``, cycle 518) and stopped at 20 wrong lines, exit
code 1. With the reset of ``ar_valid_q`` in ``ksv_ntt_load`` removed by
``plant_fault.py`` on a netlist with the gated ``w_last``, the reset test failed
with ``arvalid_o`` unknown in all 500 cycles.

.. code-block:: sh

   python3 dv/gl/swap_cell.py <netlist> build/glfault/xor.v '^_2981_$' \
       XNOR2x2_ASAP7_75t_R XOR2x2_ASAP7_75t_R --module ksv_modadd
   python3 dv/gl/run_gl.py --build ntt_test --netlist build/glfault/xor.v --only case
   python3 dv/gl/plant_fault.py <netlist> build/glfault/arvalid.v ar_valid_q --module ksv_ntt_load
   python3 dv/gl/run_gl.py --build ntt_test --netlist build/glfault/arvalid.v --only xreset

Not checked at this build: the shipped configuration, transforms of more
than one pass, the queued and abort flows, bus errors and back-pressure on
the AXI ports, because the fixed images and ready signals of the testbench
do not model them.

NTT engine
----------

The NTT engine has its own reference model and testbenches, written from
``doc/ntt_interface.rst`` and the unit contracts of
``doc/ntt_microarchitecture.rst`` without the RTL. Its tests are in the same
manifests and runner as the SpMV engine's, with builds named ``ntt_*``,
``ksv_ntt_*`` and ``ksv_modsub_*``.

Unit testbenches:

- ``dv/unit/ksv_modsub`` checks the modular subtractor at 64 and 256 bits
  (edges, random, reset, galois vectors).
- ``dv/unit/ksv_ntt_tile`` checks the bank map exhaustively at TileLog 6 and
  12 over every tile shape, for bijection and for every access group of the
  contract with one and two lanes, and writes and reads every buffer through
  every port group.
- ``dv/unit/ksv_ntt_bfly`` runs the lanes with the tile buffers on whole
  tiles of every shape at TileLog 6 and of a sample at TileLog 12, at 64 and
  256 bits, one and two lanes, both domains, moduli of 64 to 255 bits,
  padding columns, abandon and back-to-back tiles. Each column is checked
  against the DFT computed by ``dv/tb/ksv_ntt_model_pkg.sv``, which is itself
  checked against galois. It also checks the write pattern against the
  read pattern of the lane latency earlier, its own hazard scoreboard and
  the issue rate of a full tile.
- ``dv/unit/ksv_ntt_twiddle`` reads the whole table of each lane and checks
  every factor of every stream kind against the formula at the element's
  place in the load or store order, for k from 1 to 16 at TileLog 6 and a
  sample at TileLog 12, with random backpressure, restarts, abandon and a
  following job on another modulus. One stream alone must give at least
  0.95 factors per cycle over a tile. The stall tests hold the consumer's
  ready low for two to three multiplier latencies, among other points
  exactly where a tile that advances its seed starts with a full factor
  queue. With the seed-step fix of the twiddle stream reverted on a copy,
  all four stall tests fail on the first multi-pass job.
- ``dv/unit/ksv_ntt_seq`` checks the sequencer against a model built from
  the specification and the unit contracts. It covers the descriptor checks,
  the split and the commands of every tile (the model's segment shapes are
  checked against the split tables for every k of the build at time 0), the
  buffer phases, the barrier, the job-start and record cycles, event
  ranking, abort and drain. Its stand-ins for the other units follow the
  unit contracts, including load dones out of command order. A test ends at
  its first failed check, and a job that shows no handshake, completion,
  event or record for 10,000 cycles fails as hung. ``perf_tile_wait_o`` is
  checked in every cycle from the hand-off to the record against the rule
  of the unit contract. Under abandon the cycles before ``bf_idle`` is first
  high are not checked, because the contract does not say when an abandoned
  tile leaves the lanes. The testbench assumes that buffers in the load phase
  go to tiles in command order.
- ``dv/unit/ksv_ntt_scale`` checks every product against a b R^-1 mod p, the
  order and meta on each side, pairing, turn-taking, ``idle``, one side held
  back while the other keeps its rate, and abandon. A result that is not
  taken must stay valid and unchanged. In the stall tests a side whose
  results are held back must take no pair and must offer a result for 200
  cycles, and no side may hold more pairs than it held then. That count is
  44 pairs at 256 bits and 20 at 64 bits (``make test``,
  ``ntt_scale_w256_stall`` and ``ntt_scale_w64_stall``). It is not checked
  against a depth, because the unit notes give none.
- ``dv/unit/ksv_ntt_load`` and ``dv/unit/ksv_ntt_store`` check each unit
  against a model of its contract written from the specification and the
  unit notes. From every command taken the model gives the bursts (cut at
  1 KiB and stopped before the first burst past 2^64), the address and tile
  place of every element, the factor order and the beat packing. Every AR or
  AW, R or W beat, buffer access, scale element, completion pulse and event
  is checked against it, with the burst limits, the halt after an event, the
  rules under abandon and the first W beat in the cycle of its AW
  (``ntt_store_w_first``, ``ntt_store_test_w_first``). The scale stand-in
  pairs the n-th element of a side with the n-th factor but does not
  multiply, so the products are checked by the scale unit's own test and at
  the top level. The cycle of an ``ADDRESS_RANGE`` event is checked only
  against a lower bound.

The top-level testbench (``dv/ntt``) drives ``ksv_ntt_top`` through the APB
host of the SpMV testbench and an AXI memory with a read and a write port
(``dv/tb/ksv_tb_ntt_mem.sv``). The memory has 50 to 300 cycles of latency,
random gaps on all five channels and injected SLVERR and DECERR on chosen R
beats and B responses. It can hold AWREADY until the first or every W beat
of the burst has arrived, as an AXI subordinate may. It computes the burst plan of every job from the
specification's tables and fails any AR or AW out of that order, any burst
against the burst rules or outside its vector's regions, any request that
rises from the third cycle after an ending event, and any write to a job's
regions after its record. The reference model (``dv/ntt/ksv_ntt_model.sv``)
computes the formula directly up to 64 points and by a plain radix-2
transform above, and the Walsh-Hadamard form for a root of one.
``dv/gen/build_ntt_case.py`` builds the inputs and checks the model against
galois on every job small enough. Every job's record is checked exactly.
The counters are checked for a job that runs alone: ``READ_BEATS``,
``WRITE_BEATS`` and ``PORT_STALLS`` exactly, ``BUTTERFLIES`` exactly for
a job that ends OK or with a bad descriptor, ``TILE_WAITS`` exactly for a
bad descriptor and otherwise only against ``CYCLES``, and ``CYCLES``
exactly for a bad descriptor and for a job pushed to an idle engine
(``ntt_test_start_timing``) and otherwise within bounds, because the start
and record cycles of other jobs are not seen at the ports.

The top-level tests cover every k of the test configuration (one to four
passes), k = 1, 11, 12, 13 and 16 in the shipped configuration, both scales
and round trips, batches up to 65,535 vectors, moduli of 64 to 255 bits in
both domains, the source equal to the destination and to the scratch, read
and write errors, a destination across 2^64 on the write side
(``ntt_*_write_range``), DR16, aborts around the last AW and the last response,
three events in one cycle (also in a tile shared by several vectors), an
abort at the pass barrier, aborts from two cycles before the push of a job
to four cycles past its first AR (except the setup cycle of the push and the
two after it, which one APB host cannot reach), reset under traffic, the
register sweep and the refusal rules, the timing of ``irq_o``, a subordinate
that holds AWREADY for the first or every W beat of a burst, and the rate
targets. A build of the test configuration at two contexts (``ntt_ctx2``)
runs jobs on the absent contexts 2 and 3 and checks that their registers are
unmapped.

Not run at the top level: a three- or four-pass transform in the shipped
configuration (k of 23 or more), which runs only in the sequencer's and the
twiddle unit's tests.

NTT rules and their tests
~~~~~~~~~~~~~~~~~~~~~~~~~

We went through ``doc/ntt_interface.rst`` and ``doc/ntt_registers.rst`` rule
by rule and looked for the test whose checks see each rule at the ports or
registers. Test names drop the ``ntt_test_`` prefix. "Every job" means a
check that the memory model or the record check makes on every job of every
top-level test. The rules that no test checks are listed after the table.

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - rule
     - tests
     - check
   * - reset values, empty queues, ``irq_o`` low after reset
     - ``regs``, ``reset_traffic``, ``reset_queues``
     - generated reset sweep, ``STATUS``, ``irq_o``
   * - valids low and ``rready`` high after reset, ``bready`` high out of
       reset
     - every test
     - memory model from the fourth cycle after the release
   * - valids and ``irq_o`` low while reset is asserted, with the reset
       falling between clock edges
     - ``reset_queues``
     - every clock edge in reset
   * - reset in mid-job with jobs queued, records waiting and causes
       pending
     - ``reset_traffic``, ``reset_queues``
     - reset sweep, then jobs queued from the reset pointers
   * - ``CAPS`` fields
     - ``regs``, ``ctx2_regs``
     - reset value, ``NUM_CONTEXTS`` against the build
   * - the transform, both scales, forward, inverse and coset
     - ``k01`` to ``k16``, ``scales_*``, ``edges``, ``case_p17``
     - every element against the model, round trips
   * - either domain, moduli of 24 to 62 bits (64 to 255 bits shipped)
     - ``moduli``, ``ntt_ship_moduli_*``
     - model, round trips
   * - w = 1 gives the Walsh-Hadamard form
     - ``edges_roots``
     - model and galois
   * - source equal to the destination or to the scratch
     - ``overlap``
     - model
   * - a job sees every write of the jobs before it
     - ``scales_queued``
     - inverse jobs queued behind the forward jobs they read, round trips
   * - bits above 63 ignored on read and written as 0
     - every job
     - noise above bit 63 in every source, every W beat
   * - staging registers keep their values after ``JOB_PUSH``, and a
       queued job keeps the descriptor of its push
     - ``reg_access``, ``ctx2_regs``, ``sizes_queued``
     - readback of every staging word, queued jobs against the model
   * - a job leaves the queue only with ``ENABLE`` set, record room and no
       job without its record
     - ``enable_flush``, ``flush_waiting``, ``regs``, ``sizes_queued``
     - ``STATUS``, no AR of a held job, the leave in the cycle after the
       pop that makes room
   * - a job pushed with setup P to an idle engine leaves in P + 1 and
       starts in P + 3
     - ``start_timing``
     - ``STATUS`` from P + 2 to P + 6, start from ``CYCLES`` and ``irq_o``
   * - a bad descriptor makes no access and writes its record two cycles
       after its start, with ``CYCLES`` 3
     - ``bad_desc``, ``ctx2_jobs``, ``start_timing``
     - no AR or AW outside the plan, ``irq_o`` at P + 7, ``STATUS`` and
       ``IRQ_STATUS`` from P + 2 to P + 8
   * - the next job leaves in the cycle after the record
     - ``start_timing``
     - two queued bad descriptors, ``STATUS`` from E + 2 to E + 12 after
       the ``ENABLE`` write E
   * - the record waits for every read and write response
     - every job with ``irq_o`` enabled
     - memory model at the rise of ``irq_o``
   * - completion record fields, ``VALID`` low with an empty queue
     - every record, ``regs``, ``ctx2_regs``
     - every field
   * - tiles, segments, offsets, order of ARs and AWs, no scratch access
       in one pass
     - every job
     - memory model against the split tables
   * - the first read of (p + 1, v) waits for every B of (p, v)
     - every multi-pass job, ``abort_barrier``
     - every cycle of a raised AR
   * - 1 KiB cut, 1 to 16 beats, INCR, ``AxSIZE`` 6, ``AxCACHE``,
       ``AxPROT``, ``AxID`` 0, ``WSTRB``, ``WLAST``, burst limits in flight
     - every burst
     - memory model
   * - W may complete before the AW handshake, no gap, no W before its AW
     - ``aw_wait_first``, ``aw_wait_all``, every burst
     - AWREADY held for W, gap check, W lead check
   * - OKAY and EXOKAY are success
     - ``exokay``
     - every OKAY reaches the engine as EXOKAY
   * - SLVERR and DECERR on any R beat and B response, with ``RESP`` and
       the burst's pass and vector
     - ``read_error_*``, ``write_error``, ``dr16_lanes``,
       ``errors_random``, ``error_walk``
     - record, and one run per burst of a two-pass job and of a job of
       shared tiles
   * - every ``BAD_DESCRIPTOR`` cause
     - ``bad_desc``, ``ctx2_jobs``
     - record, no handshake and untouched regions for an absent context
   * - ``ADDRESS_RANGE``, the burst not raised
     - ``address_range_*``, ``write_range``, ``bad_desc``
     - record, memory model
   * - the first event ends the job, later ones are not recorded
     - ``read_error_first_beat``, ``abort_last_b_werr``, ``errors_random``
     - record
   * - events in one cycle ranked by (pass, vector), read, write, abort,
       and a response error before an address error
     - ``same_cycle_*``, ``address_range_errors``
     - events released in one cycle
   * - after the event no AR or AW from the third cycle, raised requests
       held, every W beat sent, read data dropped
     - every error and abort test
     - memory model
   * - ``ABORTED`` with the first tile not stored, in every phase
     - ``abort_random``, ``abort_batch``, ``abort_walk``,
       ``abort_walk_aw_wait``, ``abort_barrier``, ``ctrl_bits``
     - 40 aborts spread over each job, also with AWREADY held for every W
       beat
   * - an abort acts from the cycle after the start to the cycle before
       the record, never on a bad descriptor or a later job
     - ``abort_start``, ``abort_start_two_pass``, ``ctrl_bits``
     - aborts from P - 2 on, a queued job of the same id
   * - an abort after the last AW handshake is ignored, one in its cycle
       names the last tile, a write error still wins
     - ``abort_last_aw``, ``abort_last_aw_single``, ``abort_last_b``,
       ``abort_last_b_werr``
     - aborts placed around the last AW and the last B
   * - an abort naming another id does nothing
     - ``abort_random``, ``abort_start``
     - record
   * - RW fields, bits without a field read 0, byte strobes, no change
       without strobes, ``PADDR[1:0]`` and ``PPROT`` ignored, element
       registers hold 256 bits
     - ``reg_access``
     - every RW register of the map
   * - RO registers refuse writes of any strobes, holes, absent contexts
     - ``reg_access``, ``regs``, ``ctx2_regs``
     - every RO register, hole probe
   * - ``ABORT``, ``FLUSH`` and ``ABORT_JOB`` read 0, ``ABORT`` needs
       byte 0, ``ABORT_JOB`` bytes without strobes are 0
     - ``reg_access``, ``ctrl_bits``
     - readback, reads continue after writes that must not abort
   * - ``STATUS`` fields, ``BUSY`` while a job runs
     - ``regs``, ``start_timing``, ``ctrl_bits``, ``reset_queues``,
       ``flush_waiting``, ``enable_flush``
     - every field
   * - refusals, and none for a write without strobes
     - ``regs``, ``push_full``, ``record_meet``, ``ctx2_regs``,
       ``reg_access``, ``ctrl_bits``
     - PSLVERR and the state after it
   * - refusals act on the state of the setup cycle
     - ``push_full``, ``record_meet``
     - transfers placed around a leave and a record
   * - ``ENABLE`` and ``FLUSH`` act only on queued jobs
     - ``enable_flush``, ``flush_start``, ``disable_start``,
       ``flush_waiting``
     - writes placed around a leave, a job held by a full completion queue
   * - several ``CTRL`` bits in one write
     - ``enable_flush``, ``flush_start``, ``ctrl_bits``
     - ``ENABLE`` with ``FLUSH``, ``ABORT`` with ``FLUSH``, ``ABORT``
       with ``ENABLE`` cleared
   * - a push in the cycle a job leaves, a pop in the cycle a record
       arrives behind another
     - ``push_meet``, ``pop_meet``
     - order, descriptors and head record
   * - ``DONE`` and ``ERROR`` causes, write-1-to-clear
     - every lone job, ``regs``, ``reg_access``
     - ``IRQ_STATUS`` against the records popped
   * - ``irq_o`` changes in the second cycle after a write that enables,
       disables or clears the last enabled cause
     - ``irq_timing``, ``irq_enable``
     - edges of ``irq_o``
   * - a cause raised in the cycle of its clear stays set
     - ``irq_meet``
     - clears placed around the record
   * - counters cleared at the start and held after the record
     - every lone job, ``ctrl_bits``
     - counters after an abort and FLUSH
   * - ``READ_BEATS``, ``WRITE_BEATS``, ``PORT_STALLS``, ``BUTTERFLIES``
       with padding
     - every lone job
     - exactly (``BUTTERFLIES`` for OK jobs and bad descriptors)
   * - ``CYCLES`` and ``TILE_WAITS``
     - ``start_timing``, every lone job
     - exactly for bad descriptors and idle pushes, otherwise within
       bounds

No test checks these rules:

- ``rready`` is low only while the engine cannot take a beat, because the
  condition is internal.
- The ``_LO``/``_HI`` capture of the counters, because every counter stays
  below 2^32.
- ``irq_o`` in every cycle. It is checked on its edges and at chosen points.
- ``CMP_INFO`` and ``CMP_POS`` reading 0 with the completion queue empty,
  which the reset sweep checks only after reset.
- The first APB transfer after the release of reset. The testbench waits
  four cycles, the earliest that the specification allows.
- The outcomes the specification leaves free or undefined: overlapping
  regions, roots of lower order than N other than 1, inputs at or above p,
  and the counters of a job that ends early beyond its beats.

The barrier and W-lead checks were not shown to fire on a planted fault.
Their logs give the cycles they looked at (2,851 to 52,722 raised AR cycles
for k = 11 to 16).

Not run for the NTT engine: layout, and gate-level tests at the shipped
configuration. These are listed
in the README's known issues. Its proofs are described in ``doc/formal.rst``
and its mutants in ``doc/mutants.rst``.
