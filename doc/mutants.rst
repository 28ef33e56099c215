Mutation tests
==============

The mutants are deliberate test bugs. Each is a one-line fault in the RTL that
``make mutants`` applies to its own copy of the tree under ``build/mutants/``
and runs against one test. The faults never enter ``rtl/`` and no build option
selects them. We use them to show that the tests catch faults of the kind a
designer makes: a wrong operand, an inverted condition, a dropped handshake
term, a slice off by one or a wrong reset value.

Each engine has 30 mutants in a table of its own, ``dv/mutants/mutants.txt``
for the SpMV engine (rows m01 to m30) and ``dv/mutants/ntt_mutants.txt`` for
the NTT engine (rows n01 to n30). Each row gives the unit, the file, the line
in the present RTL, the class (control or datapath), the old and new text,
the catching test and the expected result. ``dv/mutants/mutants.py`` reads
both tables, and ``make mutants ENGINE=spmv`` or ``ENGINE=ntt`` runs one of
them.

Drawing the lines
-----------------

The SpMV candidates are the logic lines of the eight units, that is
``rtl/ksv_<unit>*.sv`` for each unit with ``ksv_modadd.sv`` counted under
``ksv_acc``. Blank lines, comments, declarations, port lists, instance
connections and everything between ```ifndef SYNTHESIS`` and ```endif``
(the assertions) are left out. ``mutants.py candidates`` prints the list as
``file:line``, and the draw shuffles it once with a fixed random source::

    python3 dv/mutants/mutants.py candidates | shuf --random-source=<(yes)

We took the lines in drawn order until 15 control and 15 datapath faults were
placed. Control means state machines, handshakes, counters, pointers, flags
and compares. Datapath means values that are carried or computed (elements,
addresses, row numbers, identifiers and the values software reads). The draw
was made on the RTL of commit 26e2b16, and running the same command on that
RTL (``git archive 26e2b16 rtl``) repeats it. The line numbers of the table
have since been moved to the present RTL. Six drawn lines were not used, and
the table header lists them at their numbers in the draw:

- three lines whose value is always overwritten before it is read, so no
  one-line fault on them can change any behaviour (a reset value cleared
  again at job start, a value cleared and then loaded before use, and a
  default whose fields are all assigned below it);
- three control lines drawn after the control half was full.

The faults landed in seven of the eight units. No drawn line fell in
``ksv_mont``, and the three ``ksv_acc`` faults are all in ``ksv_modadd.sv``.

The NTT candidates are the logic lines of ``rtl/ksv_ntt_*.sv`` and
``rtl/ksv_modsub.sv`` by the same rule, 1,831 lines in all. The synthesis
wrapper ``ksv_ntt_top_syn.sv`` is left out, because it only flattens ports
and no simulation test runs it. The draw was made once, on the RTL of commit
86c828c::

    python3 dv/mutants/mutants.py candidates --engine ntt | shuf --random-source=<(yes)

The 15 control lines were placed by draw 26 and the 15 datapath lines by
draw 48. Eighteen of the first 48 drawn lines were not used, and the table
header lists each with its reason:

- ten control lines drawn after the control half was full;
- five reset values or defaults that are loaded again before anything reads
  them (``offset_q`` of the twiddle stream, ``job_q`` of ``ksv_ntt_regs``,
  and ``vector_stride_q``, ``pass_step0_q`` and ``pass_ld_stride_q`` of
  ``ksv_ntt_seq_gen``);
- the default of ``ld_factor_next``, whose fields are all assigned below it;
- the ``default`` branch of the sequencer state machine, whose four states
  are all listed;
- a line of ``ksv_ntt_pkg::bit_reverse``, which no RTL calls.

The faults landed in seven units: ``ksv_ntt_regs`` (7), ``ksv_ntt_seq``
with ``ksv_ntt_seq_gen`` (9), ``ksv_ntt_load`` with ``ksv_ntt_bursts`` (6),
``ksv_ntt_tile`` (3), ``ksv_ntt_bfly`` (3), ``ksv_ntt_scale`` (1) and
``ksv_ntt_store`` (1). No drawn line fell in the twiddle unit, the
multiplier, the queues, ``ksv_ntt_top`` or ``ksv_modsub``.

Applying and running
--------------------

A mutant is applied by replacing its old text, which must occur exactly once
in the file. Otherwise the mutant is reported as not applied and the target
fails. Matching by text rather than by line number keeps the table valid
while the RTL moves. Where the drawn line alone is not unique, the old text
also holds the line above it (or, in the NTT table, the line above or below
it), joined by ``\n``.

``make mutants`` first runs every catching test on an unmodified copy, then
builds and runs each mutant in its own copy, with as many runs in parallel as
``JOBS`` (the core count by default). Each run uses ``dv/run_tests.py`` with
one test selected, so the build options, plusargs, seed and pass rule are those
of ``make test``. These are the differences:

- the builds carry no coverage instrumentation;
- every build is compiled at ``-O0`` (``run_tests.py --low-opt``), also
  ``ntt_test``, which ``make test`` compiles at ``-O1``, because a mutant
  runs one short test and its build is most of its time. This cut
  ``make mutants ENGINE=ntt`` from 1,576 to 1,229 CPU seconds with the same
  outcomes, in one run each on the loaded machine;
- Verilator's C++ is compiled through ccache (``OBJCACHE=ccache``, cache in
  ``build/mutants/ccache``). A mutant changes the model's root header, so the
  model's own files are compiled again, and the Verilator runtime and the
  untouched files come from the cache. The mutants of a build start after
  its clean run has filled the cache.

The outcome of each run is one of these:

.. list-table::
   :header-rows: 1

   * - outcome
     - meaning
   * - killed
     - the test failed by its own checks, an assertion or its cycle watchdog
       (the log holds ``TEST FAILED``, ``%Error`` or ``%Fatal``)
   * - survived
     - the test passed
   * - waived
     - the test passed and the table waives the mutant with a reason
   * - unbuilt, timeout, crash, unclear
     - the build failed, the runner's wall-clock limit was hit, the
       simulation died on a signal, or the log shows none of the above

An equivalent mutant is not simulated. Its SymbiYosys proof is run instead,
and it passes when both the proof and its cover task pass. A table must hold
exactly 30 rows, 15 of them in control logic, with at most two waived. Only
killed, equivalent and waived count as a pass. The target prints one line per mutant
and a summary line, and it fails on any other outcome, on a mutant that could
not be applied and on a catching test that fails on the clean tree.

Choosing the catching test
--------------------------

Each mutant names the cheapest test we found that kills it. We ran the tests
of the mutant's own unit testbench in order of their clean run time and took
the first one that failed, on the RTL of the draw and at the old fixed seed.
The run below confirms every kill on the present RTL with each test's own
seed. Unit testbenches build in well under the time of a top-level build,
and none of the SpMV lines needed the top level.

The NTT catching tests were found the same way, at each test's own seed, on
one build of each unit testbench (``ntt_load_test``, ``ntt_seq_test``,
``ntt_store_test``, ``ntt_scale_w64``, ``ksv_ntt_tile_test`` and
``ntt_bfly_t6_w64_l1``). ``ksv_ntt_regs`` has no unit testbench, so its
mutants run against top-level tests of the ``ntt_test`` build, tried in the
order ``ntt_test_k01``, ``enable_flush``, ``bad_desc``, ``irq_timing``,
``regs`` and ``push_full``. n29 passed all six and is caught by
``ntt_test_moduli``, the first test we tried that runs a job on context 3.

The sequencer testbench stops at its first failed check and fails a job
that shows no handshake, completion, event or record for 10,000 cycles, so
its mutants end within seconds:

- n21 is caught by the checks of ``ntt_seq_abort_last`` in about a second;
- n07 fails every test of the ``ntt_seq_test`` build by cycle 75, and is
  caught by ``ntt_seq_rank``, the cheapest of them on the clean tree;
- n12 hangs the first compute and fails 11 of the 14 tests at about cycle
  10,020. It is caught by ``ntt_seq_abort_end``, the cheapest of the 11.

Each of n07 and n12 was applied by hand to a copy of the tree and run
against the 14 tests of the build. Earlier they ran against
``ntt_test_k01``, because the testbench then ran to its watchdog of
4,000,000 cycles after an error.

SpMV engine results
-------------------

The results below are from one ``make mutants JOBS=2`` on the present RTL.
It passed, and every catching test passed on the clean tree.

The ``ksv_coef`` rows changed when the miss buffer was removed. Rows 15 and
24 lost their lines and were drawn again from the ``ksv_coef`` files, as the
table file describes, so these two lines were not drawn with the others.
m15 now makes a miss stall even when it merges or takes the bypass, and m24
counts at most one of the releases and give-backs that reach one fill
register in a cycle. m15 is killed by an assertion of ``ksv_coef_fill`` in
``coef_full_stall``, and m24 by the cycle watchdog of ``coef_drain_first``,
because the register is never freed.

.. list-table::
   :header-rows: 1

   * - unit
     - control
     - datapath
     - killed
     - equivalent
     - waived
     - survived
   * - ``ksv_regs``
     - 2
     - 6
     - 6
     - 1
     - 1
     - 0
   * - ``ksv_struct``
     - 6
     - 2
     - 7
     - 0
     - 1
     - 0
   * - ``ksv_coef``
     - 3
     - 2
     - 5
     - 0
     - 0
     - 0
   * - ``ksv_gather``
     - 2
     - 0
     - 2
     - 0
     - 0
     - 0
   * - ``ksv_out``
     - 2
     - 1
     - 3
     - 0
     - 0
     - 0
   * - ``ksv_small``
     - 0
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ``ksv_acc`` (``ksv_modadd``)
     - 0
     - 3
     - 3
     - 0
     - 0
     - 0
   * - total
     - 15
     - 15
     - 27
     - 1
     - 2
     - 0

Equivalent, waived and surviving SpMV mutants
---------------------------------------------

- m20 (``record_o.job_id`` taken from the queue output ``desc_i`` instead of
  the sequencer's copy) is equivalent. The job queue RAM is read only on a
  pop and holds its output until the next one, so both carry the running
  job whenever a completion record is written. ``ksv_regs_record_fv.sby``
  proves this with abc pdr (unbounded) on the unmodified ``ksv_regs``, and its
  cover task shows a record being written. eqy was not used for it, because
  eqy compares the two designs with their registers matched and these differ
  only through a state that is never reached.
- m11 (``job_o`` built from ``desc_i`` instead of the sequencer's copy) is
  waived. For the same reason it differs only before the first job and in
  the fetch cycle, when every unit is idle, but ``job_o`` is a port of
  ``ksv_regs``, so the difference is visible there and no unit-level proof
  can hide it.
- m19 (the row queue write pointer advanced on ``in_valid_i`` instead of on
  ``push``) is waived. The two differ only when a write meets a full queue,
  which the queue's own assertion ``p_no_overflow`` rules out in every test.
- m06 (the cache merge counter fed from the cache hit event) survived every
  test of the ``ksv_regs`` testbench until ``regs_perf_walk_full`` was added,
  because ``regs_perf_full`` drives all eight event inputs together. The new
  test raises one event input at a time and kills it.

SpMV run time
-------------

Compiling the testbenches is nearly all of the cost. The run of the results
above started with an empty ``build/mutants/`` (cold compiler cache) and
took 559 s of wall time at ``JOBS=2`` on a shared machine with a load of 12
to 16 on 8 cores, and 941 CPU seconds in all (806 s user, 135 s system,
from ``/usr/bin/time``). An earlier cold run, at a load of about 20, took
989 s of wall time and 962 CPU seconds. Of those, the 29 mutant builds took
646 s, their simulations 33 s, the proof about 20 s, and the seven clean
builds and the runner took the rest.

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - how it was found
   * - wall time at ``JOBS=2``, loaded machine, cold cache
     - 559 s
     - measured, ``make mutants JOBS=2``
   * - CPU time, cold cache
     - 941 s
     - measured, same run
   * - wall time on 2 free cores
     - about 8 min
     - estimated, CPU time over 2
   * - wall time on 8 cores
     - about 3 min
     - estimated, the slowest cold clean build (``regs_full`` or ``struct``)
       followed by its slowest mutant

After the NTT table was added we ran the SpMV table again, cold, with
``make mutants ENGINE=spmv JOBS=2``. It gave the same results in 515 s of
wall time at a load of about 7, and 1,016 CPU seconds (869 s user, 147 s
system).

A mutant build takes 6 to 55 CPU seconds, depending on how much of the
generated C++ its change touches, and the ``ksv_regs`` and ``ksv_struct``
mutants cost the most. We did not run the target on 8 free cores, nor pin a
run to two cores with ``taskset``, because the machine was shared.

NTT engine results
------------------

The results below are from one ``make mutants ENGINE=ntt JOBS=2`` on the
present RTL. It passed, and every catching test passed on the clean tree.
No NTT mutant is waived.

.. list-table::
   :header-rows: 1

   * - unit
     - control
     - datapath
     - killed
     - equivalent
     - waived
     - survived
   * - ``ksv_ntt_regs``
     - 4
     - 3
     - 6
     - 1
     - 0
     - 0
   * - ``ksv_ntt_seq`` (with ``ksv_ntt_seq_gen``)
     - 6
     - 3
     - 9
     - 0
     - 0
     - 0
   * - ``ksv_ntt_load`` (with ``ksv_ntt_bursts``)
     - 1
     - 5
     - 6
     - 0
     - 0
     - 0
   * - ``ksv_ntt_tile``
     - 1
     - 2
     - 3
     - 0
     - 0
     - 0
   * - ``ksv_ntt_bfly``
     - 2
     - 1
     - 3
     - 0
     - 0
     - 0
   * - ``ksv_ntt_scale``
     - 0
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ``ksv_ntt_store``
     - 1
     - 0
     - 1
     - 0
     - 0
     - 0
   * - total
     - 15
     - 15
     - 29
     - 1
     - 0
     - 0

Equivalent and surviving NTT mutants
------------------------------------

- n01 (the completion queue of ``ksv_ntt_regs`` popped by a ``CMP_POP``
  write without the ``cmp_valid`` term) is equivalent. ``ksv_fifo`` already
  forms its pop as ``out_valid_o && out_ready_i``, and ``cmp_pop`` drives
  nothing but ``out_ready_i``, so the term only repeats that gate.
  ``ksv_ntt_cmp_pop_fv.sby`` runs two FIFOs of the completion queue's type
  and depth side by side, one popped each way, and proves by k-induction
  (smtbmc with yices, depth 4, unbounded) that their outputs and their
  occupied entries stay equal. Its cover task reaches a pop write refused on
  the empty FIFO and a later pop of its last record. The step from the FIFO
  to ``ksv_ntt_regs`` rests on reading the RTL, where ``cmp_pop`` has no
  other load. We tried eqy on the whole of ``ksv_ntt_regs`` first, and its
  partition step did not finish in 10 minutes.
- n19 (a write that clears an ``IRQ_STATUS`` cause given priority over the
  same cause raised in that cycle) survived the six top-level tests of the
  first list, ``ntt_test_irq_timing`` among them, because no test cleared a
  cause in the cycle it was raised. The new test ``ntt_test_irq_meet`` kills
  it. It finds the record cycle with a ``STATUS`` sweep, as
  ``ntt_test_record_meet`` does, and then clears ``DONE`` in each of the six
  cycles around it. ``DONE`` must stay set after a clear up to the
  record cycle and be gone after a later one, and n19 fails at the record
  cycle itself. Its case comes from the ``abort`` scenario of
  ``dv/gen/build_ntt_case.py``, which writes one job and the flow named by
  ``--flow`` (here ``irq_meet``).

NTT run time
------------

Compiling is again most of the cost. The run of the results above started
with an empty ``build/mutants/`` (cold compiler cache) and took 719 s of wall
time at ``JOBS=2`` on the shared machine at a load of about 10 on 8 cores,
and 1,388 CPU seconds in all (1,234 s user, 154 s system, from
``/usr/bin/time``). The eight mutants that run at the top level, the seven of
``ksv_ntt_regs`` with n07 and n12, took 616 of the 1,119 s of mutant wall
time, because each one rebuilds the changed part of the ``ntt_test`` model
(60 to 100 s each). The unit-level mutants took 5 to 64 s each, and the
proof of n01 took 3 s. Every catching test simulates for less than 10 s on
the clean tree.
These figures were measured while n07 and n12 still ran against
``ntt_test_k01``, and were not measured again after they moved to the
sequencer unit tests.

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - how it was found
   * - wall time at ``JOBS=2``, loaded machine, cold cache
     - 719 s
     - measured, ``make mutants ENGINE=ntt JOBS=2``
   * - CPU time, cold cache
     - 1,388 s
     - measured, same run
   * - wall time on 2 free cores
     - about 12 min
     - estimated, CPU time over 2

An earlier cold run of the same table with n07 and n12 on ``ntt_seq_bad``
took 800 s of wall time and 1,521 CPU seconds, 133 s more, because the two
simulations ran to the watchdog.

``make mutants`` runs both tables in one pool, so the NTT table adds about
1,400 CPU seconds to the 1,016 of the SpMV table, about 2,400 in all with a
cold cache. That total is the sum of the two measured runs above. We did not
time one run of both tables.

Tools
-----

The target needs ``ccache`` and SymbiYosys with the abc and yices engines
(``sby``, ``yosys-abc``, ``yices-smt2``), besides the simulator. It stops with a
message when ``ccache`` or ``sby`` is missing. ``shuf`` is needed only to
repeat the draw.

