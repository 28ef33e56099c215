Mutation tests
==============

The mutants are deliberate test bugs. Each is a one-line fault in the RTL that
``make mutants`` applies to its own copy of the tree under ``build/mutants/``
and runs against one test. The faults never enter ``rtl/`` and no build option
selects them. We use them to show that the tests catch faults of the kind a
designer makes: a wrong operand, an inverted condition, a dropped handshake
term, a slice off by one or a wrong reset value.

The table is ``dv/mutants/mutants.txt``. Each row gives the unit, the file, the
line in the present RTL, the class (control or datapath), the old and new text, the
catching test and the expected result. ``dv/mutants/mutants.py`` reads it.

Drawing the lines
-----------------

The candidates are the logic lines of the eight units, that is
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

Applying and running
--------------------

A mutant is applied by replacing its old text, which must occur exactly once
in the file. Otherwise the mutant is reported as not applied and the target
fails. Matching by text rather than by line number keeps the table valid
while the RTL moves. Where the drawn line alone is not unique, the old text
also holds the line above it, joined by ``\n``.

``make mutants`` first runs every catching test on an unmodified copy, then
builds and runs each mutant in its own copy, with as many runs in parallel as
``JOBS`` (the core count by default). Each run uses ``dv/run_tests.py`` with
one test selected, so the build options, plusargs, seed and pass rule are those
of ``make test``. Three things differ:

- the builds carry no coverage instrumentation;
- the C++ of every build is compiled at ``-O0`` instead of ``-O1``, which
  halves the compile time at the cost of a slower simulation;
- Verilator's C++ is compiled through ccache (``OBJCACHE=ccache``, cache in
  ``build/mutants/ccache``), so a mutant recompiles only the files that its
  change touches. The mutants of a build start after its clean run has filled
  the cache.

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
and it passes when both the proof and its cover task pass. Only killed,
equivalent and waived count as a pass. The target prints one line per mutant
and a summary line, and it fails on any other outcome, on a mutant that could
not be applied and on a catching test that fails on the clean tree.

Choosing the catching test
--------------------------

Each mutant names the cheapest test we found that kills it. We ran the tests
of the mutant's own unit testbench in order of their clean run time and took
the first one that failed, on the RTL of the draw and at the old fixed seed.
The run below confirms every kill on the present RTL with each test's own
seed. Unit testbenches build in well under the time of a top-level build,
and none of the drawn lines needed the top level.

Results
-------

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

Equivalent, waived and surviving mutants
----------------------------------------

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

Run time
--------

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

A mutant build takes 6 to 55 CPU seconds, depending on how much of the
generated C++ its change touches, and the ``ksv_regs`` and ``ksv_struct``
mutants cost the most. We did not run the target on 8 free cores, nor pin a
run to two cores with ``taskset``, because the machine was shared.

Tools
-----

The target needs ``ccache`` and SymbiYosys with the abc and yices engines
(``sby``, ``yosys-abc``, ``yices-smt2``), besides the simulator. It stops with a
message when ``ccache`` or ``sby`` is missing. ``shuf`` is needed only to
repeat the draw.

