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

The SDC leaves the reset pins untimed until the reset net has been buffered
by placement. ``syn/layout/pre_cts.tcl`` runs before clock tree synthesis
(``PRE_CTS_TCL``) and lifts both reset exceptions, and every later stage
reads the SDC that the clock tree step writes. The repair after the clock
tree, the repair after global routing and the final report therefore time
recovery and removal from ``rst_ni`` with its 0 ps minimum, as well as the
data pins. The detailed router runs no timing. The run stops if any timing
exception other than the one below is left. The reset pins of
``ksv_rst_sync`` stay untimed in every run, because ``rst_ni`` is
asynchronous where it enters the synchronizer, whose stages release through
their own chain. Of the layouts only the glue holds the synchronizer. In the
other units ``rst_ni`` is the released reset from a flop on ``clk_i``.

With no delay outside an input, a flop that takes a port directly needs
about its clock latency of hold buffers at ``BC``. Where a unit has many
such ports this is more than the repair's cap of 20% of the instance count,
at which the repair stops the run (RSZ-0060). ``syn/layout/repair_cap.tcl``
therefore raises the cap to the instance count for the repairs after the
clock tree and after global routing. Such a flop also ends the repair at
about its margin, and the router's detours can then take it below zero. The
units therefore repair hold to 10 ps (``HOLD_SLACK_MARGIN``) unless their
``.mk`` file sets more.

The whole block synthesizes to well over a million cells
(``doc/synthesis.rst``), far past the 40,000 cells up to which the
specification asks for the block to be laid out whole. We therefore lay it
out unit by unit, each at the smallest configuration that keeps its
structure.

.. code-block:: text

    make pnr UNIT=ksv_regs          # one unit, in build/pnr/ksv_regs/
    make pnr-resume UNIT=ksv_regs   # continue a stopped run of that unit
    make pnr                        # the 13 runs below, then the table

``make pnr UNIT=<unit>`` clears ``build/pnr/<unit>/``, runs the flow to the
end (``6_final.odb``), then ``syn/layout/corners.tcl`` on the final
database, then ``syn/pnr_check.py``. ``make pnr`` does this for the nine
SpMV runs below (the glue and eight units) and the four small NTT units of
the last section, one after the other, and prints one table. ``PNR_CORES``
sets the flow's thread count (default 2). ``make pnr-resume UNIT=<unit>`` keeps
the folder and continues the flow from its last finished step, for a run
that the kernel or a user has stopped, and then runs the same checks.

Flow configuration
------------------

``syn/layout/config.mk`` includes ``syn/config.mk`` and changes only what a
layout needs:

- A unit with a layout wrapper (``syn/layout/<unit>_pnr.sv``) is laid out
  through it. The wrapper has the ports of the synthesis wrapper and passes
  the build's ``ksv_cfg_t`` to the unit with the fields below reduced. The
  exception is ``ksv_struct_pnr``, which gives the R channel of port 0 as
  flat ports at the narrow width.
- ``syn/layout/<unit>.mk``, where it exists, holds the other settings of
  that unit.
- The wrappers of ``ksv_coef`` and ``ksv_gather`` take their configuration
  from ``syn/layout/ksv_layout_pkg.sv``, and that of ``ksv_acc`` from
  ``syn/layout/ksv_acc_layout_pkg.sv``. The unit testbenches read the same
  packages.

Every run uses the full build (``BUILD=full``), with the witness cache and
the checker. Core utilization is 40% and placement density 0.60 from
``syn/config.mk`` unless the table below says otherwise.

Layout runs are synthesized flat and with the flow's speed mapping script,
also for the units whose own synthesis keeps the hierarchy or maps for area
(``syn/config.mk``).

Unit settings
~~~~~~~~~~~~~

Besides the top module of ``ksv_mont`` and ``ksv_small`` and the 5% of the
glue (see the table below), the units' ``.mk`` files set the following, for
these reasons. Some of them rest on runs with the earlier constraints,
which gave every port 500 ps of delay for hold as well and left the reset
pins untimed through routing, and those are marked.

- ``ksv_regs`` is laid out at 30% utilization and 0.50 density. At 40% and
  0.60 the repair put 5,491 hold buffers on its register and job ports, and
  global routing then ended with 597 gcells of overflow (GRT-0116) around
  the 14 job RAM tiles.
- ``ksv_small`` is laid out at 30%, because its digit products are dense in
  pins and a larger core eases detailed routing.
- ``ksv_acc`` is laid out at 30% and 0.50 to leave the router room around
  the 29 RAM tiles on the partial-sum buses. It repairs hold to 20 ps, as
  ``ksv_gather`` does, because the lane banks take their write data from
  flops next to their pins (50 ps of library hold at ``BC``). The margin
  was set with the earlier constraints, and 10 ps has not been tried.
- ``ksv_gather`` repairs hold to 20 ps. The reason comes from a run without
  a margin, of an earlier and larger configuration (16 tags at the full
  element width) with the earlier constraints. There the hold repair after
  global routing ended at +0.18 ps, mostly at the write pins of the cache
  data RAM, and the reroute of its 295 hold buffers left 8 endpoints below
  zero, the worst at -8.85 ps. Its 30% and 0.50 were set for the same
  configuration, with 49 RAM tiles and 512-bit buses between them, and the
  11 tiles of the present one have not been tried at 40%.
- ``ksv_coef`` adds ``fakeram_32x46`` to the macros of ``syn/config.mk``,
  because the full build does not use it.

Two hooks of ``ksv_acc`` change the flow itself, and both also run
``pre_cts.tcl`` and ``repair_cap.tcl``:

- The macro placer packs the lane banks into two rows along the bottom edge
  with only their halos between them, and the clock tree puts its leaf
  buffers into those gaps, more than the legalizer's default 100 rows from a
  free site (DPL-0036). ``syn/layout/ksv_acc_cts.tcl`` therefore legalizes
  the clock tree step over the whole die, and in the run of Results its
  largest move is 40.2 um.
  The unit keeps the 2 um halo. A 4 um halo, which keeps standard-cell rows
  between the tiles, shortened the moves in a trial to the clock tree with
  the earlier constraints, but about doubled the hold buffers and lowered
  the setup slack.
- ``syn/layout/ksv_acc_grt.tcl`` takes 22% of the routing layers' capacity
  off for global routing instead of the platform's 25%. At 25%, in a run
  with the earlier constraints, global routing ended with 5 gcells of
  overflow beside the left bank block and at the left edge. The hook also
  sets the setup margin of the repair after global routing to 100 ps
  instead of the flow's 0 ps. At 0 ps the repair left +1.55 ps on the path
  from ``abort_i`` through 51 hold buffers to the read address of a lane
  bank tile, and routing took that path to -12.28 ps at ``WC``.

Reduced configurations
----------------------

The structure of a unit is kept when its pipeline stages, arbiters, queues
and RAMs are all still there and each RAM is built as in the full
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
The other units keep 4,096, and each count in their rows is the smallest
that keeps their macro RAMs above that size. We read the RAM mapping from the
synthesis step of the layout flow (``synth_stat.txt``), and for
``ksv_regs``, ``ksv_struct`` and ``ksv_out`` also from Yosys
(``read_slang``, ``hierarchy -check``, ``proc``, ``flatten``, ``stat``,
with the macro Liberty files read as ``-lib``).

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
       of cells. At 40% the die perimeter is about 85 um with 824 pin
       positions, and the flow's pin placer stops (PPL-0024). At 5% the die
       is 56.6 um square, and its perimeter of 226 um holds 2,296.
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
     - The RAMs that are on macros in the full build stay on macros. The
       two witness copies (32 x 66), the Montgomery context (32 x 68), the
       small-path context (32 x 66), the line RAM (64 x 28) and the data RAM
       (64 x 66) are all above 1,024 bits. The seven queues are flops in
       both, and the 16-entry fill buffer stays. 128 elements (64 lines of
       two) keep the hit, miss and merge paths of the witness cache. An
       element takes an 8-byte slot, and the slot bits above the element
       stay in the beat. The 128-bit beat holds one line, as the 512-bit
       beat does at full size.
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
     - 1 / 7 (1 / 36)
     - At 8 slots of 16 beats of 128 bits the two landing banks (128 x 64
       bits each) stay in macros. 8 is the smallest legal slot count and 128
       bits the narrowest legal beat, which still has two lanes to select
       from. The pointer streams hold one slot each instead of four, so their
       slot FIFOs are one deep. The row queues follow ``NumOpenRows`` and hold
       twice as many rows, so the open queue (128 x 35) and the emitter
       queue (128 x 227) stay in macros.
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
``ksv_gather`` keeps its 16-entry fill buffer, whose entries 8 to 15 are
never written in a build with 8 fill registers. The layout configurations of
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
     - 41,738 / 4, on the RTL before the last change to the coefficient
       miss event
   * - ``ksv_coef``
     - the same with 8 fill registers (the layout configuration)
     - 28,661 / 4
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

At the 4,096-bit threshold the three units stayed above 40,000 cells at
every size that we synthesized with their large RAMs on macros. The
smallest gave 51,119 cells for ``ksv_coef`` (``CoefLines`` 256,
``ElemWidth`` 72), 47,754 for ``ksv_gather`` (``NumTags`` 64,
``WitnessCacheLines`` 512) and 43,777 for ``ksv_acc`` (``ElemWidth`` 130)
in the same synthesis step. Their layout wrappers lower the threshold
instead. At 64 bits ``ksv_acc`` cannot hold the 64-bit modulus, and its
lane banks fit ``fakeregfile_64x64`` with half the depth unused, so the
65-bit configuration has more tiles. The synthesis steps of the runs in
Results give the counts of the three layout configurations again.

The synthesis step of the ``ksv_struct`` layout, run alone as
``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/layout/config.mk
UNIT=ksv_struct BUILD=full synth``, gives 39,276 cells with 7
``fakeregfile_128x64`` macros (``synth_stat.txt``), 724 below 40,000. With
128 open rows, and the open queue at twice the ring, it gave 40,056, and
with an open queue of one ring 39,816 with 11 macros. At ``StructBursts`` 8
alone and the 512-bit beat it gave 67,279, and 71,078 at full size. Most of
the saving is in the six 2-beat FIFOs of the stream readers, which held
6,192 of the 12,884 flops at the 512-bit beat. The RAMs of ``ksv_struct``
keep the 4,096-bit threshold.

Simulated configurations
------------------------

A configuration that is laid out must also be one that works, and each
layout configuration has unit tests in ``make test``. The ``ksv_out``,
``ksv_regs``, ``ksv_struct`` and ``ksv_coef`` testbenches are built with
``TB_LAYOUT``, and the ``ksv_gather`` testbench with ``GATHER_LAYOUT``, and
then place the layout wrapper itself, and at the start they check that the
wrapper binds the configuration the testbench expects (for ``ksv_coef`` also
the fill count). The ``acc_layout`` build of the ``ksv_acc`` testbench
places ``ksv_acc`` with the configuration and RAM threshold of
``ksv_acc_layout_pkg`` and checks at time 0 that the configuration equals
the one ``ksv_acc_pnr`` binds. Because these builds also take the RAM
threshold of the layout, the reduced arrays are simulated on the macro
models of ``rtl/macros/``, as they are laid out. ``ksv_mont`` and
``ksv_small`` are laid out without a wrapper, and their testbenches are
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
       (``doc/ksv_struct.rst``)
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

- ``logs/asap7/<unit>/base/5_2_route.json``, the router's DRC count
- ``logs/asap7/<unit>/base/6_report.json``, the final cell count, area and
  the flow's worst setup and hold slack over both corners
- ``reports/asap7/<unit>/base/6_finish.rpt``, which must hold the sections
  ``report_tns``, ``report_wns``, ``report_worst_slack`` and
  ``report_check_types -max_slew -max_cap -max_fanout -violators`` and a
  ``worst slack max`` line
- ``reports/asap7/<unit>/base/5_route_drc.rpt``, the router's violations
- ``reports/asap7/<unit>/base/6_corners.rpt`` and ``6_corners.sdc``
- ``results/asap7/<unit>/base/6_final.sdc``, the SDC of the final stage
- ``results/asap7/<unit>/base/6_final.def``, whose ``DESIGN`` line names
  the design and whose ``PINS`` section gives the signal ports
- ``logs/asap7/<unit>/base/4_1_cts.log``, which must hold the line in which
  ``pre_cts.tcl`` reports the reset pins timed, with the same count of
  asynchronous pins as ``6_corners.rpt``
- the step logs in ``logs/asap7/<unit>/base/``, whose time lines give the
  run time (the sum over the steps) and the peak memory (the largest
  step) of the table

A run fails on a missing report, metric or section, on a line of
``6_corners.rpt``, ``5_route_drc.rpt``, a step log's time line or a pin of
``6_final.def`` that it cannot parse, on a clock tree step that did not
lift the reset exceptions, on any router DRC violation or unrouted net, and
on negative setup, hold, recovery or removal slack at either corner. A
negative final setup or hold slack in ``6_report.json`` or a negative
``worst slack max`` in ``6_finish.rpt`` also fails it, as does an inout
signal port in ``6_final.def``. It also fails when a recovery or removal
line is missing, or when its count of timed reset pins differs from the
number of asynchronous pins that are neither in the synchronizer nor tied.
A unit with reset flops and no recovery or removal check therefore fails.

The constraints must have been applied as well. A run fails on:

- a setup or hold count of zero timed endpoints at either corner;
- any slack of 2500 ps or more, which means that nothing was constrained;
- an exception count in ``6_corners.rpt`` other than one in a unit with
  the synchronizer (its pins counted in the ``async_pins`` line) and zero
  in any other unit, or one that differs from ``6_corners.sdc``.

Both ``6_corners.sdc`` and ``6_final.sdc`` must name the design of the
``DESIGN`` line of ``6_final.def`` and define exactly one clock, on an input
port, with a period of 2500 ps. Every input except the clock and every output
must have exactly one ``-max`` and one ``-min`` delay on that clock, with
the values given above, and no other port may have a delay. The only
exception allowed is the false path to the synchronizer's ``RESETN`` pins,
with as many pins as the ``async_pins`` line counts, and a unit without
the synchronizer has none. The parser knows the lines that ``write_sdc``
gives for these constraints. Any other line that is not a comment fails
the run, because it could change timing.

Results
-------

The runs below were made with the settings above, on the present RTL, with
one detailed router at a time on the machine. Most went to the end of
global routing with the flow target ``grt`` and the variables of ``make
pnr``, and ``make pnr-resume`` of the make target column then ran the
router and the checks. The thread counts of the steps are those of the
``ORD-0030`` lines of the step logs:

- ``ksv_glue``, ``ksv_regs``, ``ksv_struct``, ``ksv_coef``,
  ``ksv_gather`` and ``ksv_out`` ran the steps to global routing at 2
  threads and the router and the later steps at 7.
- ``ksv_acc`` ran the steps to the clock tree at 2 threads, and global
  routing, the router and the later steps at 8 in ``make pnr-resume
  UNIT=ksv_acc PNR_CORES=8``.
- ``ksv_small`` ran synthesis, the floorplan and global placement at 6
  threads, the steps from the resize after placement to global routing at
  2, and the router and the later steps at 7.
- ``ksv_mont`` ran all steps at 6 threads in ``make pnr-resume
  UNIT=ksv_mont PNR_CORES=6``, with no separate run to global routing.

The clock tree and global routing steps of ``ksv_out`` ran an earlier form
of the hooks. Its ``pre_cts.tcl`` lifted the same exceptions and raised the
buffer cap but did not yet stop on an exception left over, and global
routing ran without ``repair_cap.tcl``. Its SDC from the clock tree on
(``4_cts.sdc``) holds no exception, and its repair after global routing
found no hold violation. Nothing in the result depends on the missing
parts.

Slack is in ps at the 2.5 ns clock, from ``6_corners.rpt``, and the result
is that of ``syn/pnr_check.py``.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - cells / macros
     - DRC / unrouted
     - WC setup / hold
     - BC setup / hold
     - result
     - make target
   * - ``ksv_glue``
     - 2,632 / 0
     - 0 / 0
     - +1227.99 / +21.48
     - +1375.71 / +11.00
     - pass
     - ``grt``, then ``make pnr-resume UNIT=ksv_glue PNR_CORES=7``
   * - ``ksv_regs``
     - 37,922 / 14
     - 0 / 0
     - +70.97 / +80.35
     - +1081.14 / +13.51
     - pass
     - ``grt``, then ``make pnr-resume UNIT=ksv_regs PNR_CORES=7``
   * - ``ksv_small``
     - 29,244 / 0
     - 0 / 0
     - +482.76 / +42.96
     - +1333.14 / +17.04
     - pass
     - ``grt``, then ``make pnr-resume UNIT=ksv_small PNR_CORES=7``
   * - ``ksv_mont``
     - 16,751 / 0
     - 0 / 0
     - +556.73 / +92.04
     - +1599.87 / +42.38
     - pass
     - ``make pnr-resume UNIT=ksv_mont PNR_CORES=6``
   * - ``ksv_struct``
     - 55,992 / 7
     - 0 / 0
     - +93.21 / +54.57
     - +1082.71 / +24.02
     - pass
     - ``grt``, then ``make pnr-resume UNIT=ksv_struct PNR_CORES=7``
   * - ``ksv_coef``
     - 34,957 / 4
     - 0 / 0
     - +26.03 / +74.98
     - +1085.96 / +34.76
     - pass
     - ``grt``, then ``make pnr-resume UNIT=ksv_coef PNR_CORES=7``
   * - ``ksv_gather``
     - 40,759 / 11
     - 0 / 0
     - +79.19 / +80.71
     - +1135.07 / +29.68
     - pass
     - ``grt``, then ``make pnr-resume UNIT=ksv_gather PNR_CORES=7``
   * - ``ksv_acc``
     - 49,015 / 29
     - 0 / 0
     - +88.42 / +60.11
     - +938.59 / +23.24
     - pass
     - ``grt``, then ``make pnr-resume UNIT=ksv_acc PNR_CORES=8``
   * - ``ksv_out``
     - 24,761 / 9
     - 0 / 0
     - +186.80 / +91.96
     - +1179.57 / +7.77
     - pass
     - ``grt``, then ``make pnr-resume UNIT=ksv_out PNR_CORES=7``

Recovery and removal are timed at every reset pin of a unit except the
synchronizer's and those tied to a constant, at both corners, from the
recovery and removal lines of ``6_corners.rpt``. Their slack is in ps.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - reset pins timed
     - WC recovery / removal
     - BC recovery / removal
   * - ``ksv_glue``
     - 1
     - +2396.94 / +79.60
     - +2457.28 / +31.34
   * - ``ksv_regs``
     - 3,694
     - +70.97 / +283.83
     - +1081.14 / +107.92
   * - ``ksv_small``
     - 15
     - +1746.21 / +189.58
     - +1899.87 / +71.74
   * - ``ksv_mont``
     - 8
     - +1779.52 / +116.77
     - +1906.87 / +42.38
   * - ``ksv_struct``
     - 1,099
     - +719.21 / +299.16
     - +1379.98 / +113.50
   * - ``ksv_coef``
     - 924
     - +803.16 / +203.85
     - +1443.39 / +72.28
   * - ``ksv_gather``
     - 1,955
     - +458.73 / +260.01
     - +1281.36 / +100.95
   * - ``ksv_acc``
     - 2,257
     - +163.12 / +316.31
     - +1179.77 / +116.14
   * - ``ksv_out``
     - 209
     - +1366.59 / +234.94
     - +1679.39 / +89.94

Run time is the sum of the step logs' elapsed times and peak memory the
largest step, as ``syn/pnr_check.py`` prints them, and both depend on what
else ran on the machine. Router time is the elapsed time of
``5_2_route.log``, and the router's violation count after each of its
passes comes from the same log. Hold buffers are the instances that the
hold repair named ``hold<N>`` in the final netlist (``6_final.v``). The
repair after global routing found no hold violation in any of the nine
runs. The run time of ``ksv_small`` leaves out global placement, whose log
has no time line.

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - run time / peak memory (GiB)
     - router time
     - router violations after each pass
     - hold buffers
   * - ``ksv_glue``
     - 9 min / 3.2
     - 4 min
     - 247, 19, 10, 0
     - 1,213
   * - ``ksv_regs``
     - 118 min / 13.2
     - 78 min
     - 8,196, 1,245, 830, 21, 3, 2, 2, 0
     - 6,677
   * - ``ksv_small``
     - 56 min / 9.5
     - 24 min
     - 3,270, 288, 96, 2, 2, 0
     - 2,756
   * - ``ksv_mont``
     - 57 min / 5.9
     - 34 min
     - 2,221, 237, 153, 0
     - 1,449
   * - ``ksv_struct``
     - 129 min / 16.2
     - 56 min
     - 10,460, 1,160, 635, 18, 1, 1, 0
     - 13,757
   * - ``ksv_coef``
     - 121 min / 11.4
     - 63 min
     - 9,039, 1,000, 608, 13, 2, 2, 0
     - 4,844
   * - ``ksv_gather``
     - 116 min / 13.4
     - 57 min
     - 7,899, 793, 532, 29, 2, 2, 0
     - 7,335
   * - ``ksv_acc``
     - 114 min / 16.9
     - 60 min
     - 13,818, 3,482, 2,699, 145, 11, 3, 3, 0
     - 9,910
   * - ``ksv_out``
     - 86 min / 8.4
     - 51 min
     - 4,087, 488, 264, 8, 1, 1, 0
     - 3,943

The glue holds the reset synchronizer. Of its 6 asynchronous pins the 2 of
the synchronizer's stages carry the false path, and the 3 that are tied to
a constant are not timed either, which leaves 1 timed. Its hold buffers sit
on the read mux's port registers and on the paths from input to output
ports.

The hold margin is a target of the repairs, and routing can take a path
below it. ``ksv_out`` ends at +7.77 ps of hold at ``BC`` against its 10 ps
margin, and its setup slack falls from +271.72 ps after the clock tree to
+186.80 ps after routing.

The hold buffers take the setup margin of the port paths. A hold buffer
(``BUFx2``) gives about 12 ps at ``BC`` and 25 ps at ``WC``, so a flop that
needs 150 ps of delay behind an input at ``BC`` costs about 320 ps of its
2,000 ps setup budget at ``WC``. The resizer places a hold buffer only
where the setup slack of its loads, less the setup margin of 0 ps, covers
the delay of the buffer. The repair therefore spends the setup slack of the
port paths down to about zero. It also puts the buffers of the short paths
from one input on the segments that they share with the long ones. After
global routing the worst setup path of ``ksv_coef`` runs from
``job_i[425]`` through 53 hold buffers and a chain of 13 AND gates, an
XNOR2, a NOR2 and an AO21 to the fill address FIFO, at +0.98 ps
(``5_global_route.rpt``). After routing the unit passes at +26.03 ps.

With their hold buffers three units hold more than 40,000 instances after
the clock tree (``cts__design__instance__count`` of ``4_1_cts.json``),
above the 40,000 cells at which the specification asks for a reduced
configuration, although each synthesizes below it:

.. list-table::
   :header-rows: 1

   * - unit
     - cells after synthesis
     - instances after the clock tree
   * - ``ksv_struct``
     - 39,276
     - 55,999
   * - ``ksv_acc``
     - 32,103
     - 49,016
   * - ``ksv_gather``
     - 28,727
     - 40,769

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

    make pnr UNIT=ksv_ntt_seq   # or ksv_ntt_load, ksv_ntt_store, ksv_ntt_regs

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - top module
     - cells / macros after synthesis
     - port bits
     - settings of the unit's ``.mk`` file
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

None of the four units has been laid out with the present constraints, and
none has passed ``make pnr``. Their settings are chosen as follows, partly
from runs of ``ksv_ntt_seq`` and ``ksv_ntt_load`` to global routing with
the earlier constraints:

- The sequencer passes whole jobs and plans through its ports, and has
  4,925 port bits on 3,436 um2 of cells. The pin placer puts pins two
  tracks apart on M4 and M5, about ten to the micron of die edge. At 40%
  the edge would hold about 3,900 of them, and at the 12% of
  ``syn/layout/ksv_ntt_seq.mk`` its run had 7,072 slots. The 1,926 port
  bits of ``ksv_ntt_load`` fitted the 4,068 slots of its die at 40%.
- The 20 ps hold margin of ``ksv_ntt_store`` and ``ksv_ntt_regs`` is taken
  over from ``ksv_gather`` and ``ksv_acc`` and has not been tried on these
  units. Their RAM tiles are not a reason for it, because ``ksv_regs``,
  ``ksv_coef`` and ``ksv_out`` also have tiles and pass at 10 ps.
- The descriptor queue of ``ksv_ntt_regs`` (8 x 1,578 bits) fills 35
  tiles, and its lower utilization and density are meant to leave the
  router room around them, as for the 29 tiles of ``ksv_acc``. This
  setting is untried as well.

Reduced configurations of the large units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ksv_ntt_tile``, ``ksv_ntt_scale``, ``ksv_ntt_twiddle`` and
``ksv_ntt_bfly`` are far above 40,000 cells at the shipped configuration
(104,003, 1,142,140, 1,146,324 and 2,267,161) and have no layout yet. The
configurations below are proposed to bring them under the limit. None of
them has been synthesized, and each count in this table is an estimate
scaled from the runs of ``doc/synthesis.rst`` and from the synthesis step
of the SpMV ``ksv_mont`` layout at 32 bits (14,893 cells), not a
measurement.

``ksv_ntt_mul`` holds two ``ksv_mont``. The scale and twiddle units
therefore hold two multipliers and the butterfly unit two per lane. A
``ksv_mont`` of 64 bits is estimated at about 44,000 cells, from a fit in
``ElemWidth`` and its square through the 14,893 cells at 32 bits and the
517,812 of the flat 256-bit synthesis. No unit that holds a multiplier gets
under 40,000 cells at the 64 bits of the test configuration, and the three
need 32-bit elements, the fewest that ``ksv_mont`` accepts.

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
64 bits and for the wide list only, and a 32-bit build needs 32-bit primes
with a root of order 2^16. We did not check whether the scale testbench
picks its moduli in a way that works at 32 bits. With two lanes the
butterfly unit holds four multipliers (about 60,000 cells at 32 bits), so
only the one-lane form fits. At 32 bits the queues of the scale and twiddle
units and the twiddle rings and table fall below the 4,096 bits that the
RAM wrappers build from flops, and neither unit passes the wrappers a lower
threshold. Their layouts would therefore not keep the RAM structure of the
shipped build as the SpMV layouts do. The tile at ``TileLog`` 9 keeps it.
Its test configuration (``TileLog`` 6, ``ElemWidth`` 64), which
``ksv_ntt_tile_map`` and ``ksv_ntt_tile_test_ports`` already run, holds its
12 banks of 16 x 64 bits in flops.
