Layout
======

We lay the block out with the stock OpenROAD flow on the ASAP7 PDK, from the
flow configuration and the SDC of synthesis (``syn/config.mk`` and
``syn/constraints.sdc``). The clock is 2.5 ns on ``clk_i``, every other port
has 500 ps of input or output delay, and the flow times the slow (``WC``)
and the fast (``BC``) corner. The RAM macros are placed by the flow's macro
placer with the 2 um halo of ``MACRO_PLACE_HALO``.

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
runs below one after the other and prints one table. ``PNR_CORES`` sets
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

Every run uses the full build (``BUILD=full``), so the witness cache and the
checker are in. Core utilization is 40% and placement density 0.60 from
``syn/config.mk`` unless the table says otherwise.

Reduced configurations
----------------------

The structure of a unit is kept when every pipeline stage, every arbiter and
queue, and every RAM is still there and every RAM is built as in the full
configuration, that is from the same kind of part (macros or flops). A RAM
of ``ksv_ram_1r1w`` goes to flops at 4,096 bits or less, so each count below
is the smallest that keeps the unit's macro RAMs above that size. We read
the RAM mapping from Yosys (``read_slang``, ``hierarchy -check``, ``proc``,
``flatten``, ``stat``, with the macro Liberty files read as ``-lib``), and
every configuration below elaborates there with no latch.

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
     - ``NumContexts`` 2 (4)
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
     - ``NumTags`` 16 (256), ``WitnessCacheLines`` 512 (2,048), core
       utilization 30%, placement density 0.50, hold margin 20 ps
     - 8 / 49 (7 / 118)
     - 512 elements (256 lines of two) keep the line RAM and the data RAM
       in macros and every hit, miss and merge path. At 16 tags the per-tag
       witness RAMs and the Montgomery context RAM stay in macros, and they
       go to flops at 8. The
       small-path context RAM (16 x 66) goes to flops, the one RAM that
       changes kind, which saves about 13,000 cells against 64 tags.
   * - ``ksv_acc``
     - ``ksv_acc_pnr``
     - ``NumOpenRows`` 32 (256), ``ElemWidth`` 130 (256), core
       utilization 30%, placement density 0.50
     - 1 / 43 (1 / 60)
     - The four lanes and four loop stages stay. A lane bank (rows x width)
       must stay above 4,096 bits, so 32 rows need more than 128 bits, and
       130 is the smallest even width above. Each bank is three
       ``fakeregfile_32x46`` instead of four at 144 bits. The adder keeps
       five 32-bit pieces with the carry select between them.
   * - ``ksv_out``
     - ``ksv_out_pnr``
     - ``OutDepth`` 16 (32), ``ElemWidth`` 32 (256)
     - 1 / 39 (0 / 44)
     - The stream buffers stay in macros at 16 entries and go to flops at 8.
       Their width and that of the checker's input RAM do not follow
       ``ElemWidth``. The checker's multiplier is ``ksv_mont`` at 32 bits
       as above, and its retire RAM, whose width follows ``ElemWidth``,
       goes to flops (it does so at 64 bits as well).
   * - ``ksv_struct``
     - ``ksv_struct_pnr``
     - ``StructBursts`` 8 (16)
     - 1 / 26 (1 / 34)
     - The eight landing banks (128 x 64 bits each) stay in macros, and 8 is
       the smallest legal count. The pointer streams hold one slot each
       instead of four, so their slot FIFOs are one deep. The row queues
       do not follow the configuration and keep their 18 macros.
   * - ``ksv_coef``
     - ``ksv_coef_pnr``
     - ``CoefLines`` 128 (1,024)
     - 4 / 26 (4 / 6)
     - At 32 sets each data RAM (32 x 256) tiles onto six
       ``fakeram_32x46`` instead of one ``fakeram7_256x256``, and at 16
       sets it would go to flops. The tag RAMs are flops in both.
       ``syn/layout/ksv_coef.mk`` adds the macro to the flow.

These two reductions stay far above 40,000 cells. The synthesis step of
``make pnr UNIT=ksv_struct`` gives 67,279 cells (71,078 at full size) and
that of ``make pnr UNIT=ksv_coef`` 88,708 (161,640). Most of what remains
has no configuration field. Of the 12,884 flops of ``ksv_struct``, 6,192
are the six 2-beat FIFOs of the stream readers, and of the 13,247 flops of
``ksv_coef``, 6,657 are in the fill registers.

The ``ksv_acc`` configuration stays above 40,000 cells. Yosys alone with
the flow's speed script (``read_slang`` of the unit and the wrapper,
``synth -flatten -noabc``, ``abc`` with ``abc_speed.script`` and the
slow-corner Liberty files) maps it to 43,858 cells and 43 macros. The same
run gives 49,230 for the 144-bit configuration of the earlier RTL, for which
the synthesis step of the layout flow gave 48,570 cells and 55 macros, so
the flow's count should come to about 43,300. The flow's synthesis step has
not been run on it. The same Yosys run per module gives ``ksv_acc_loop``
16,882 cells (the banks, operand selects, write data and ``ksv_modadd``),
``ksv_acc_rows`` 10,236 (96 pending counters of 12 bits) and
``ksv_acc_lanes`` 7,631, which leaves about 9,100 for the intakes, the
product slice and the output buffer. Each of these modules is below 40,000
cells, so they can be laid out one at a time from the same configuration
and SDC.

Simulated configurations
------------------------

A configuration that is laid out must also be one that works, so each
layout configuration has unit tests in ``make test``. The ``ksv_out`` and
``ksv_regs`` testbenches are built with ``TB_LAYOUT`` and then place the
layout wrapper itself, and at the start they check that the wrapper binds
the configuration the testbench expects. ``ksv_mont`` and ``ksv_small`` are
laid out without a wrapper, so their testbenches are built at the layout
width. Expected values come from each testbench's own wide-integer model,
and for the galois tests also from vectors that galois computes.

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
     - ``OutDepth`` 16, ``ElemWidth`` 32, full build
     - ``out_layout_random``, ``_hold``, ``_check_mont``, ``_check_std``,
       ``_check_small``, ``_check_moduli``, ``_killed``, ``_abort``,
       ``_rate_check``
     - random and held backpressure on 16-entry buffers, the checker at 32
       bits in both domains on 2^31 - 1, 2^16 + 1 and six random odd moduli
       of 2 to 31 bits, and a job without the check whose rows fill all 256
       bits of the streams
   * - ``ksv_out``
     - the same, lite build
     - ``out_layout_lite_random``, ``_hold``, ``_abort``, ``_check``,
       ``_rate``
     - the streams alone, with a job's check enable ignored
   * - ``ksv_regs``
     - ``NumContexts`` 2, full build
     - ``regs_layout_sweep``, ``_access``, ``_push_full``, ``_context``,
       ``_flush``, ``_flush_edge``, ``_abort``, ``_irq``, ``_kill``,
       ``_perf``, ``_random_queue``, ``_reset``
     - the cases of the full build, with jobs and context writes on
       contexts 0 and 1. The sweep expects ``CAPS.NUM_CONTEXTS`` to read 2
       and the registers of contexts 2 and 3 to answer as holes

The other units are simulated in their layout configurations by builds of
their own testbenches: ``struct_bursts8`` (``StructBursts`` 8),
``ksv_coef_lines128`` (``CoefLines`` 128), ``gather_layout`` and
``acc_layout`` (``NumOpenRows`` 32, ``ElemWidth`` 130).

Not simulated:

- any layout configuration in a top-level test, because the layouts are
  of single units;
- the ``ksv_regs`` layout in the lite build, which is not laid out;
- a descriptor that names context 2 or 3 at ``NumContexts`` 2. The RTL cuts
  the index to one bit, so such a job runs on context 0 or 1 without an
  error. The specification names four contexts and gives no outcome for a
  build with fewer.

Checks
------

``syn/layout/corners.tcl`` reads ``6_final.odb`` with the Liberty files of
both corners, the SDC and the extracted ``6_final.spef``, and writes
``reports/asap7/<unit>/base/6_corners.rpt``. It gives the worst setup and
hold slack and the total negative slack at each corner, and the count of
unrouted nets (a signal net of two or more pins with no wire). The SDC
leaves the reset pins untimed until the reset tree is built, and the flow
keeps the SDC of synthesis to the end, so this run sets
``KSV_TIME_RESET=1`` and times recovery and removal as well.

``syn/pnr_check.py`` then reads:

- ``logs/asap7/<unit>/base/5_2_route.json``, the router's DRC count;
- ``logs/asap7/<unit>/base/6_report.json``, the final cell count, area and
  the flow's worst setup and hold slack over both corners;
- ``reports/asap7/<unit>/base/6_finish.rpt``, which must hold the sections
  ``report_tns``, ``report_wns``, ``report_worst_slack`` and
  ``report_check_types``;
- ``reports/asap7/<unit>/base/5_route_drc.rpt``, the router's violations;
- ``reports/asap7/<unit>/base/6_corners.rpt``;
- the step logs in ``logs/asap7/<unit>/base/``, whose time lines give the
  run time (the sum over the steps) and the peak memory (the largest
  step) of the table.

A run fails on a missing report, metric or section, on a line of
``6_corners.rpt``, ``5_route_drc.rpt`` or a step log's time line that it
cannot parse, on any router DRC violation or unrouted net, and on negative setup or hold slack at
either corner.

Results
-------

Slack is in ps at the 2.5 ns clock, from ``6_corners.rpt``. Each row was
measured by ``make pnr UNIT=<unit>``, except where the text below the table
says otherwise, and run time and peak memory are those that
``syn/pnr_check.py`` prints. Every run shared the machine with synthesis,
simulation or other layout runs.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - cells / macros
     - DRC / unrouted
     - WC setup / hold
     - BC setup / hold
     - run time / peak memory
     - result
   * - ``ksv_glue``
     - 1,419 / 0
     - 0 / 0
     - +1311.96 / +68.63
     - +1414.71 / +30.32
     - not recorded
     - pass
   * - ``ksv_regs``
     - 30,662 / 14
     - 0 / 0
     - +585.06 / +80.21
     - +1357.59 / +19.05
     - 169 min / 9.5 GB
     - pass
   * - ``ksv_mont``
     - 15,302 / 0
     - 0 / 0
     - +552.49 / +92.21
     - +1595.46 / +45.55
     - 50 min / 4.5 GB
     - pass
   * - ``ksv_small``
     - 26,490 / 0
     - 0 / 0
     - +634.68 / +36.56
     - +1646.18 / +13.47
     - 25 min / 9.1 GB
     - pass

The glue and ``ksv_mont`` rows ran with ``PNR_CORES=2``. The ``ksv_small``
row is from ``make pnr-resume UNIT=ksv_small PNR_CORES=6`` on an otherwise
idle machine, which ran the whole flow again from synthesis because the
sources had changed since the stopped run. The ``ksv_regs`` row ran with
``PNR_CORES=3`` next to five other layouts and the whole-block synthesis,
so its 169 minutes are mostly waiting for a core. Its macro placement took
17 minutes and detailed routing 114, in five passes (7,131 violations after
the first, then 704, 420 and 1, and none after the fifth), at 9.5 GB.
Detailed routing took 39 of the 50 ``ksv_mont`` minutes. Its first pass
left 2,127 violations, and three more passes cleared them.

The other units have not reached the end of the flow. The figures below are
the flow's worst slack over both corners at the last finished step (from
``logs/asap7/<unit>/base/<step>.json``), before detailed routing and before
the reset pins are timed. They are not sign-off figures.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - instances / macros
     - last finished step
     - setup / hold
     - state
   * - ``ksv_out``
     - 42,183 / 27
     - global routing (``5_1_grt``)
     - +508.43 / +10.07
     - in detailed routing, 8,406 violations after the first pass
   * - ``ksv_gather``
     - 71,050 / 49
     - clock tree (``4_1_cts``)
     - +568.19 / +20.03
     - stopped in global routing
   * - ``ksv_acc``
     - 60,906 / 55
     - clock tree (``4_1_cts``)
     - +39.28 / +20.01
     - stopped in global routing
   * - ``ksv_struct``
     - 70,234 / 26
     - floorplan (``2_1_floorplan``)
     - +1042.91 / -1.98
     - stopped in global placement
   * - ``ksv_coef``
     - 90,795 / 26
     - floorplan (``2_1_floorplan``)
     - +699.97 / -1.93
     - stopped in global placement

All six ran together from the start, next to the whole-block synthesis,
with ``PNR_CORES`` of 2 or 3. The detailed router's memory follows the
instance count (4.5 GB for ``ksv_mont``, 9.1 to 9.5 GB for ``ksv_small``
and ``ksv_regs``, 13.6 GB for ``ksv_out`` in its second pass), so at most
two routers fit the machine's 24 GB at a time. We therefore stopped
``ksv_struct`` and ``ksv_coef`` in global placement and ``ksv_acc`` and
``ksv_gather`` in global routing, where both were removing overflow (9 and
6 of 30 extra iterations), to leave memory for the two routers and the
whole-block synthesis. At about 0.3 MB per instance, ``ksv_acc``,
``ksv_gather`` and ``ksv_struct`` need 18 to 22 GB each, so each needs the
machine to itself, and ``ksv_coef`` about 27 GB, more than the machine has. ``make pnr-resume UNIT=<unit>`` continues a stopped run
from its last finished step.

The ``ksv_out`` run repaired hold to the 10 ps margin of
``syn/layout/ksv_out.mk``. Without it, global routing ended at -0.44 ps at 15
endpoints, and the run was taken back to the clock tree with the margin.
``ksv_gather`` and ``ksv_acc`` use a 20 ps margin, and both held it after the
clock tree. The ``ksv_acc`` setup margin after the clock tree (+39 ps,
against +679 ps after synthesis of the full-size unit) is thin, and we have
not examined its worst path.

An earlier ``ksv_gather`` run without the hold margin took 1 h 36 min to
the end of global routing, 49 minutes of it in global routing, and peaked
at 2.2 GB there. The kernel stopped its detailed router at 13.7 GB when
memory ran out, at 10% of the first pass. Its hold repair had reached
+0.18 ps before global routing, and the reroute of its 295 buffers took
hold back to -8.85 ps at 8 endpoints, which led to the 20 ps margin.

The synthesis step of the ``ksv_out`` layout configuration gives 38,814
cells with 27 ``fakeregfile_32x46`` macros. The 39 macros of the table of
reduced configurations are counted before optimization, and which 12 tiles
synthesis removes has not been examined.

The ``ksv_regs`` hold slack at the BC corner is the smallest margin of the
passing units. Its worst hold path ends at a job RAM macro (50 ps of library
hold at the BC corner).

Before the ``ksv_small`` run above, the kernel stopped its detailed router
twice, with the router holding 7.8 GB, the largest single process at the
time. The first attempt (``make pnr UNIT=ksv_small``) took 64 minutes to
that point: 23 minutes to the end of global routing, then 14 minutes of pin
access and 23 minutes for the router's first pass, which left 2,990
violations. The second (``make pnr-resume UNIT=ksv_small``) repeated the
router from the global route and was stopped after 36 minutes, at the end
of the same pass. At the earlier ``ElemWidth`` of 64 the unit had 33,603
cells.
