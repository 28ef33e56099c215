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
database, then ``syn/pnr_check.py``. ``make pnr`` does this for the 17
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
- A module of ``ksv_coef`` or ``ksv_gather`` is laid out the same way,
  through a module wrapper (``syn/layout/<module>_pnr.sv``) that binds the
  parameters the module gets inside the unit's layout, and its ``.mk``
  file includes the unit's. The unit wrapper and the module wrappers take
  the reduced ``ksv_cfg_t`` and every parameter derived from it from one
  package, ``syn/layout/ksv_layout_pkg.sv``.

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
     - ``NumTags`` 64 (256), ``WitnessCacheLines`` 512 (2,048),
       ``ElemWidth`` 33 (256), a 128-bit read beat (512), core
       utilization 30%, placement density 0.50, hold margin 20 ps
     - 7 / 14 (7 / 118)
     - Every RAM keeps its kind. At 64 tags the two witness copies
       (64 x 66), the Montgomery context (64 x 68) and the small-path
       context (64 x 66) stay above 4,096 bits, and 33 is the smallest
       width at which the witness copies do. At 32 tags the Montgomery
       context would need 94 bits and the small-path context would go to
       flops. 512 elements (256 lines of two) keep the line RAM (256 x 29)
       and the data RAM (256 x 66) in macros and every hit, miss and merge
       path. An element takes an 8-byte slot, so slot bits above the
       element stay in the beat, and the 128-bit beat holds one line, as
       the 512-bit beat does at full size. The seven RAMs in flops are the
       queues, in both.
   * - ``ksv_gather_tags``
     - ``ksv_gather_tags_pnr``
     - the parameters of ``u_tags`` in the ``ksv_gather`` layout, with its
       settings
     - none
     - The module as it sits in the unit (64 tags, 8-bit line index,
       one slot bit).
   * - ``ksv_gather_small_dispatch``
     - ``ksv_gather_dispatch_pnr``
     - the parameters of ``u_small_dispatch`` in the ``ksv_gather`` layout,
       with its settings
     - 4 macros
     - The ``ksv_small`` path, with its woken-tag inputs tied to zero as in
       the unit.
   * - ``ksv_gather_mont_dispatch``
     - ``ksv_gather_dispatch_pnr``
     - the parameters of ``u_mont_dispatch`` in the ``ksv_gather`` layout,
       with its settings
     - 4 macros
     - The ``ksv_mont`` path, which also takes pending coefficients from
       the fill buffer.
   * - ``ksv_acc``, and its modules ``ksv_acc_loop``, ``ksv_acc_rows``
       and ``ksv_acc_lanes`` (below)
     - ``ksv_acc_pnr``, and ``ksv_acc_<module>_pnr``
     - ``NumOpenRows`` 32 (256), ``ElemWidth`` 130 (256), core
       utilization 30%, placement density 0.50 (the unit and
       ``ksv_acc_loop``)
     - 1 / 43 (1 / 60)
     - The four lanes and four loop stages stay. A lane bank (rows x width)
       must stay above 4,096 bits, so 32 rows need more than 128 bits, and
       130 is the smallest even width above. Each bank is three
       ``fakeregfile_32x46`` instead of four at 144 bits. The adder keeps
       five 32-bit pieces with the carry select between them.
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
     - ``CoefLines`` 256 (1,024), ``ElemWidth`` 72 (256)
     - 4 / 12 (4 / 4)
     - At 64 sets each data RAM (64 x 72) tiles onto three
       ``fakeram7_64x25`` instead of one ``fakeram7_256x256``. It goes to
       flops at 64 bits or less, and a data RAM above 4,096 bits needs
       more than 128 bits at 32 sets. The tag RAMs are flops in both.
       Every lookup stage, the 16 fill registers, both queues and the
       four ways stay. ``syn/layout/ksv_coef.mk`` adds the macro to the
       flow.
   * - ``ksv_coef_lookup``
     - ``ksv_coef_lookup_pnr``
     - the parameters of ``u_lookup`` in the ``ksv_coef`` layout, with its
       settings
     - 4 / 12
     - The module as it sits in the unit (64 sets of 72 bits, the count of
       the four-entry lookup FIFO), with the tag RAMs in flops and the
       data RAM tiles.
   * - ``ksv_coef_fill``
     - ``ksv_coef_fill_pnr``
     - the parameters of ``u_fill`` in the ``ksv_coef`` layout, with its
       settings
     - none
     - The 16 fill registers at 72 bits with their read queue, on the
       512-bit beat of port 0.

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
``make pnr`` (see Results).

``ksv_coef`` stays above 40,000 cells at every size that we synthesized
with its data RAMs in macros. We measured the layout flow's synthesis step alone
(``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/layout/config.mk
UNIT=ksv_coef BUILD=full synth``, cells and macros from ``synth_stat.txt``)
at these sizes:

.. list-table::
   :header-rows: 1

   * - ``CoefLines``
     - ``ElemWidth``
     - cells / macros
   * - 128
     - 256 (before the width followed ``ElemWidth``)
     - 72,745 / 24
   * - 128
     - 144
     - 54,724 / 16
   * - 256
     - 80
     - 52,255 / 12
   * - 256
     - 72 (the layout configuration)
     - 51,119 / 12
   * - 512
     - 64
     - 68,996 / 4

The first row is of the RTL before the element width followed
``ElemWidth``, and the rows at 144, 80 and 64 bits were run through a copy
of the wrapper with the two fields as parameters. Each bit of ``ElemWidth``
costs about 160 cells at 32 sets (the 16 fill registers, their two
selects, the lookup FIFO and the slices). The data RAM stays in macros only
above 4,096 bits, so a narrower element needs more sets, and the tag,
valid and pseudo-LRU bits of every set are flops. Going from 32 to 64 sets
still gains, because the element can shrink from at least 129 bits to 72,
but 128 sets at 64 bits cost more than they save. The layout configuration
is the smallest of these sizes, so the unit would have to be laid out by
module. The hierarchical synthesis step (the same command with
``KSV_HIERARCHICAL=1``) gives 55,326 cells in all, in these modules:

.. list-table::
   :header-rows: 1

   * - module
     - cells
   * - ``ksv_coef_lookup`` (with the tag RAMs in flops)
     - 21,347
   * - ``ksv_coef_fill``, without its read queue
     - 20,104
   * - the read queue of ``ksv_coef_fill`` (``ksv_fifo``, 16 x 92 bits)
     - 7,802
   * - ``ksv_coef`` (input slice, lookup FIFO, output slice, errors)
     - 6,057
   * - four data RAM wrappers (three macros each)
     - 16

Each module is below 40,000 cells, and ``ksv_coef_fill`` with its queue
comes to 27,906. The read queue keeps the
constant bits of its 92-bit entries (the ID base, ``ARLEN``, ``ARSIZE``,
``ARBURST``, ``ARCACHE`` and ``ARPROT``) behind the module boundary, which
the flat run removes, so the hierarchical total is higher.

The ``ksv_acc`` configuration stays above 40,000 cells. The synthesis step
of the layout flow (the flow target ``synth`` of ``make pnr UNIT=ksv_acc``,
run alone) gives 43,777 cells, of which 43 are macros (40
``fakeregfile_32x46`` and 3 ``fakeregfile_64x64``). Yosys alone with the
flow's speed script had estimated 43,858. We therefore also lay its three
largest modules out one at a time, from the same configuration, config and
SDC:

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - top module
     - contents
     - cells / macros
     - port bits
   * - ``ksv_acc_loop``
     - ``ksv_acc_loop_pnr``
     - the lane banks, operand selects, write data and ``ksv_modadd``
     - 16,362 / 36
     - 702
   * - ``ksv_acc_rows``
     - ``ksv_acc_rows_pnr``
     - the open-row ring, with 96 pending counters of 12 bits
     - 10,236 / 0
     - 331
   * - ``ksv_acc_lanes``
     - ``ksv_acc_lanes_pnr``
     - the lane table and merge selection
     - 7,763 / 0
     - 123

Each figure is from the synthesis step of the layout flow for that run
alone (``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/layout/config.mk
UNIT=<run> BUILD=full synth``), read from ``synth_stat.txt``, whose cell
count includes the macros. The three modules sum to 34,361 cells, so the
rest of the unit is about 9,400 of the 43,777.

A module wrapper binds the parameters that ``ksv_acc`` gives the module
inside ``ksv_acc_pnr``. Both take them from
``syn/layout/ksv_acc_layout_pkg.sv``, which holds the reduced ``ksv_cfg_t``
and the module parameters derived from it, and each run's ``.mk`` file adds
that package (``syn/layout/ksv_acc_<module>.mk``).

The rest of the unit (the intakes, the intake arbiter, the product slice,
the kill filter, the output buffer and the logic of ``ksv_acc`` itself) has
no run of its own, so ``make pnr`` still runs the whole unit as well. We
tried the unit wrapper with ``SYNTH_BLACKBOXES`` naming the three modules,
which the slang frontend accepts because their parameters are integers
(the intakes, the slice and the buffer take a type parameter and cannot be
black boxes). Yosys then maps the rest to 11,699 cells, counting 7 macros
(4 ``fakeregfile_32x46`` and 3 ``fakeregfile_64x64``) and the three black
boxes. That is more than the 9,400 left by the module runs, which we have
not examined. The synthesis step then fails when OpenSTA reads the
netlist (STA-0171, a syntax error at the parameter list of the black-box
instance of ``ksv_acc_lanes``). A floorplan of it would also need a LEF
and a Liberty view of each black box, which the flow does not generate, and
we did not try one. The logic of ``ksv_acc`` itself is in no submodule, so one run per remaining submodule would not
cover it either.

The loop run keeps the 30% utilization, 0.50 density and 20 ps hold margin
of the unit, because the 36 bank macros are in it. The rows and lanes runs
have no macros and use the 40% and 0.60 of ``syn/config.mk``.

We ran the floorplan target of the same command on every run, then
``syn/layout/pins.tcl`` on its ``2_floorplan.odb`` (the flow target
``run RUN_SCRIPT=syn/layout/pins.tcl``). The flow's own pin placer runs
only after global placement, and this script runs ``place_pins`` with the
flow's layers on the floorplan, so that a die edge too short for the ports
shows before a layout run. The results:

- ``ksv_acc_loop``: the macro placer placed the 36 macros in 135 s on a
  136.6 um die, and the pin placer assigned 702 pins to 5,632 slots.
- ``ksv_acc_rows``: no macros, 61.1 um die, 331 pins in 2,480 slots (27 of
  the inputs have no sink in the module).
- ``ksv_acc_lanes``: no macros, 51.6 um die, 123 pins in 2,088 slots.

None of the port counts needs a lower utilization for the pin placer, as
the glue does. ``ksv_acc_rows`` and ``ksv_acc_lanes`` have since passed
layout (see Results). A path between modules of ``ksv_acc`` is timed in these runs
only as far as the module ports, with the 500 ps of input or output delay
of the SDC, so only the whole-unit run times it end to end. The whole unit
has not been laid out at this configuration either.

Module runs
-----------

``ksv_coef`` and ``ksv_gather`` stay above 40,000 cells at their smallest
layout configurations, so their largest modules are laid out one at a time
as well, from the same config and SDC and with the settings of their unit's
``.mk`` file. A module wrapper binds exactly the parameters that the module
gets inside the unit's layout. Its ports are those of the module, so every
signal that crosses the module boundary inside the unit is a port of the
run and gets the SDC's 500 ps of input or output delay.

.. list-table::
   :header-rows: 1

   * - run
     - unit
     - module
   * - ``ksv_coef``
     - ``ksv_coef``
     - whole unit
   * - ``ksv_coef_lookup``
     - ``ksv_coef``
     - ``ksv_coef_lookup`` (``u_lookup``)
   * - ``ksv_coef_fill``
     - ``ksv_coef``
     - ``ksv_coef_fill`` with its read queue (``u_fill``)
   * - ``ksv_gather``
     - ``ksv_gather``
     - whole unit
   * - ``ksv_gather_tags``
     - ``ksv_gather``
     - ``ksv_gather_tags`` (``u_tags``)
   * - ``ksv_gather_small_dispatch``
     - ``ksv_gather``
     - ``ksv_gather_dispatch`` of the ``ksv_small`` path
       (``u_small_dispatch``)
   * - ``ksv_gather_mont_dispatch``
     - ``ksv_gather``
     - ``ksv_gather_dispatch`` of the ``ksv_mont`` path (``u_mont_dispatch``)

The module runs cover the largest modules only, so the whole-unit runs of
``ksv_coef`` and ``ksv_gather`` stay in ``make pnr``. The logic of each unit
outside its modules (input slice, lookup FIFO, output slice and error
report of ``ksv_coef``, the input slice and glue of ``ksv_gather``) is in
no module run. In ``ksv_gather`` the lookup, fill buffer, issue and return
modules (about 10,000 cells together) have no run of their own either. We
tried to lay out the rest of ``ksv_coef`` with its two large modules as
black boxes, by the ``ksv_coef`` run with
``SYNTH_BLACKBOXES="ksv_coef_lookup ksv_coef_fill"``. Yosys gives 5,999
cells and the two black-box instances, but the flow then stops on reading
its own netlist (``STA-0171``, a syntax error at the parameter list of the
``ksv_coef_fill`` instance), so the run does not reach the floorplan. Even
past that, the instances would have no LEF or Liberty view. A hierarchical
run of the flow (``BLOCKS``) takes those views from finished module
layouts, and none has been laid out. The slang frontend also cannot
black-box ``ksv_gather_dispatch``, whose entry type is a type parameter.

Both dispatchers are one module with different parameters, so one wrapper
(``ksv_gather_dispatch_pnr``, with ``Mont`` choosing the path) serves both
runs, and their ``.mk`` files set the wrapper and ``Mont``. The reduced
``ksv_cfg_t`` of each unit, and every module parameter that the unit
derives from it, is a function or constant of
``syn/layout/ksv_layout_pkg.sv``, which both the unit wrapper and the module
wrappers call. The entry type that ``ksv_gather`` gives its dispatchers is
a local struct of the unit, so the package holds a copy of it
(``gather_entry_t``) at the reduced width.

We measured each module run with the synthesis step of the layout flow run
alone (``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/layout/config.mk
UNIT=<run> BUILD=full synth``, cells, macros and port bits from
``synth_stat.txt``), and then ran its floorplan step (the same command with
``floorplan``), which includes the macro placer. In this version of the flow
the pin placer runs in the placement step, after a global placement, so we
ran it alone on the floorplan database with ``syn/layout/pins.tcl`` (the
same command with ``run RUN_SCRIPT=$PWD/syn/layout/pins.tcl
RUN_LOG_NAME_STEM=2_pins``), which writes nothing back. Of these runs
``ksv_gather_small_dispatch`` has since passed layout, ``ksv_gather_tags``
and ``ksv_gather_mont_dispatch`` reached global routing, and the two
``ksv_coef`` runs have not been placed (see Results).

.. list-table::
   :header-rows: 1

   * - run
     - cells / macros
     - port bits
     - die (um2)
     - pins / slots
     - floorplan
   * - ``ksv_coef_lookup``
     - 21,621 / 12 (``fakeram7_64x25``)
     - 579
     - 10,807
     - 579 / 4,268
     - passed, macro placer 682 s
   * - ``ksv_coef_fill``
     - 25,414 / 0
     - 1,276
     - 8,841
     - 1,276 / 3,856
     - passed
   * - ``ksv_gather_tags``
     - 12,506 / 0
     - 672
     - 5,934
     - 672 / 3,148
     - passed
   * - ``ksv_gather_small_dispatch``
     - 11,082 / 4 (``fakeregfile_64x64``)
     - 1,698
     - 8,417
     - 1,698 / 3,760
     - passed, macro placer 49 s
   * - ``ksv_gather_mont_dispatch``
     - 12,477 / 4 (``fakeregfile_64x64``)
     - 1,700
     - 8,776
     - 1,700 / 3,840
     - passed, macro placer 63 s

The die areas are from ``2_1_floorplan.json``, at 40% core utilization for
the ``ksv_coef`` modules and 30% for the ``ksv_gather`` modules, from their
units' settings. Every run has at least 2.2 pin slots per port, so none
needed a lower utilization for the pin placer. Of the 1,698 ports of the
``ksv_small`` dispatcher, 792 have no sink, because that path does not read
every input of the module (the woken tags and the fill buffer, for
example).

The dispatcher runs count a little more than the hierarchical synthesis
of ``ksv_gather`` gave for them (11,082 against 10,885 and 12,477 against
12,223), and so does ``ksv_coef_lookup`` against that of ``ksv_coef``
(21,621 against 21,347). We expect that inputs which the unit ties or
leaves unread are kept as ports here, and have not checked it.
``ksv_coef_fill`` counts 25,414 against 27,906 for the module and its
queue, because the run is flat, so the constant bits of the queue entries
are removed as in the flat unit run. ``ksv_gather_tags`` and
``ksv_gather_fill`` have changed since the hierarchical synthesis of
``ksv_gather`` (their free-tag and woken-tag picks now use
``ksv_pick_first``), so its 12,274 for ``ksv_gather_tags`` cannot be
compared with the 12,506 here.

The unit wrappers now take their configuration from the package. The
synthesis step of the whole ``ksv_gather`` layout gives the same
``synth_stat.txt`` before and after that change, 47,754 cells with 6
``fakeregfile_128x64`` and 8 ``fakeregfile_64x64``. That is 439 cells more
than the 47,315 given for ``ksv_gather`` below, which was measured before
the change to ``ksv_pick_first``. The whole ``ksv_coef`` layout gives
51,119 cells with 12 ``fakeram7_64x25`` after the change, as before it.

Simulated configurations
------------------------

A configuration that is laid out must also be one that works, so each
layout configuration has unit tests in ``make test``. The ``ksv_out``,
``ksv_regs``, ``ksv_struct`` and ``ksv_coef`` testbenches are built with ``TB_LAYOUT``, and the
``ksv_gather`` testbench with ``GATHER_LAYOUT``, and then place the
layout wrapper itself, and at the start they check that the wrapper binds
the configuration the testbench expects. The ``ksv_coef`` and ``ksv_gather``
unit wrappers also check at time 0 that every parameter their module runs
bind (the functions and constants of ``ksv_layout_pkg``) equals the one the
unit passes to that module instance, and that the package's entry type has
the width of the one ``ksv_gather`` gives its dispatchers. The check runs in
every ``coef_layout_`` and ``gather_layout_`` test and stops the test with
``$fatal`` on a difference. With a copy of the package whose lookup count
or dispatch interval was changed, ``coef_layout_smoke`` and
``gather_layout_random`` stopped at time 0, as they should. The module runs
therefore need no tests of their own. The modules are simulated only
inside their units, and a module wrapper's port connections are not
simulated. ``ksv_mont`` and ``ksv_small`` are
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
       ``_flush``, ``_flush_edge``, ``_abort``, ``_irq``, ``_kill``,
       ``_perf``, ``_random_queue``, ``_reset``
     - the cases of the full build, with jobs and context writes on
       contexts 0 and 1. The sweep expects ``CAPS.NUM_CONTEXTS`` to read 2
       and the registers of contexts 2 and 3 to answer as holes
   * - ``ksv_gather``
     - ``NumTags`` 64, ``WitnessCacheLines`` 512, ``ElemWidth`` 33,
       128-bit beat, full build
     - ``gather_layout_random``, ``_errors``, ``_duplicate``,
       ``_merge_half``, ``_window``, ``_fill_random``, ``_fill_errors``,
       ``_fill_cache``
     - the cases of the full build against a memory model of 8-byte element
       slots, with noise in the slot bits above 33, in the beat bits above
       128 and in the coefficient and fill value bits above 33
   * - ``ksv_gather``
     - the same fields on the 512-bit beat, with and without the cache,
       not laid out
     - ``gather_wide_random``, ``_errors``, ``_merge_half``,
       ``_fill_random``, ``_fill_cache``, ``gather_wide_lite_random``,
       ``_errors``, ``_fill_random``
     - eight slots per beat, so the line and element selects that the
       layout's one-line beat does not have

   * - ``ksv_coef``
     - ``CoefLines`` 256, ``ElemWidth`` 72, full build
     - ``coef_layout_smoke``, ``_random_mix``, ``_set_thrash``,
       ``_replacement``, ``_second_job``, ``_table_range``,
       ``_fill_errors``, ``_fill_race``, ``_bypass_sweep``,
       ``_dr13_slverr``, ``_kill_drain``, ``_full_stall``,
       ``_reset_traffic``
     - the functional cases of the full build at 64 sets, with 16-byte
       fills whose slot bits above 72 hold other image bits that must not
       reach the entry or the fill result

The ``acc_layout`` build of its own testbench simulates the ``ksv_acc``
layout configuration (``NumOpenRows`` 32, ``ElemWidth`` 130), and the three
module runs are those modules inside it. The build defines ``TB_LAYOUT``,
and at time 0 the testbench fails unless its configuration equals the one
``ksv_acc_pnr`` binds and the parameters of ``u_loop``, ``u_rows`` and
``u_lanes`` equal the ones their wrappers bind (both from
``ksv_acc_layout_pkg``). A copy of the tree with 13 pending bits in the
package failed ``acc_layout_random_64`` at this check. The earlier ``ksv_coef`` layout size is still run by
``ksv_coef_lines128`` (``CoefLines`` 128), and ``ksv_coef_w64`` runs
``ElemWidth`` 64 with eight elements to a beat.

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
   * - ``ksv_out``
     - 20,920 / 9
     - 0 / 0
     - +414.82 / +87.57
     - +1382.34 / +7.85
     - 136 min / 6.3 GB
     - pass
   * - ``ksv_struct``
     - 42,501 / 7
     - 0 / 0
     - +759.49 / +55.57
     - +1355.25 / +19.33
     - 153 min / 14.6 GB
     - pass
   * - ``ksv_gather_small_dispatch`` (module)
     - 13,226 / 4
     - 0 / 0
     - +572.66 / +81.01
     - +1548.82 / +21.87
     - 34 min / 6.8 GB
     - pass
   * - ``ksv_acc_lanes`` (module)
     - 9,038 / 0
     - 0 / 0
     - +240.64 / +103.21
     - +931.50 / +46.58
     - 89 min / 5.5 GB
     - pass
   * - ``ksv_acc_rows`` (module)
     - 12,300 / 0
     - 0 / 0
     - +899.68 / +103.12
     - +1231.63 / +46.84
     - 63 min / 5.0 GB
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

The ``ksv_out`` row ran with ``PNR_CORES=2`` next to two whole-block
syntheses and the CI run, on the tree with the present ``ksv_out`` RTL and
layout wrapper (``OutDepth`` 64, ``ElemWidth`` 32). Its die is 108.5 um on a
side at 40%. Detailed routing took 80 minutes at up to 6.4 GB, in five
passes (3,514 violations after the first, then 341, 177, 2 and none).

The module runs and the ``ksv_struct`` run were made on a copy of the tree
with the flow steps of ``make pnr UNIT=<run>`` called one after the other:
the flow to global routing (the flow target ``grt``), then the rest of the
flow, then ``make pnr-corners pnr-check UNIT=<run>``. Several runs went
through the steps before detailed routing side by side, and a lock let one
detailed router run at a time, with ``NUM_CORES`` 6 for the router and 2
for the other steps. The machine was shared with the two whole-block
syntheses and several simulations. The first detailed routing of
``ksv_acc_lanes`` ran on two threads and was stopped after ten minutes and
started again from its global route on six. Its router took 64 minutes
at 5.7 GB in seven passes (4,026 violations after the first, then 1,106,
917, 49, 1, 1 and none), on a loaded machine. That of ``ksv_acc_rows``
took 12 minutes at 5.2 GB in four passes (2,470, 168, 41, none). The
first detailed routing of ``ksv_gather_small_dispatch`` was stopped after
eleven minutes to let ``ksv_struct`` route first, and started again from
its global route. Its router then took 20 minutes at 7.2 GB in six passes
(2,416, 254, 88, 3, 3, none), so its run time above leaves out the stopped
attempt.

``ksv_struct`` took 153 minutes in all, of which the macro placer took 6,
global placement 15, the clock tree 13, global routing 41 and detailed
routing 60. The router peaked at 15.3 GB (14.6 GiB) on six threads, and
cleared 8,618 violations after its first pass in six more (710, 339, 2, 1,
1 and none). Its die is at 40% utilization with the 7
``fakeregfile_128x64`` macros placed by the macro placer. The hold repair after the clock tree started from -26.3 ps
at macro write data pins and ended with +55.57 ps at WC and +19.33 ps at BC
after routing. The router's memory is about 0.36 MB per instance here,
against 0.3 for ``ksv_out``.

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
   * - ``ksv_out``, earlier configuration
     - 42,183 / 27
     - global routing (``5_1_grt``)
     - +508.43 / +10.07
     - stopped in detailed routing, 8,406 violations after the first pass
   * - ``ksv_gather``
     - 71,050 / 49
     - clock tree (``4_1_cts``)
     - +568.19 / +20.03
     - stopped in global routing, at the earlier configuration (16 tags
       at full element width)
   * - ``ksv_acc``
     - 56,439 / 43
     - global routing (``5_1_grt``)
     - +154.73 / -41.19
     - stopped before detailed routing, at the present configuration,
       with hold failing at BC (below)
   * - ``ksv_struct``, ``StructBursts`` 8 only
     - 70,234 / 26
     - floorplan (``2_1_floorplan``)
     - +1042.91 / -1.98
     - stopped in global placement
   * - ``ksv_coef``, earlier size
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
``ksv_gather`` and ``ksv_struct`` (in its earlier configuration) need 18 to
22 GB each, so each needs the
machine to itself, and ``ksv_coef`` about 27 GB, more than the machine has. ``make pnr-resume UNIT=<unit>`` continues a stopped run
from its last finished step.

The ``ksv_coef`` row is of the earlier layout configuration (``CoefLines``
128 at ``ElemWidth`` 256). The present one (51,119 cells after synthesis)
has not been laid out. At the same 0.3 MB per instance its router would
need about 16 GB, which is an estimate and not a measurement.

The ``ksv_out`` run repaired hold to the 10 ps margin of
``syn/layout/ksv_out.mk``. Without it, global routing ended at -0.44 ps at 15
endpoints, and the run was taken back to the clock tree with the margin.
``ksv_gather`` and ``ksv_acc`` use a 20 ps margin, and both held it after the
clock tree. The ``ksv_acc`` row above is of the present configuration,
run to global routing with the hooks of ``syn/layout/ksv_acc.mk``. It
stopped first in the clock tree (DPL-0036, two clock buffers in the halo
gaps between the packed bank tiles) and then in global routing (5 gcells
of overflow at a layer adjustment of 0.25). With the hooks, global routing
ends with no overflow at +154.73 / +64.02 ps (WC setup / hold) and
+1007.86 / -41.19 ps (BC), with 56,439 instances. The BC hold failure is
on bank write data and the flow's repair stopped at -38.4 ps
(``doc/ksv_acc.rst``). The earlier configuration had +39.28 ps setup after
the clock tree, on a path through a 64-bit adder piece that is now 32 bits
wide.

An earlier ``ksv_gather`` run without the hold margin took 1 h 36 min to
the end of global routing, 49 minutes of it in global routing, and peaked
at 2.2 GB there. The kernel stopped its detailed router at 13.7 GB when
memory ran out, at 10% of the first pass. Its hold repair had reached
+0.18 ps before global routing, and the reroute of its 295 buffers took
hold back to -8.85 ps at 8 endpoints, which led to the 20 ps margin.

The ``ksv_out`` row above is the earlier layout configuration (``OutDepth``
16, ``ElemWidth`` 32), whose stream buffers and checker input RAM kept
256-bit elements. Its synthesis step gave 38,814 cells with 27
``fakeregfile_32x46`` macros. Its logs do not show congestion from the
configuration:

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

The ``ksv_gather`` layout configuration stays above 40,000 cells. Its
synthesis step (the flow target ``synth`` of ``make pnr UNIT=ksv_gather``,
run alone) gives 47,315 cells with 6 ``fakeregfile_128x64`` and 8
``fakeregfile_64x64`` macros, against 76,534 cells and 49 macros for the
earlier configuration of 16 tags at full element width on the same step.
Other sizes do no better. At 64 tags ``ElemWidth`` 34 gives 47,237 cells
(the 78 fewer are within the spread of the mapping) and 48 gives 50,586.
32 tags at ``ElemWidth`` 96, just above the 94 bits that the Montgomery
context needs there to stay in macros, gives 56,303 cells, because the
small-path context (32 x 66) goes to flops. The per-tag state, the 64-deep
ready and merge queues and the 16-entry fill buffer remain, and no field
makes them smaller. The same step with the
hierarchy kept (``KSV_HIERARCHICAL=1``) gives 49,985 cells, of which
``ksv_gather_tags`` has 12,274, the ``ksv_mont`` dispatcher 12,223, the
``ksv_small`` dispatcher 10,885, ``ksv_gather_lookup`` 6,248 with its two
RAMs, the logic of ``ksv_gather`` itself 4,345 and ``ksv_gather_fill``
3,756. Each is below 40,000 cells. The three largest have module runs of
their own (see Module runs). The present configuration has not been laid
out, whole or by module, and its timing after placement has not been
measured.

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
