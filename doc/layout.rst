Layout
======

We lay the block out with the stock OpenROAD flow on the ASAP7 PDK, from the
flow configuration and the SDC of synthesis (``syn/config.mk`` and
``syn/constraints.sdc``). The clock is 2.5 ns on ``clk_i``, and the flow
times the slow (``WC``) and the fast (``BC``) corner. Every other port has
an input or output delay of 500 ps for setup and of 0 ps for hold, so a
flop that takes an input directly must hold against a neighbour that
changes the input at the clock edge. The RAM macros are placed by the
flow's macro placer with the 2 um halo of ``MACRO_PLACE_HALO``.

The SDC leaves the reset pins untimed until the reset net has been
buffered by placement. ``syn/layout/pre_cts.tcl`` runs before clock tree
synthesis (``PRE_CTS_TCL``) and lifts both reset exceptions, and every
later stage reads the SDC that the clock tree step writes. The clock tree
repair, the repair after global routing, the router and the final report
therefore time recovery and removal from ``rst_ni`` with its 0 ps minimum,
as well as the data pins. The run stops if a false path other than the one
below is left. The reset pins of ``ksv_rst_sync`` stay untimed in every
run, because ``rst_ni`` is asynchronous where it enters the synchronizer,
whose stages release through their own chain. Of the layouts only the glue
holds the synchronizer, and in every other unit ``rst_ni`` is the released
reset from a flop on ``clk_i``.

With no delay outside an input, every flop that takes a port directly needs
about its clock latency of hold buffers at ``BC``. Where a unit has many
such ports this is more than the repair's cap of 20% of the instance count,
at which the repair stops the run (RSZ-0060), so ``syn/layout/repair_cap.tcl``
raises the cap to the instance count for the repairs after the clock tree
and after global routing. Every such flop also ends the repair at about its
margin, and the router's detours can then take it below zero, so every unit
repairs hold to 10 ps (``HOLD_SLACK_MARGIN``) unless its ``.mk`` file sets
more.

The whole block synthesizes to well over a million cells
(``doc/synthesis.rst``), far past the 40,000 cells up to which the
specification asks for the block to be laid out whole. We therefore lay it
out unit by unit, and every unit at the smallest configuration that keeps
its structure.

.. code-block:: text

    make pnr UNIT=ksv_regs          # one unit, in build/pnr/ksv_regs/
    make pnr-resume UNIT=ksv_regs   # continue a stopped run of that unit
    make pnr                        # every unit and the glue, then the table

``make pnr UNIT=<unit>`` clears ``build/pnr/<unit>/``, runs the flow to the
end (``6_final.odb``), then ``syn/layout/corners.tcl`` on the final
database, then ``syn/pnr_check.py``. ``make pnr`` does this for the nine
SpMV runs below and the four NTT runs of the last section, one after the
other, and prints one table. ``PNR_CORES`` sets
the flow's thread count (default 2). ``make pnr-resume UNIT=<unit>`` keeps
the folder and continues the flow from its last finished step, for a run
that the kernel or a user has stopped, and then runs the same checks.

Flow configuration
------------------

``syn/layout/config.mk`` includes ``syn/config.mk`` and changes only what a
layout needs:

- A unit with a layout wrapper (``syn/layout/<unit>_pnr.sv``) is laid out
  through it. The wrapper has the ports of the synthesis wrapper and passes
  the build's ``ksv_cfg_t`` to the unit with the fields below reduced.
- ``syn/layout/<unit>.mk``, where it exists, holds the other settings of
  that unit.
- The wrappers of ``ksv_coef`` and ``ksv_gather`` take their configuration
  from ``syn/layout/ksv_layout_pkg.sv``, and that of ``ksv_acc`` from
  ``syn/layout/ksv_acc_layout_pkg.sv``. The unit testbenches read the same
  packages.

Every run uses the full build (``BUILD=full``), so the witness cache and the
checker are in. Core utilization is 40% and placement density 0.60 from
``syn/config.mk`` unless the table says otherwise.

Reduced configurations
----------------------

The structure of a unit is kept when every pipeline stage, every arbiter and
queue, and every RAM is still there and every RAM is built as in the full
configuration, that is from the same kind of part (macros or flops). Both
RAM wrappers build an array of ``FlopMaxBits`` bits or fewer from flops and
tile a larger one onto macros. ``FlopMaxBits`` is 4,096 in the product,
which is the largest memory the flow builds from flops. ``ksv_coef``,
``ksv_gather`` and ``ksv_acc`` pass it down from a unit parameter
(``RamFlopMaxBits``, 4,096 by default), and their layout wrappers lower it
below the smallest array of the unit that is on macros in the full build,
and above every array that is in flops there. The reduced arrays then stay
on ``fakeram`` (one port) and ``fakeregfile`` (one read and one write port)
macros as in the full build, at sizes where the logic around them is small.
The other units keep 4,096, so each count in their rows is the smallest that
keeps their macro RAMs above that size. We read the RAM mapping from the
synthesis step of the layout flow (``synth_stat.txt``), and from Yosys
(``read_slang``, ``hierarchy -check``, ``proc``, ``flatten``, ``stat``, with
the macro Liberty files read as ``-lib``) for the units that were laid out
before the threshold was a parameter.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - top module
     - configuration (full value in parentheses)
     - RAMs in flops / macros (full)
     - why the structure is kept
   * - ``ksv_glue``
     - ``ksv_glue_syn``
     - as synthesized, core utilization 5%
     - none
     - The glue has no configuration. It has 1,860 ports and about 150 um2
       of cells. At 40% the flow's pin placer stops (PPL-0024, 824 pin
       positions on an 85 um edge), and at 5% the edge is about 220 um.
   * - ``ksv_regs``
     - ``ksv_regs_pnr``
     - ``NumContexts`` 2 (4), core utilization 30%, placement density
       0.50
     - 1 / 14 (1 / 14)
     - ``JobDepth`` stays 8, because at 4 the job RAM (8 x 618) would go
       to flops. Two contexts keep the context table, its select and the
       named-context check.
   * - ``ksv_small``
     - ``ksv_small``
     - ``ElemWidth`` 48 (256), core utilization 30%
     - none
     - Three 16-bit digits keep every stage from the digit products to the
       negation, and the 80-bit sums still span two 64-bit pieces with the
       carry between them. At 32 bits the sums fit one piece.
   * - ``ksv_mont``
     - ``ksv_mont``
     - ``ElemWidth`` 32 (256)
     - none
     - The unit accepts no fewer than two 16-bit digits. Two keep the
       iteration fed from the entry stage, an iteration fed from another
       iteration, the carry-save total and the final subtraction. The final
       add is one 64-bit piece, as it is at 64 bits, so the carry select
       between pieces (four at 256 bits) is not in the layout.
   * - ``ksv_gather``
     - ``ksv_gather_pnr``
     - ``NumTags`` 32 (256), ``WitnessCacheLines`` 128 (2,048),
       ``ElemWidth`` 33 (256), a 128-bit read beat (512), RAMs above 1,024
       bits on macros (4,096), core utilization 30%, placement density
       0.50, hold margin 20 ps
     - 7 / 11 (7 / 118)
     - Every RAM of the unit is on macros in both. The two witness copies
       (32 x 66), the Montgomery context (32 x 68), the small-path context
       (32 x 66), the line RAM (64 x 28) and the data RAM (64 x 66) are all
       above 1,024 bits. 128 elements (64 lines of two) keep every hit, miss
       and merge path of the witness cache. An element takes an 8-byte
       slot, so slot bits above the element stay in the beat, and the
       128-bit beat holds one line, as the 512-bit beat does at full size.
       The seven queues are flops in both, and the 16-entry fill buffer
       stays.
   * - ``ksv_acc``
     - ``ksv_acc_pnr``
     - ``NumOpenRows`` 32 (256), ``ElemWidth`` 65 (256), RAMs above 1,024
       bits on macros (4,096), core utilization 30%, placement density
       0.50, hold margin 20 ps
     - 1 / 29 (1 / 108)
     - The four lanes and four loop stages stay. 65 bits is the narrowest
       element that holds a 64-bit modulus, the smallest that the
       specification allows, and the adder keeps three 32-bit pieces (the
       top one 1 bit wide) with the carry select between them. Each of the
       12 lane banks (32 x 65) tiles onto two ``fakeregfile_32x46``, the
       small-path intake (32 x 99) onto three and the Montgomery intake
       (48 x 99) onto two ``fakeregfile_64x64``.
   * - ``ksv_out``
     - ``ksv_out_pnr``
     - ``OutDepth`` 64 (32), ``ElemWidth`` 32 (256)
     - 0 / 9 (0 / 44)
     - The checker's multiplier is ``ksv_mont`` at 32 bits as above. Every
       RAM holds ``ElemWidth`` bits per element, so a stream row is 65
       bits, and 64 rows is the least depth that keeps the stream buffers in
       macros. The checker deepens its input and retire RAMs at a reduced
       width until they are above 4,096 bits (64 x 128 and 80 x 64), so all
       three kinds of RAM stay in macros, as in the full build.
   * - ``ksv_struct``
     - ``ksv_struct_pnr``
     - ``StructBursts`` 8 (16), ``NumOpenRows`` 64 (256), port 0 beat
       128 bits (512)
     - 7 macros (1 / 36)
     - At 8 slots of 16 beats of 128 bits the two landing banks (128 x 64
       bits each) stay in macros. 8 is the smallest legal slot count and 128
       bits the narrowest legal beat, which still has two lanes to select
       from. The pointer streams hold one slot each instead of four, so their
       slot FIFOs are one deep. The row queues follow ``NumOpenRows`` and hold
       twice as many rows, so the open queue (128 x 35) and the emitter
       queue (128 x 227) stay in macros. The wrapper gives
       port 0's R channel as flat ports at the narrow width.
   * - ``ksv_coef``
     - ``ksv_coef_pnr``
     - ``CoefLines`` 128 (1,024), ``ElemWidth`` 32 (256), 8 fill registers
       (16), RAMs above 512 bits on macros (4,096)
     - 4 / 4 (4 / 4)
     - At 32 sets the four tag RAMs (32 x 15) stay in flops, as they are at
       256 sets (256 x 12), and each data RAM (32 x 32) sits on one
       ``fakeram_32x46``, where the full build has one
       ``fakeram7_256x256``. 32 bits is the narrowest legal element (a small
       coefficient and its sign), read as 4 bytes, so the fill registers
       still pick the element from a 512-bit beat. Every lookup stage, both
       queues, the four ways, the merge and bypass paths of the fill
       registers and their read queue (as deep as the registers) stay.
       ``syn/layout/ksv_coef.mk`` adds the macro to the flow.

The fill count is a parameter of ``ksv_coef`` (``NumFills``, 1 to 16, 16 by
default). The fill numbers and port 0 read IDs keep their width, and a
layout with 8 registers uses fill numbers 0 to 7 and IDs 16 to 23.
``ksv_gather`` keeps its 16-entry fill buffer, of which the entries 8 to 15
are never written in the ``ksv_coef`` layout. The layout configurations of
the three units were chosen from the synthesis step of the layout flow run
alone (``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/layout/config.mk
UNIT=<unit> BUILD=full synth``, cells and macros from ``synth_stat.txt``):

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - configuration
     - cells / macros
   * - ``ksv_coef``
     - ``CoefLines`` 128, ``ElemWidth`` 32, 16 fill registers, 512 bits
     - 41,738 / 4
   * - ``ksv_coef``
     - the same with 8 fill registers (the layout configuration)
     - 28,067 / 4, and 28,661 / 4 on the present RTL
   * - ``ksv_gather``
     - ``NumTags`` 32, ``WitnessCacheLines`` 128, ``ElemWidth`` 33,
       1,024 bits (the layout configuration)
     - 28,727 / 11
   * - ``ksv_acc``
     - ``NumOpenRows`` 32, ``ElemWidth`` 64, 1,024 bits
     - 31,905 / 17
   * - ``ksv_acc``
     - the same at ``ElemWidth`` 65 (the layout configuration)
     - 32,103 / 29

The earlier layout configurations, which kept the threshold at 4,096, gave
51,119 cells for ``ksv_coef`` (``CoefLines`` 256, ``ElemWidth`` 72), 47,754
for ``ksv_gather`` (``NumTags`` 64, ``WitnessCacheLines`` 512) and 43,777
for ``ksv_acc`` (``ElemWidth`` 130), because every array had to stay above
4,096 bits. At 64 bits ``ksv_acc`` cannot hold the 64-bit modulus, and its
lane banks fit ``fakeregfile_64x64`` with half the depth unused, so the 65-bit
configuration has more tiles. The present RTL of ``ksv_coef`` differs in
its coefficient miss event and fill register match. The ``ksv_gather`` and
``ksv_acc`` figures are for the present RTL, and each synthesis step of the
runs in Results gave the same count again.

The synthesis step of the ``ksv_struct`` layout, run alone as
``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/layout/config.mk
UNIT=ksv_struct BUILD=full synth``, gives 39,276 cells with 7
``fakeregfile_128x64`` macros (``synth_stat.txt``). With 128 open rows, and
the open queue at twice the ring, it gave 40,056, and with an open queue of
one ring 39,816 with 11 macros. At ``StructBursts`` 8
alone and the 512-bit beat it gave 67,279, and 71,078 at full size. The
margin below 40,000 is 724 cells. Most of the saving is in the six
2-beat FIFOs of the stream readers, which held 6,192 of the 12,884 flops at
the 512-bit beat. At 128 open rows with an open queue of one ring, the same run with
``KSV_HIERARCHICAL=1`` counted 41,467 cells, against 68,279 for the earlier
configuration, split as follows with the earlier figures in parentheses:
``ksv_struct_fetch`` 12,679 with its six ``ksv_struct_stream`` of 1,142
(12,641), ``ksv_struct_land`` 11,020 (31,993), ``ksv_struct_open`` 8,071
with its open queue (10,704), the emitter's ``ksv_struct_rowq`` 5,322
(6,745), ``ksv_struct_emit`` 3,676 (5,499) and 699 in ``ksv_struct``
itself (699). The fetch logic, whose 68-bit stream positions do not depend
on any field, is now the largest part. This configuration passes
``make pnr`` (see Results). Its RAMs keep the 4,096-bit threshold.

Module runs
-----------

``make pnr`` no longer lays out modules on their own. It used to have eight
module runs, because ``ksv_coef``, ``ksv_gather`` and ``ksv_acc`` stayed above
40,000 cells at every configuration that kept their RAMs above 4,096 bits:
``ksv_coef_lookup`` and ``ksv_coef_fill`` of ``ksv_coef``, ``ksv_gather_tags``
and the two dispatchers (``ksv_gather_small_dispatch``,
``ksv_gather_mont_dispatch``) of ``ksv_gather``, and ``ksv_acc_loop``,
``ksv_acc_rows`` and ``ksv_acc_lanes`` of ``ksv_acc``. Each module wrapper
bound exactly the parameters that the module had inside its unit's layout.
A module run therefore held no path that the whole-unit run does not hold,
and its ports were timed against 500 ps of input or output delay where the
whole-unit run times the path through the neighbouring module. Now that
every unit is below 40,000 cells, we dropped all eight, with their wrappers,
``.mk`` files and the time-0 checks that tied their parameters to the
units. Three of them (``ksv_gather_small_dispatch``, ``ksv_acc_lanes`` and
``ksv_acc_rows``) had passed ``make pnr`` at the earlier configurations, and
none of those results applies to the present ones.

Simulated configurations
------------------------

A configuration that is laid out must also be one that works, so each
layout configuration has unit tests in ``make test``. The ``ksv_out``,
``ksv_regs``, ``ksv_struct`` and ``ksv_coef`` testbenches are built with
``TB_LAYOUT``, and the ``ksv_gather`` testbench with ``GATHER_LAYOUT``, and
then place the layout wrapper itself, and at the start they check that the
wrapper binds the configuration the testbench expects (for ``ksv_coef`` also
the fill count). The ``acc_layout`` build of the ``ksv_acc`` testbench
places ``ksv_acc`` with the configuration and RAM threshold of
``ksv_acc_layout_pkg`` and checks at time 0 that the configuration equals
the one ``ksv_acc_pnr`` binds. Because every one of these builds also takes
the RAM threshold of the layout, the reduced arrays are simulated on the
macro models of ``rtl/macros/``, as they are laid out. ``ksv_mont`` and
``ksv_small`` are laid out without a wrapper, so their testbenches are
built at the layout width. Expected values come from each testbench's own
wide-integer model, and for the galois tests also from vectors that galois
computes.

.. list-table::
   :header-rows: 1
   :widths: 14 18 22 46

   * - unit
     - configuration
     - tests
     - stimulus
   * - ``ksv_mont``
     - ``ElemWidth`` 32
     - ``mont_w32_edges``, ``_full_rate``, ``_sparse``, ``_reset``,
       ``_checker``, ``_galois``
     - random operands below random odd moduli of 2 to 31 bits, the
       operand edges 0, 1, p - 1 and R - 1, reset in mid-pipeline, the
       two row forms of the checker, and galois vectors over three primes
   * - ``ksv_mont``
     - ``ElemWidth`` 96, not laid out
     - ``mont_w96_edges``, ``_full_rate``, ``_reset``, ``_checker``,
       ``_galois``
     - the same with two pieces in the final add, the upper one 32 bits
       wide. The edge test also presets results on both sides of the
       64-bit boundary, so the carry select that the 32-bit layout lacks
       is simulated
   * - ``ksv_small``
     - ``ElemWidth`` 48
     - ``ksv_small_layout_directed``, ``_random``, ``_barrett``,
       ``_reset``, ``_galois``
     - moduli of 16 to 47 bits, the edge elements and coefficients, pairs
       that need both Barrett subtractions, reset with the pipeline full,
       and galois vectors over three primes
   * - ``ksv_out``
     - ``OutDepth`` 64, ``ElemWidth`` 32, full build
     - ``out_layout_random``, ``_hold``, ``_check_mont``, ``_check_std``,
       ``_check_small``, ``_check_moduli``, ``_killed``, ``_abort``,
       ``_rate_check``
     - random and held backpressure on 64-entry buffers, the checker at 32
       bits in both domains on 2^31 - 1, 2^16 + 1 and six random odd moduli
       of 2 to 31 bits, and jobs with and without the check whose rows are
       random above bit 31, where TDATA must carry zeros
   * - ``ksv_out``
     - the same, lite build
     - ``out_layout_lite_random``, ``_hold``, ``_abort``, ``_check``,
       ``_rate``
     - the streams alone, with a job's check enable ignored
   * - ``ksv_struct``
     - ``StructBursts`` 8, ``NumOpenRows`` 64, 128-bit beat, full build
     - ``struct_layout_smoke``, ``_edges``, ``_random``, ``_heavy``,
       ``_ptr_order``, ``_ptr_err``, ``_entry_err``, ``_kill``, ``_reset``,
       ``_stall``, ``_kill_fetch``, ``_top_end``, ``_wrap``
     - the functional cases of the full build, with the memory model, the
       read checks and the error beats at 16 bytes. The rate cases are not
       run, because at this size the unit streams well below their limits
       (``ksv_struct.rst``)
   * - ``ksv_regs``
     - ``NumContexts`` 2, full build
     - ``regs_layout_sweep``, ``_access``, ``_push_full``, ``_context``,
       ``_context_range``, ``_flush``, ``_flush_edge``, ``_abort``,
       ``_irq``, ``_kill``, ``_perf``, ``_random_queue``, ``_reset``
     - the cases of the full build, with jobs and context writes on
       contexts 0 and 1. The sweep expects ``CAPS.NUM_CONTEXTS`` to read 2
       and the registers of contexts 2 and 3 to answer as holes, and
       ``_context_range`` expects a push that names context 2 or 3 to be
       refused
   * - ``ksv_gather``
     - ``NumTags`` 32, ``WitnessCacheLines`` 128, ``ElemWidth`` 33,
       128-bit beat, RAMs above 1,024 bits on macros, full build
     - ``gather_layout_random``, ``_errors``, ``_duplicate``,
       ``_merge_half``, ``_window``, ``_fill_random``, ``_fill_errors``,
       ``_fill_cache``, ``_latency``, ``_credits``, ``_long_row``,
       ``_dr2``, ``_starve``, ``_fill_reuse``, ``_fill_fail``
     - the cases of the full build against a memory model of 8-byte element
       slots, with noise in the slot bits above 33, in the beat bits above
       128 and in the coefficient and fill value bits above 33. The long
       rows hold many times the 32 tags
   * - ``ksv_gather``
     - ``NumTags`` 64, ``WitnessCacheLines`` 512 and ``ElemWidth`` 33 on
       the 512-bit beat, with and without the cache, not laid out
     - ``gather_wide_random``, ``_errors``, ``_merge_half``,
       ``_fill_random``, ``_fill_cache``, ``gather_wide_lite_random``,
       ``_errors``, ``_fill_random``
     - eight slots per beat, so the line and element selects that the
       layout's one-line beat does not have
   * - ``ksv_coef``
     - ``CoefLines`` 128, ``ElemWidth`` 32, 8 fill registers, RAMs above
       512 bits on macros, full build
     - ``coef_layout_smoke``, ``_random_mix``, ``_set_thrash``,
       ``_replacement``, ``_second_job``, ``_table_range``,
       ``_fill_errors``, ``_fill_race``, ``_bypass_sweep``,
       ``_dr13_slverr``, ``_dr13_decerr``, ``_kill_drain``, ``_full_stall``,
       ``_reset_traffic``, ``_backpressure``, ``_pass_miss``,
       ``_errors_kill``, ``_drain_first``, ``_reuse_late``
     - the functional cases of the full build at 32 sets, with 4-byte
       reads, so each 512-bit beat holds 16 table elements and the unit
       must take its own. ``_full_stall`` and ``_reuse_late`` take all 8
       fill registers
   * - ``ksv_acc``
     - ``NumOpenRows`` 32, ``ElemWidth`` 65, RAMs above 1,024 bits on
       macros, full build
     - ``acc_layout_random_64``, ``_random_moduli``, ``_merge``, ``_kill``,
       ``_abort``, ``_kill_then_new_modulus``, ``_killed_open``,
       ``_ring_full``, ``_merge_ring``, ``_reset_traffic``
     - the cases of the full build on 64-bit moduli (the random moduli
       have 64 bits, the others use 2^64 - 59 where the full build uses
       the BLS12-381 scalar field), so a sum reaches bit 64 of the
       adder before it is reduced

``ksv_coef_lines128`` runs ``CoefLines`` 128 at full width, and
``ksv_coef_w64`` runs ``ElemWidth`` 64 with eight elements to a beat, both
with 16 fill registers.

Not simulated:

- any layout configuration in a top-level test, because the layouts are
  of single units;
- the ``ksv_regs`` layout in the lite build, which is not laid out.

``coef_layout_kill_drain`` holds the output and expects a pending entry of
a killed row to be dropped at the head of the lookup FIFO. Its mix of misses
takes every fill register, and with 8 registers the misses that follow it
would stall in S2 until after the kill. The case therefore sends the killed
rows once the mix has left and a register is idle. They use indices that the
mix never reads and follow two small entries that fill the output slice, so
the first killed row allocates and waits as pending in the FIFO. At the
kill, half the fill registers must have a read outstanding, which is 4 here
and 8 in ``coef_kill_drain``. In ``python3 dv/run_tests.py -k kill_drain``
the layout case had 8 reads outstanding at the kill and the full case 14.

Checks
------

``syn/layout/corners.tcl`` reads ``6_final.odb`` with the Liberty files of
both corners, the SDC and the extracted ``6_final.spef``, and writes
``reports/asap7/<unit>/base/6_corners.rpt``. It gives the worst setup and
hold slack and the total negative slack at each corner, and the count of
unrouted nets (a signal net of two or more pins with no wire). It reads
``syn/constraints.sdc`` itself with ``KSV_TIME_RESET=1``, so it times the
reset pins as the flow does after ``pre_cts.tcl``.

A database read without constraints still reports a worst slack (1e42), so
the report also gives, for setup and for hold at each corner, the number of
endpoints that carry a timed path, which is zero without constraints. The
script writes the constraints as it timed them to ``6_corners.sdc`` in the
same folder with ``write_sdc`` and reports the number of timing exceptions
in them. That count shows whether the reset exceptions were lifted, because
without ``KSV_TIME_RESET=1`` the SDC also holds the false paths from
``rst_ni`` and to every asynchronous pin.

OpenSTA checks recovery and removal by default
(``sta_recovery_removal_checks_enabled`` is 1), and ``worst_slack`` and
``total_negative_slack`` count recovery under ``-max`` and removal under
``-min``. The setup and hold lines therefore include the reset pins. The
report also gives recovery and removal on their own at each corner, as the
worst slack and the number of reset pins timed (one path per pin). It
first counts the asynchronous pins of the registers, those of them that
belong to the synchronizer and those tied to a constant (the unused
``SETN`` or ``RESETN`` of a ``DFFASRHQNx1``). Every other asynchronous pin
must be timed by both checks at both corners. The report is written under
a temporary name and renamed when it is complete, so a run that stops early
leaves no report.

``syn/pnr_check.py`` then reads:

- ``logs/asap7/<unit>/base/5_2_route.json``, the router's DRC count;
- ``logs/asap7/<unit>/base/6_report.json``, the final cell count, area and
  the flow's worst setup and hold slack over both corners;
- ``reports/asap7/<unit>/base/6_finish.rpt``, which must hold the sections
  ``report_tns``, ``report_wns``, ``report_worst_slack`` and
  ``report_check_types``;
- ``reports/asap7/<unit>/base/5_route_drc.rpt``, the router's violations;
- ``reports/asap7/<unit>/base/6_corners.rpt`` and ``6_corners.sdc``;
- ``results/asap7/<unit>/base/6_final.sdc``, the SDC of the final stage;
- ``results/asap7/<unit>/base/6_final.def``, whose ``PINS`` section gives
  the signal ports;
- ``logs/asap7/<unit>/base/4_1_cts.log``, which must hold the line in which
  ``pre_cts.tcl`` reports the reset pins timed, with the same count of
  asynchronous pins as ``6_corners.rpt``;
- the step logs in ``logs/asap7/<unit>/base/``, whose time lines give the
  run time (the sum over the steps) and the peak memory (the largest
  step) of the table.

A run fails on a missing report, metric or section, on a line of
``6_corners.rpt``, ``5_route_drc.rpt``, a step log's time line or a pin of
``6_final.def`` that it cannot parse, on a clock tree step that did not
lift the reset exceptions, on any router DRC violation or unrouted net, and
on negative setup, hold, recovery or removal slack at either corner. It
also fails when a recovery or removal line is missing, or when its count of
timed reset pins differs from the number of asynchronous pins that are
neither in the synchronizer nor tied, so a unit with reset flops and no
check fails.

The constraints must have been applied as well. A run fails on:

- a setup or hold count of zero timed endpoints at either corner;
- any slack of 2500 ps or more, which means that nothing was constrained;
- an exception count in ``6_corners.rpt`` other than one in a unit with
  the synchronizer (its pins counted in the ``async_pins`` line) and zero
  in any other unit, or one that differs from ``6_corners.sdc``.

Both ``6_corners.sdc`` and ``6_final.sdc`` must define exactly one clock,
with a period of 2500 ps. Every input except the clock and every output
must have exactly one ``-max`` and one ``-min`` delay on that clock, with
the values given above, and no other port may have a delay. The only
exception allowed is the false path to the synchronizer's ``RESETN`` pins,
with as many pins as the ``async_pins`` line counts, and a unit without
the synchronizer has none. The parser knows the lines that ``write_sdc``
gives for these constraints. Any other line that is not a comment fails
the run, because it could change timing.

Results
-------

The runs of the first table were made with the constraints above: 0 ps
port minimums and the reset pins timed from the clock tree on. Slack is in
ps at the 2.5 ns clock, from ``6_corners.rpt``. Hold buffers are those that
the repair after the clock tree inserted (``4_1_cts.log``), and run time
and peak memory are those that ``syn/pnr_check.py`` prints. Each run went
to the end of global routing with the flow target ``grt`` and the variables
of ``make pnr`` (``NUM_CORES`` 2), several at a time, and then
``make pnr-resume UNIT=<unit> PNR_CORES=7`` (6 for ``ksv_mont``) ran the
detailed router and the checks, one router at a time.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - cells / macros
     - hold buffers
     - DRC / unrouted
     - WC setup / hold
     - BC setup / hold
     - run time / peak memory
     - result
   * - ``ksv_glue``
     - 2,632 / 0
     - 1,213
     - 0 / 0
     - +1227.99 / +21.48
     - +1375.71 / +11.00
     - 9 min / 3.2 GB
     - pass
   * - ``ksv_mont``
     - 16,751 / 0
     - 1,449
     - 0 / 0
     - +556.73 / +92.04
     - +1599.87 / +42.38
     - 57 min / 5.9 GB
     - pass
   * - ``ksv_small``
     - 29,244 / 0
     - 2,756
     - 0 / 0
     - +482.76 / +42.96
     - +1333.14 / +17.04
     - 56 min / 9.5 GB
     - pass
   * - ``ksv_out``
     - 24,761 / 9
     - 3,943
     - 0 / 0
     - +186.80 / +91.96
     - +1179.57 / +7.77
     - 86 min / 8.4 GB
     - pass

The glue holds the reset synchronizer, and its two stages are the only
reset pins left untimed (``pre_cts.tcl`` reports 6 asynchronous pins and 2
synchronizer pins). Its hold buffers sit on the read mux's port registers
and on the paths from input to output ports. Its steps from the clock tree
on ran again after the repair margin was set, and its router took 4
minutes. The ``ksv_mont`` run time includes a second synthesis and
placement, because the flow configuration changed while it ran, and the
flow then took its finished steps as out of date. Its router took 34 minutes at 6.2 GB and
left 2,221, 237, 153 and then no violations. The ``ksv_small`` router took
24 minutes at 10.0 GB and left 3,270, 288, 96, 2, 2 and then none. The
``ksv_out`` router took 51 minutes at 8.8 GB, beside a clean ``.ci/run``
for most of its first pass, and left 4,087, 488, 264, 8, 1, 1 and then
none. Its setup slack fell from +271.72 ps after the clock tree to +186.80
after routing, and its hold at ``BC`` ended at +7.77 ps, below the 10 ps
margin of the repair.

Runs to global routing
~~~~~~~~~~~~~~~~~~~~~~

The other units were run with the same constraints to the end of global
routing, and none of their detailed routers finished, because only one
router runs at a time and the routers of the table above took the time
there was. The ``ksv_gather`` router was started last and stopped in its
second pass, after the first had left 7,899 violations at 12.6 GB. None of
these units has passed ``make pnr`` with these constraints. The slacks are
the flow's worst over both corners (``4_1_cts.json`` and ``5_1_grt.json``),
with the reset pins timed.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - hold endpoints / buffers
     - clock tree: instances, setup / hold
     - global routing: setup / hold
   * - ``ksv_regs``
     - 3,764 / 6,677
     - 37,937, +150.96 / +10.01
     - +2.66 / +10.53
   * - ``ksv_struct``
     - 3,031 / 13,757
     - 55,999, +193.73 / +10.01
     - +94.69 / +24.46
   * - ``ksv_acc``
     - 4,877 / 9,910
     - 49,016, +32.02 / +20.11
     - +1.55 / +24.55
   * - ``ksv_coef``
     - 2,438 / 2,724
     - 34,971, +13.01 / +10.11
     - +0.98 / +28.12
   * - ``ksv_gather``
     - 2,053 / 7,336
     - 40,769, +26.00 / +20.01
     - +10.90 / +25.57

The hold buffers take the setup margin of the port paths. A hold buffer
(``BUFx2``) gives about 12 ps at ``BC`` and 25 ps at ``WC``, so a flop that
needs 150 ps of delay behind an input at ``BC`` costs about 320 ps of its
2,000 ps setup budget at ``WC``. The worst setup path of ``ksv_coef`` after
global routing runs from ``job_i[425]`` through 53 hold buffers and a
chain of 15 AND gates to the fill address FIFO, because the repair puts the
buffers of the short paths from that input on the segments they share with
the long one. ``ksv_acc``, ``ksv_coef``, ``ksv_regs`` and ``ksv_gather``
end global routing with 11 ps of setup slack or less, and
the router's detours can take that below zero. The hold repair inserts a
buffer only where the endpoint's setup slack covers it, so hold stays
positive at the cost of setup.

``ksv_regs`` was laid out first at the 40% utilization and 0.60 density of
``syn/config.mk``. Its global routing failed with 597 gcells of overflow
(GRT-0116) around the job RAM tiles after the repair had placed 5,491 hold
buffers, so ``syn/layout/ksv_regs.mk`` now sets 30% and 0.50, and the run
above is the second. With its hold buffers ``ksv_struct`` holds 55,999
instances, above the 40,000 cells at which the specification asks for a
reduced configuration, although its synthesis gives 39,276.

Runs with the earlier constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units below last passed ``make pnr`` with the constraints of earlier
releases: one port delay of 500 ps for setup and hold alike, and the reset
exceptions kept through routing, so that only ``syn/layout/corners.tcl``
timed the reset pins and no repair saw recovery or removal. These rows are
not a sign-off with the present SDC.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - cells / macros
     - DRC / unrouted
     - WC setup / hold
     - BC setup / hold
     - run time / peak memory
     - result
   * - ``ksv_regs``
     - 30,662 / 14
     - 0 / 0
     - +585.06 / +80.21
     - +1357.59 / +19.05
     - 169 min / 9.5 GB
     - pass
   * - ``ksv_struct``
     - 42,501 / 7
     - 0 / 0
     - +759.49 / +55.57
     - +1355.25 / +19.33
     - 153 min / 14.6 GB
     - pass
   * - ``ksv_acc``
     - 39,445 / 29
     - 0 / 0
     - +330.75 / +61.79
     - +1126.82 / +23.68
     - 304 min / 14.5 GB
     - pass
   * - ``ksv_coef``
     - 30,110 / 4
     - 0 / 0
     - +333.68 / +75.42
     - +1464.09 / +34.33
     - 135 min / 10.9 GB
     - pass
   * - ``ksv_gather``
     - 33,578 / 11
     - 0 / 0
     - +788.62 / +81.44
     - +1433.29 / +22.95
     - 140 min / 12.3 GB
     - pass

The ``ksv_regs`` row ran with
``PNR_CORES=3`` next to five other layouts and the whole-block synthesis,
so its 169 minutes are mostly waiting for a core. Its macro placement took
17 minutes and detailed routing 114, in five passes (7,131 violations after
the first, then 704, 420 and 1, and none after the fifth), at 9.5 GB.

The ``ksv_struct`` run was made with the flow steps of
``make pnr UNIT=ksv_struct`` called one after the other: the flow to global
routing (the flow target ``grt``), then the rest of the flow, then
``make pnr-corners pnr-check UNIT=ksv_struct``, next to other layouts and
with one detailed router at a time (``NUM_CORES`` 6 for the router and 2 for
the other steps). It took 153 minutes in all, of which the macro placer took
6, global placement 15, the clock tree 13, global routing 41 and detailed
routing 60. The router peaked at 15.3 GB (14.6 GiB) on six threads, and
cleared 8,618 violations after its first pass in six more (710, 339, 2, 1,
1 and none). Its die is at 40% utilization with the 7
``fakeregfile_128x64`` macros placed by the macro placer. The hold repair
after the clock tree started from -26.3 ps at macro write data pins and
ended with +55.57 ps at WC and +19.33 ps at BC after routing. The router's
memory is about 0.36 MB per instance here, against 0.3 for ``ksv_out``.

An earlier ``ksv_out`` run repaired hold to the 10 ps margin of
``syn/layout/ksv_out.mk``. Without it, global routing ended at -0.44 ps at
15 endpoints, and the run was taken back to the clock tree with the margin.
An earlier ``ksv_gather`` run without a margin had reached +0.18 ps before
global routing, and the reroute of its 295 hold buffers took hold back to
-8.85 ps at 8 endpoints, so ``ksv_gather`` and ``ksv_acc`` repair to 20 ps.

An earlier ``ksv_out`` layout configuration (``OutDepth`` 16,
``ElemWidth`` 32), whose stream buffers and checker input RAM kept 256-bit
elements, reached detailed routing with 42,183 instances and was stopped
there with 8,406 violations after the first pass. Its synthesis step gave
38,814 cells with 27 ``fakeregfile_32x46`` macros. Its logs do not show
congestion from the configuration:

- Global routing (``5_1_grt.log``) ended with no overflow after 9 of its 30
  extra iterations, at 29.5% of the M2 tracks, 27.7% of M3, 7 to 14% of M4
  to M7 and 18.3% in all. The overflow at its fifth iteration was 9
  gcells in one row beside two stream buffer macros on the bottom edge,
  each one track over.
- Global placement ran at the 0.60 target against a least feasible density
  of 0.41, and its routability estimate overflowed 0.6% of the tiles.
- Of the 8,406 violations after the router's first pass
  (``5_2_route.tmp.log``), 5,977 are on M2 (3,309 of them line-end
  keep-out and 1,396 rechecks) and 1,403 on M3, so they are local line-end
  and spacing conflicts at pin access, not a shortage of tracks. That is
  0.20 per instance, against 0.23 for ``ksv_regs`` (7,131 of 30,662), which
  reached zero in five passes at the same 40% utilization and 0.60 density.
  The run was stopped early in the second pass and did not fail.

We therefore keep the core utilization and placement density of
``syn/config.mk`` for ``ksv_out``, and ``syn/layout/ksv_out.mk`` holds only
the hold margin. What made that run long and large was its size (66 minutes
and 12.8 GB for the first pass on three threads).

The present configuration (``OutDepth`` 64, ``ElemWidth`` 32) gives 18,630
cells with 9 macros (8 ``fakeregfile_64x64`` and 1 ``fakeregfile_128x64``)
in the synthesis step of the layout flow (``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=syn/layout/config.mk UNIT=ksv_out BUILD=full synth``), and
``make pnr UNIT=ksv_out`` laid it out (the results table above).

Whole-unit runs of ksv_acc, ksv_coef and ksv_gather
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The three units were run at the present configurations by steps, so that
detailed routing could wait for memory. ``ksv_acc`` and then ``ksv_coef``
were run to the end of global routing (the flow target ``grt``,
``NUM_CORES`` 2), and ``ksv_gather`` to the end of synthesis (the flow
target ``synth``), in ``build/pnr/<unit>/`` with the variables of
``make pnr``. The rest of each run is ``make pnr-resume UNIT=<unit>``.
Two whole-block syntheses of the NTT engine held the machine in turn
until the ``ksv_coef`` global route was done, and their timing steps alone
took up to 21 GB of the 24 GB. By the 0.3 to 0.36 MB per instance of the
``ksv_regs`` and ``ksv_struct`` routers, the routers of these units need 9
to 14 GB, so no detailed router ran beside them. Once the machine was free,
``make pnr-resume UNIT=ksv_coef PNR_CORES=6`` was started on the smallest
of the three. Its pin access took 24 minutes, and the first pass of the
router reached 60% with 2,857 violations (1,364 at 30% to 50%) when the
run was stopped after 53 minutes, at 8,523 MB.

Later, with the machine free of syntheses, ``make pnr-resume UNIT=ksv_acc
PNR_CORES=4`` ran the rest of the ``ksv_acc`` flow from its global route,
beside the simulation builds of other work (load up to 25) and paused for
32 minutes while a clean ``.ci/run`` took the machine. Its pin access took
6 minutes. The first router pass took 75 minutes at up to 13.1 GB and left
12,177 violations, and the next passes left 2,372, 1,956, 64, 2 and then
none, at a peak of 14,899 MB, 0.38 MB per instance. The run then passed
``make pnr`` (the row of ``ksv_acc`` in Results), and its 304 minutes
include the pause. Beside it, ``ksv_gather`` was run from synthesis to the
end of global routing (the flow target ``grt``) in 80 minutes at up to
1.2 GB.

Then ``make pnr-resume UNIT=ksv_coef PNR_CORES=5`` ran the rest of the
``ksv_coef`` flow from its global route, beside the simulation, synthesis
and global routing runs of other work (load 13 to 16), with the router's
scheduling group raised above them. Its pin access took 12 minutes. The
router took 91 minutes at up to 11,129 MB, 0.37 MB per instance, and its
passes left 8,249, 960, 582, 15, 4, 1, 1 and then no violations. The run
passed ``make pnr`` (the row of ``ksv_coef`` in Results) in 135 minutes of
steps. ``make pnr-resume UNIT=ksv_gather PNR_CORES=5`` followed it in the
same way. Its router took 52 minutes at up to 12,639 MB, 0.38 MB per
instance, and its passes left 6,802, 559, 243, 5, 1 and then no
violations. The run passed ``make pnr`` (the row of ``ksv_gather`` in
Results) in 140 minutes of steps, which include the 80 minutes to global
routing.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - die (um2) / utilization
     - clock tree: instances, hold buffers, setup / hold
     - global routing: instances, setup / hold
     - state
   * - ``ksv_acc``
     - 24,956 / 30%
     - 39,472, 366, +442.54 / +20.11
     - 39,474, +364.18 / +24.07
     - passed ``make pnr``
   * - ``ksv_coef``
     - 11,217 / 40%
     - 30,114, 0, +402.14 / +35.38
     - 30,114, +313.18 / +34.42
     - passed ``make pnr``
   * - ``ksv_gather``
     - 18,602 / 30%
     - 33,589, 143, +801.79 / +20.10
     - 33,589, +740.78 / +25.25
     - passed ``make pnr``

The slacks of this table are the flow's worst over both corners
(``logs/asap7/<unit>/base/4_1_cts.json`` and ``5_1_grt.json``), before the
reset pins are timed, so they are not sign-off figures. The ``ksv_acc``
figures equal those of an earlier run of the same RTL and configuration.
Its global routing took 31 minutes at 1.3 GB. The ``ksv_coef`` RTL has
since changed in its coefficient miss event and in the fill register match
behind it (``doc/synthesis.rst``), and its synthesis step now gives 28,661
cells against 28,067 before.

The ``ksv_gather`` figures equal those of an earlier run of the same RTL and
configuration, which was stopped in detailed routing with about 2,800
violations at 60% of the router's first pass.

``ksv_acc`` and its hold slack
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The earlier ``ksv_acc`` configuration (``ElemWidth`` 130, 43 tiles) ended
global routing at -41.19 ps of hold at ``BC`` on the write data of two bank
tiles, from the adder's sum register through the write-data select. On
that path the clock reached the tile 163 ps after the sum register (432
against 269 ps), so the data had to arrive 213 ps after the register's own
clock edge with the 50 ps library hold of the macro. The repair had
already placed six hold buffers on it and stopped at -38.4 ps with
RSZ-0064 ("Unable to repair all hold checks within margin"). That database
is gone, so the cause was traced on the present run.

The write-data path is unchanged in the RTL: the sum register or the
direct product register, the 2:1 select of ``ksv_acc_loop`` (one AO21
cell) and the macro pin. We read ``5_1_grt.odb`` with the Liberty files of
both corners, the SDC with the reset pins timed, propagated clocks and
global-route parasitics. Every one of the 1,104 bank write data pins then
has at least +47.01 ps of hold slack at ``BC``. The worst runs from
``u_product_slice.out_o[22]`` through the select and a placement buffer
to ``wdata_in[22]`` of a ``fakeregfile_32x46`` tile, and has no hold
buffer. The clock tree synthesis builds one tree for the macros and one
for the registers, behind a delay buffer that matches the two. At ``BC``
the register tree reaches the product register at 215.66 ps and the macro
tree reaches the tile at 237.58 ps, 22 ps apart against 163 ps before. The
data takes 118.9 ps from the register's clock pin to the macro pin (59.6 ps
of it the register's clock-to-output), against the 22 ps of skew and the
50 ps library hold.

The cause of the earlier failure was therefore the skew between the two
trees at the bank tiles, and not the 20 ps margin or the RTL path. In the
OpenROAD source of the hold repair (``RepairHold.cc``) a hold buffer is
added only where the endpoint's setup slack covers both the hold shortfall
and the buffer's own delay, it is taken back when it slows the driver's
transition by more than 20%, and the repair stops after a pass that adds
none. A repair that ends 38.4 ps short with six buffers
on the net fits those rules, although the old log that would show which
rule stopped it is gone. We did not trace why the earlier macro tree
was so much later, beyond the notes of that run, in which the legalizer
moved the leaf buffers of the packed bottom row up to 53 um. At the
present configuration of 29 tiles the hold repair after the clock tree
added 366 buffers against 383 endpoints below the 20 ps margin and ended
at +20.11 ps. The repair after global routing found no endpoint below the
margin, and the worst hold after global routing is +24.07 ps at ``BC``,
on a register to register path inside ``ksv_modadd``. The clock is 2.5 ns, as
before. After detailed routing the worst hold is +23.68 ps at ``BC`` and +61.79 ps
at ``WC`` (``6_corners.rpt``), so the hold miss of the earlier
configuration is closed without relaxing the clock.

The bank tiles are still packed with only their halos between them, and
the clock tree step still legalizes over the whole die
(``syn/layout/ksv_acc_cts.tcl``, largest move 40.2 um). A trial run to the
clock tree with a 4 um halo (``MACRO_PLACE_HALO=4 4`` on the command line,
so that standard-cell rows stay between the tiles) kept the largest move at
6.4 um but ended with 129 ps of hold skew against 107 ps, 752 hold buffers
against 366 and +377.25 ps of setup against +442.54 ps, so we kept the
2 um halo.

In the earlier ``ksv_regs`` run the hold slack at the BC corner was the
smallest margin of the passing units. Its worst hold path ended at a job
RAM macro (50 ps of library hold at the BC corner).

NTT engine
----------

The four small units of the NTT engine are laid out whole, at the shipped
configuration, through their synthesis wrappers in ``syn/wrappers/``. They
synthesize below 40,000 cells as they are (``make synth UNIT=<unit>
BUILD=ntt``), so no unit has a layout wrapper or a reduced configuration.
``syn/pnr.mk`` lists them in ``PNR_NTT_UNITS``, adds them to the runs of
``make pnr`` and passes ``BUILD=ntt`` after ``BUILD=full`` on the flow's
command line for them, so that the flow reads ``rtl/ksv_ntt.f`` and the
wrapper. The later assignment wins in GNU make. The ports, the reset
timing and the checks are those of the SpMV units.

.. code-block:: text

    make pnr UNIT=ksv_ntt_seq       # likewise ksv_ntt_load, ksv_ntt_store, ksv_ntt_regs

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - top module
     - cells / macros after synthesis
     - port bits
     - settings other than ``syn/config.mk``
   * - ``ksv_ntt_seq``
     - ``ksv_ntt_seq_syn``
     - 24,594 / 0
     - 4,925
     - core utilization 12%
   * - ``ksv_ntt_load``
     - ``ksv_ntt_load_syn``
     - 26,632 / 0
     - 1,926
     - none
   * - ``ksv_ntt_store``
     - ``ksv_ntt_store_syn``
     - 32,268 / 8
     - 1,962
     - hold margin 20 ps
   * - ``ksv_ntt_regs``
     - ``ksv_ntt_regs_syn``
     - 39,839 / 35
     - 2,295
     - core utilization 30%, placement density 0.50, hold margin 20 ps

The sequencer passes whole jobs and plans through its ports, so it has
4,925 port bits on 3,436 um2 of cells. The pin placer puts pins two tracks
apart on M4 and M5, about ten to the micron of die edge. At 40% the edge
would hold about 3,900 of them, and at the 12% of
``syn/layout/ksv_ntt_seq.mk`` the placer had 7,072 slots. The units with
RAM tiles repair hold to 20 ps, as ``ksv_gather`` and ``ksv_acc`` do,
because the SpMV units with tiles that ran without a margin ended below
20 ps at ``BC`` or went negative after the reroute. The descriptor queue of
``ksv_ntt_regs`` (8 x 1,578 bits) fills 35 tiles, and the lower utilization
and density leave the router room around them, as for the 29 tiles of
``ksv_acc``.

Runs to global routing
~~~~~~~~~~~~~~~~~~~~~~

The units were run one at a time to the end of global routing only (the
flow target ``grt``), with the variables of ``make pnr``, ``NUM_CORES`` 2
and ``nice -n 10``, in ``build/pnr/<unit>/``. Both runs were made with one
port delay of 500 ps for setup and hold and with the reset pins untimed to
the end of the flow, before ``pre_cts.tcl`` and the 0 ps minimum existed:

.. code-block:: text

    make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/layout/config.mk UNIT=ksv_ntt_seq \
      BUILD=full WORK_HOME=$PWD/build/pnr/ksv_ntt_seq NUM_CORES=2 BUILD=ntt grt

Detailed routing was not run for any of them, because a detailed router of
another layout held the machine and only one can run at a time beside the
other work. ``syn/layout/corners.tcl`` and ``syn/pnr_check.py`` need the
routed database, so they were not run either, and none of the four has
passed ``make pnr``. The rest of a run is ``make pnr-resume UNIT=<unit>``,
which starts the detailed router.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - die (um2) / utilization
     - clock tree: instances, hold buffers, setup / hold
     - global routing: instances, setup / hold
     - run time / peak memory
     - state
   * - ``ksv_ntt_seq``
     - 29,317 / 12% (14.6% after the clock tree)
     - 36,333, 0, +1070.30 / +24.29
     - 36,333, +989.72 / +38.42
     - 101 min / 1,287 MB
     - global routing done, detailed routing not run
   * - ``ksv_ntt_load``
     - 9,828 / 40% (42.7% after the clock tree)
     - 28,650, 0, +976.20 / +22.60
     - 28,650, +885.05 / +31.07
     - 41 min / 966 MB
     - global routing done, detailed routing not run
   * - ``ksv_ntt_store``
     - not run
     - not run
     - not run
     - not run
     - not started
   * - ``ksv_ntt_regs``
     - not run
     - not run
     - not run
     - not run
     - not started

The slacks are the flow's worst over both corners
(``logs/asap7/<unit>/base/4_1_cts.json`` and ``5_1_grt.json``), before the
reset pins are timed, so they are not sign-off figures. Run time and peak
memory are the sum and the largest of the step logs' time lines, as
``syn/pnr_check.py`` reads them. Each run shared the machine with the
detailed router of another layout, several syntheses and proofs (load 13
to 15 on 8 cores), and several steps of ``ksv_ntt_seq`` got about 60% of
one core.

The ``ksv_ntt_seq`` run kept the synthesis step of a first attempt, which
was stopped in the floorplan when ``syn/layout/ksv_ntt_seq.mk`` was added,
and ran again from the floorplan. Its synthesis step gave 24,594 cells, as
``make synth`` does, and the floorplan added 4,399 tie cells for constant
bits. Global placement took 50 of the 101 minutes. Its routability mode
took 25 rounds to bring the estimated congestion from 1.24 to 0.9986,
and we did not look into where that congestion was. Global routing took 25 minutes, of which pin access took 16, and
ended with no overflow at 12.7% of the tracks (17.8% of M2, 20.7% of M3,
17.8% of M4 and under 8% above). Neither the clock tree step nor the one
after global routing found a hold or setup violation, so no buffer was
added.

The ``ksv_ntt_load`` run went through in 41 minutes. Its global placement
took 5 minutes with one round of the routability mode (estimated
congestion 0.74), and pin access took 20 of the 23 minutes of global
routing, which ended with no overflow at 13.9% of the tracks (31.3% of M2
and 26.8% of M3). It, too, needed no hold or setup buffer. Its 1,926 port
bits fit the 4,068 pin slots of the die at 40%.

``ksv_ntt_store`` and ``ksv_ntt_regs`` were not started, because the first
two runs took the time that was available for them, and their
configurations are untried. Their settings above are chosen from the SpMV
runs, not from runs of these units.

Reduced configurations of the large units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ksv_ntt_tile``, ``ksv_ntt_scale``, ``ksv_ntt_twiddle`` and
``ksv_ntt_bfly`` are far above 40,000 cells at the shipped configuration
(104,003, 1,142,140, 1,146,324 and 2,267,161) and have no layout yet. The
configurations below are proposed to bring them under the limit. None of
them has been synthesized, so every count in this table is an estimate
scaled from the runs of ``doc/synthesis.rst`` and from the SpMV
``ksv_mont`` layout at 32 bits (15,302 cells), not a measurement.

``ksv_ntt_mul`` holds two ``ksv_mont``, so the scale and twiddle units hold
two multipliers and the butterfly unit two per lane. A ``ksv_mont`` of 64
bits is estimated at about 45,000 cells (from a fit in ``ElemWidth`` and its
square through the 15,302 cells at 32 bits and the 517,812 of the flat
256-bit synthesis), so no unit that holds a multiplier gets under 40,000
cells at the 64 bits of the test configuration. The three need 32-bit
elements, the fewest that ``ksv_mont`` accepts.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - proposed configuration
     - estimated cells
     - RAMs
     - unit test of that configuration
   * - ``ksv_ntt_tile``
     - ``TileLog`` 9, ``ElemWidth`` 64
     - about 30,000
     - each of the 12 banks (128 x 64) on one ``fakeregfile_128x64``, which
       the wrapper's least-footprint rule also picks for the shipped banks
     - none yet. The testbench takes only the test and the shipped
       configuration, so it needs a define for the tile size and width and a
       build that runs ``+mode=map`` and ``+mode=ports``
   * - ``ksv_ntt_scale``
     - ``ElemWidth`` 32, ``MaxLog`` 16
     - about 35,000
     - both queues (16 deep) in flops, where the shipped build has 10 tiles
     - none yet. A build with ``TB_WIDTH=32`` beside ``ntt_scale_w64``,
       running the six cases of that build
   * - ``ksv_ntt_twiddle``
     - ``TileLog`` 6, ``ElemWidth`` 32, ``MaxLog`` 16, one lane
     - 35,000 to 45,000, so it may not fit
     - the roots RAM (256 x 32) on macros, and the rings, the table (32 x
       32) and both queues in flops, where all of them are on the 56 tiles
       of the shipped build
     - none yet. A build ``TB_TILE_LOG=6``, ``TB_WIDTH=32``, ``TB_LANES=1``
       beside ``ntt_twiddle_t6_w64_l1``, and 32-bit moduli in
       ``twiddle_vectors.py``
   * - ``ksv_ntt_bfly``
     - ``TileLog`` 6, ``ElemWidth`` 32, ``MaxLog`` 16, one lane
     - about 35,000
     - none in the unit
     - none yet. A build ``TB_TILE_LOG=6``, ``TB_WIDTH=32``, ``TB_LANES=1``
       beside ``ntt_bfly_t6_w64_l1``, running its seven cases, and 32-bit
       moduli in ``ntt_field.py``

The field scripts of the butterfly and twiddle testbenches write moduli for
64 bits and for the wide list only, so a 32-bit build needs 32-bit primes
with a root of order 2^16. We did not check whether the scale testbench
picks its moduli in a way that works at 32 bits. With two lanes the
butterfly unit holds four multipliers (about 60,000 cells at 32 bits), so
only the one-lane form fits. At 32 bits the queues of the scale and twiddle
units and the twiddle rings and table fall below the 4,096 bits that the
RAM wrappers build from flops, and neither unit passes the wrappers a lower
threshold, so their layouts would not keep the RAM structure of the shipped
build as the SpMV layouts do. The
tile at ``TileLog`` 9 keeps it. Its test configuration (``TileLog`` 6,
``ElemWidth`` 64), which ``ksv_ntt_tile_map`` and ``ksv_ntt_tile_test_ports``
already run, holds its 12 banks of 16 x 64 bits in flops.
