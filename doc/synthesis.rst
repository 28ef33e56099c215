Synthesis
=========

We synthesize with the stock OpenROAD flow on the ASAP7 PDK. One flow
configuration (``syn/config.mk``) and one SDC (``syn/constraints.sdc``) serve
every run. The make variable ``UNIT`` names the run and ``BUILD`` the
configuration (``full`` or ``lite``, default ``full``), and the flow works in
``build/syn/<unit>_<build>/``.

.. code-block:: text

    make synth BUILD=full                 # the whole block (ksv_top_syn)
    make synth UNIT=ksv_coef BUILD=lite   # one unit
    make synth-units BUILD=full           # every unit and the glue, then the table

A run takes the flow's ``synth`` step (yosys and the netlist database) and
stops there. ``syn/timing.tcl`` then reports the worst setup and hold paths
and the five worst setup endpoints with OpenSTA, in place of the flow's
longer ``synth-report``, and ``syn/synth_summary.py`` writes the figures to
``build/syn/<unit>_<build>/summary.txt``, with the wall time and peak memory
of the synthesis and of the timing step. ``make synth-timing UNIT=<unit>``
repeats the timing step and the summary on a finished synthesis.

``make synth`` without ``UNIT`` synthesizes ``ksv_top_syn`` and prints its
row (build, worst setup slack, cells, area, macros). ``make synth-units``
runs the nine unit runs below one after the other and prints one table.
Both fail on negative setup slack, on a missing report, section or summary,
and on a line they cannot parse. ``SYN_CORES`` sets the flow's thread count
(default 2).

Runs
----

.. list-table::
   :header-rows: 1

   * - ``UNIT``
     - top module
     - contents
   * - ``ksv_regs``, ``ksv_struct``, ``ksv_coef``, ``ksv_gather``,
       ``ksv_small``, ``ksv_mont``, ``ksv_acc``, ``ksv_out``
     - ``<unit>_syn``
     - the unit through its wrapper in ``syn/wrappers/``
   * - ``ksv_glue``
     - ``ksv_glue_syn``
     - the logic of ``ksv_top`` outside the units, that is the reset
       synchronizer and the port 0 read multiplexer, wired as in ``ksv_top``
   * - ``ksv_top_syn``
     - ``ksv_top_syn``
     - the whole block, with its hierarchy kept (see below)
   * - any other module
     - the module
     - the module at its default parameters (for example ``ksv_modadd``)

The units take a ``ksv_cfg_t`` parameter, which ``VERILOG_TOP_PARAMS``
cannot set. Each wrapper therefore has one bit parameter ``Lite``, set from
``BUILD``, and passes ``KsvFullCfg`` or ``KsvLiteCfg`` of ``rtl/ksv_pkg.sv``
to the unit, with the bus types of ``ksv_top``. The multiplier wrappers use
``ksv_mul_meta_t`` as ``meta_t``, and ``ksv_mont_syn`` ties ``addend_i`` low
as ``ksv_top`` does. Every run reads the ``.sv`` lines of the build's file
list (``rtl/ksv_<build>.f``) and its wrapper, and the frontend elaborates
only the tree under the top module.

We meant to synthesize the glue as ``ksv_top_syn`` with the units as black
boxes (``SYNTH_BLACKBOXES``), but the slang frontend refuses to blackbox a
module with a type parameter, and every unit but ``ksv_acc`` has one. The
top holds no logic of its own besides ``ksv_rst_sync`` and
``ksv_axi_rd_mux``, so ``ksv_glue_syn`` instantiates exactly those two.

Whole block
-----------

``make synth`` synthesizes the whole block as ``ksv_top_syn`` with the same
configuration and SDC as the unit runs. Every path between units is then
timed as one path, and only the block's own ports carry the 500 ps of input
and output delay. The unit runs remain for quicker turns on one unit, and
there every unit port has that delay, so a path that leaves one unit and
enters another without a register on either side is timed only against the
two budgets. The reset release from ``ksv_rst_sync`` to the units is timed
as one path in no run. The whole-block run keeps the reset exceptions,
because it stops before placement, and every layout is of one unit, whose
``rst_ni`` is a port.

Hierarchy
~~~~~~~~~

The runs that hold ``ksv_mont`` (``ksv_mont``, ``ksv_out`` and
``ksv_top_syn``) keep their hierarchy (``SYNTH_HIERARCHICAL``), and the other
runs are flat. A flat ``ksv_mont`` of about 518,000 cells did not leave
yosys's ABC mapping in over an hour, and neither did the full-build
``ksv_out``, which holds a second ``ksv_mont`` for the checker. With the
hierarchy kept, the flow keeps every module that it estimates above 1,000
NAND2 equivalents (the platform's ``SYNTH_MINIMUM_KEEP_SIZE``), flattens the
rest into its parent, and ABC maps each kept module on its own.

The slang frontend writes one module per instance by default, so the 16
``ksv_mont_iter`` stages of a multiplier would still be mapped 16 times. We
therefore pass it ``--disable-instance-caching=false``, which lets every
instance with the same parameters share one module, and each run maps
``ksv_mont_iter`` once. Instance caching is marked experimental in the
frontend. In the netlists we read, every instance of the shared module is
connected to its own stage and the module keeps all its inputs in use (the
first stage's constant carry input was not folded into it). In a one-off
check outside the make targets, we simulated the shared module of the
``ksv_mont`` run with Icarus against the RTL of ``ksv_mont_iter`` on random
operands for 398 cycles, comparing every output in every cycle, and found no
mismatch. The same bench with the netlist's carry input tied low mismatched
in every cycle. A gate-level simulation of the block remains the check of
the whole netlist, and both whole-block netlists pass the reset test and the
top-level case of ``make gl`` (``doc/verification.rst``).

The netlist database that the timing step reads is flat, because the flow's
``OPENROAD_HIERARCHICAL`` is off, so timing crosses module boundaries as in
a flat run. Logic is not optimized across a kept boundary, which costs cells
(``ksv_mont`` has 563,903 hierarchical against 517,812 flat). The summary
takes the cell count, area and macro count from the design hierarchy section
of the yosys statistics, which counts every instance of a shared module, and
fails unless the cell and macro counts equal those of the flat database.

The layout runs (``syn/layout/config.mk``) stay flat, and
``KSV_HIERARCHICAL=0`` or ``1`` overrides the choice for any run.

Mapping script
~~~~~~~~~~~~~~

The flow maps with one of two ABC scripts. The speed script runs five rounds
of SOP balancing, resynthesis and mapping, and the area script one round of
structural choices and mapping. ``ksv_acc`` and ``ksv_top_syn`` use the area
script (``ABC_AREA``), every other run the speed script.

With 256 open rows the speed script did not finish ``ksv_acc``. A flat run of
the unit was still in ABC after more than two hours, and a run with the
hierarchy kept spent over 80 minutes on ``ksv_acc_lanes`` alone. That module
holds the lane state of 768 rows and matrices, about 115,000 gates after
``synth -flatten -noabc``, and nearly half of them are the 2:1 multiplexers
of its random reads and per-slot updates. The area script mapped the flat
unit in 75 minutes on a loaded machine (36 CPU minutes), to 259,233 cells and
108 macros with +890.7 ps of setup slack, the worst path from the
``kill_row_i`` input port to a lane bank (``make synth UNIT=ksv_acc
BUILD=full``, on the RTL before the lane table was updated through decoded
slots). On the present RTL the same target took 39 minutes, with ABC at
about one core, and gave 219,624 cells and +931.9 ps.

A speed-mapped 256-row ``ksv_acc`` of the present RTL has no figure. Its
run (``make synth UNIT=ksv_acc BUILD=full`` with the speed script, made
before the area script was chosen) was still in ABC mapping after 90
minutes, and it was lost when the machine's disk filled.

The area script does not balance long chains. A lite whole-block run with it,
on the RTL before the change below, met timing everywhere except in
``ksv_gather``, where 708 endpoints failed, by up to -471 ps. All of them
were behind the 256-wide priority picks of ``ksv_gather_tags`` (the next free
tag) and ``ksv_gather_fill`` (the next woken tag), which were written as
loops over the tags and map to a chain 256 deep unless the script balances
them. Both now use ``ksv_pick_first``, a prefix OR in log2 steps with a
one-hot result, and the woken-tag pick clears its tag from the one-hot
rather than from a decoded index.

Run time and memory
~~~~~~~~~~~~~~~~~~~

The figures below are wall times on the shared machine, where the runs got
about half a core each, and peak resident memory. Synthesis covers the
frontend, yosys and the netlist database, and its peak is that of the
database step. They are read from the run's ``summary.txt``.

.. list-table::
   :header-rows: 1

   * - make target
     - cells
     - synthesis
     - synthesis peak
     - timing step
     - timing peak
   * - ``make synth UNIT=ksv_mont BUILD=lite``
     - 563,903
     - 8 min 8 s
     - 1.4 GB
     - 3 min 11 s
     - 2.6 GB
   * - ``make synth UNIT=ksv_out BUILD=full SYNTH_HIERARCHICAL=1``,
       before instance caching
     - 576,748
     - 105 min 1 s
     - 1.7 GB
     - 2 min 18 s
     - 2.7 GB
   * - ``make synth UNIT=ksv_regs BUILD=full``
     - 29,366
     - 1 min 52 s
     - 0.4 GB
     - 22 s
     - 0.4 GB
   * - ``make synth UNIT=ksv_regs BUILD=lite``
     - 25,990
     - 2 min 9 s
     - 0.3 GB
     - 19 s
     - 0.4 GB
   * - ``make synth UNIT=ksv_struct BUILD=full``
     - 71,892
     - 4 min 26 s
     - 0.5 GB
     - 43 s
     - 0.6 GB
   * - ``make synth UNIT=ksv_coef BUILD=full``
     - 141,882
     - 34 min 17 s
     - 0.6 GB
     - 1 min 18 s
     - 0.9 GB
   * - ``make synth UNIT=ksv_gather BUILD=lite``
     - 101,951
     - 12 min 21 s
     - 0.5 GB
     - 59 s
     - 0.8 GB
   * - ``make synth UNIT=ksv_gather BUILD=full``
     - 224,888
     - 25 min 9 s
     - 0.9 GB
     - 2 min 8 s
     - 1.3 GB
   * - ``make synth UNIT=ksv_acc BUILD=full``
     - 219,624
     - 38 min 38 s
     - 2.2 GB
     - 48 s
     - 1.3 GB
   * - ``make synth UNIT=ksv_out BUILD=lite``
     - 9,127
     - 17 s
     - 0.3 GB
     - 15 s
     - 0.3 GB
   * - ``make synth UNIT=ksv_out BUILD=full``
     - 559,288
     - 9 min 15 s
     - 1.5 GB
     - 2 min 54 s
     - 2.7 GB
   * - ``make synth BUILD=lite``
     - 1,538,090
     - 85 min 41 s
     - 3.8 GB
     - 3 min 51 s
     - 6.9 GB
   * - ``make synth BUILD=full``
     - 2,351,900
     - 91 min 15 s
     - 5.6 GB
     - 5 min 34 s
     - 10.3 GB

The unit rows from ``ksv_regs`` to the full ``ksv_out`` are the runs of
the present RTL in the Results table, made one at a time with a layout
router and other jobs on the machine. The ``ksv_out`` run before instance
caching, on the earlier RTL, mapped each of the 16 stages of its multiplier
on its own, four to six minutes each, and reached +755.4 ps. The two
whole-block rows are of the released RTL. Both runs ran side by side with
the area script, on a machine shared with two layout runs and several
simulations, and each gave the same cells, macros and slack as an earlier
run of the same RTL. The whole block fits the machine in both builds, so
we do not synthesize it unit by unit for the figures. ``make synth
BUILD=<build>`` runs the same synthesis as ``make synth UNIT=ksv_top_syn
BUILD=<build>`` and then prints its row.

RAM macros
----------

Every RAM sits behind ``ksv_ram_1r1w`` (one read and one write port) or
``ksv_ram_1rw`` (one port). Both keep one contract, whatever they are built
from, and every unit relies on it:

- The read is registered. Read data appears the cycle after the read and
  holds until the next read, across idle cycles and, in ``ksv_ram_1rw``,
  across writes.
- ``ksv_ram_1r1w`` takes a read and a write in every cycle at any two
  addresses. A read of the address written in the same cycle returns the old
  contents.
- ``ksv_ram_1rw`` takes one read or one write per cycle.
- The contents are undefined until written, and there is no reset.

An array of 4,096 bits or less (depth times width) is built from flops, as
the flow's ``SYNTH_MEMORY_MAX_BITS`` allows. A larger one is tiled in width
and depth onto one kind of platform macro. ``ksv_ram_1r1w`` uses the
fakeregfile macros (128x64, 64x64, 32x46), which have a read port and a
write port of their own, so every stated rate holds with a read and a write
in the same cycle. Their write mask is tied high. ``ksv_ram_1rw`` uses the
single-port fakeram macros, which have no write mask. The wrapper enables
only the tile row of the address, zero-pads the unused top bits of the last
tile column, and registers the row of each read to select the data that the
tile row holds.

The wrapper picks, per array, the macro whose tiles take the least area,
with each macro counted as its LEF outline plus the 2 um halo of
``MACRO_PLACE_HALO`` on every side. This charges both the unused bits and
the macro count, and on a tie the fewer tiles win. The macros return read
data 218 ps after the clock edge and need 50 ps of setup on their inputs
(their Liberty files give one figure for every corner).

The platform's Verilog for these macros does not fit. Its register-file
files have the pins of a single-port RAM, some RAM files are empty black
boxes, and the others drive X between reads and OR the write data into the
word. We therefore wrote simulation models in
``rtl/macros/``, one module per file, with the name and pins of the macro.
They implement the contract above. The file lists name the folder with
``-y rtl/macros``, which Verilator, slang and ``make elab`` follow. The
synthesis setup takes only the ``.sv`` lines of the file list, and the flow
blackboxes every cell of ``ADDITIONAL_LIBS``, so synthesis sees the macros
as Liberty cells only. A macro substituted for these must hold its read data
between reads and, for the register files, return old data on a read of the
address being written, or the wrapper needs a holding register. The
Liberty files of the fake macros state neither behaviour, so our models
assume it.

The mapping below was read from the elaborated design (slang, both builds).

.. list-table::
   :header-rows: 1

   * - unit
     - array
     - depth x width
     - macro
     - tiles (rows x columns)
     - instances
     - macros
   * - ``ksv_regs``
     - ``u_job_ram``
     - 8 x 618
     - fakeregfile_32x46
     - 1 x 14
     - 1
     - 14
   * - ``ksv_struct``
     - ``u_land.gen_bank[*].u_bank``
     - 256 x 64
     - fakeregfile_128x64
     - 2 x 1
     - 8
     - 16
   * - ``ksv_struct``
     - ``u_land.u_resp``
     - 256 x 2
     - flops
     -
     - 1
     -
   * - ``ksv_struct``
     - ``u_open.u_open_queue.u_ram``
     - 512 x 35
     - fakeregfile_128x64
     - 4 x 1
     - 1
     - 4
   * - ``ksv_struct``
     - ``u_rowq.u_ram``
     - 512 x 227
     - fakeregfile_128x64
     - 4 x 4
     - 1
     - 16
   * - ``ksv_coef``
     - ``u_lookup.gen_way[*].u_tag_ram`` (1RW)
     - 256 x 12
     - flops
     -
     - 4
     -
   * - ``ksv_coef``
     - ``u_lookup.gen_way[*].u_data_ram`` (1RW)
     - 256 x 256
     - fakeram7_256x256
     - 1 x 1
     - 4
     - 4
   * - ``ksv_gather`` (full)
     - ``u_lookup.gen_cache.u_line_ram``
     - 1024 x 29
     - fakeregfile_128x64
     - 8 x 1
     - 1
     - 8
   * - ``ksv_gather`` (full)
     - ``u_lookup.gen_cache.u_data_ram``
     - 1024 x 512
     - fakeregfile_128x64
     - 8 x 8
     - 1
     - 64
   * - ``ksv_gather``
     - ``u_small_dispatch.u_context_ram``
     - 256 x 66
     - fakeregfile_128x64
     - 2 x 2
     - 1
     - 4
   * - ``ksv_gather``
     - ``u_mont_dispatch.u_context_ram``
     - 256 x 291
     - fakeregfile_128x64
     - 2 x 5
     - 1
     - 10
   * - ``ksv_gather`` (full)
     - ``u_{small,mont}_dispatch.u_witness_ram``
     - 256 x 512
     - fakeregfile_128x64
     - 2 x 8
     - 2
     - 32
   * - ``ksv_gather`` (lite)
     - ``u_{small,mont}_dispatch.u_witness_ram``
     - 256 x 256
     - fakeregfile_128x64
     - 2 x 4
     - 2
     - 16
   * - ``ksv_acc``
     - ``u_small_intake.u_ram``
     - 32 x 290
     - fakeregfile_32x46
     - 1 x 7
     - 1
     - 7
   * - ``ksv_acc``
     - ``u_mont_intake.u_ram``
     - 48 x 290
     - fakeregfile_64x64
     - 1 x 5
     - 1
     - 5
   * - ``ksv_acc``
     - ``u_loop.gen_matrix[*].gen_lane[*].u_bank``
     - 128 x 256
     - fakeregfile_128x64
     - 1 x 4
     - 12
     - 48
   * - ``ksv_out``
     - ``u_stream_{a,b,c}.u_ram``
     - 32 x 289
     - fakeregfile_32x46
     - 1 x 7
     - 3
     - 21
   * - ``ksv_out`` (full)
     - ``gen_check.u_check.u_in_ram``
     - 16 x 800
     - fakeregfile_32x46
     - 1 x 18
     - 1
     - 18
   * - ``ksv_out`` (full)
     - ``gen_check.u_check.u_ret_ram``
     - 40 x 288
     - fakeregfile_64x64
     - 1 x 5
     - 1
     - 5

The full build holds 274 macros (200 fakeregfile_128x64, 10
fakeregfile_64x64, 60 fakeregfile_32x46 and 4 fakeram7_256x256) and the lite
build 163 (112, 5, 42 and 4), counted from this table for the RTL with the
128-row ring and the miss buffer of ``ksv_coef``. The table has not been
brought up to date for the 256-row ring, the 512-row queues of
``ksv_struct`` and the removed miss buffer. The whole-block syntheses below
count 324 macros (full) and 213 (lite) in their netlists. Every array without a build named is in both.

The unit testbench ``dv/unit/ksv_ram`` instantiates the wrappers at each of
these shapes and checks them against a reference array, with a read and a
write in every cycle (one access per cycle for ``ksv_ram_1rw``). Its tests
cover random addresses, the read of the address being written, addresses on
either side of every tile-row boundary, and random enables that check the
held read data.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - setting
     - value
   * - ``PLATFORM``
     - ``asap7``
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
   * - ``SYNTH_ARGS``
     - ``-noabc`` (the flow's own abc mapping still runs at the end)
   * - ``ADDER_MAP_FILE``
     - empty, so adders are mapped through the flow's Kogge-Stone map
   * - ``SYNTH_HIERARCHICAL``
     - 1 for ``ksv_mont``, ``ksv_out`` and ``ksv_top_syn``, else 0
   * - ``SYNTH_SLANG_ARGS``
     - ``--disable-instance-caching=false`` where the hierarchy is kept
   * - ``ABC_AREA``
     - 1 (the flow's area script) for ``ksv_acc`` and ``ksv_top_syn``, else
       0 (the speed script)
   * - ``CORNER``
     - ``WC``
   * - ``CORNERS``
     - ``WC BC``, each with its NLDM libraries and ``ADDITIONAL_LIBS``
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the LEF and Liberty files of fakeregfile_128x64, fakeregfile_64x64,
       fakeregfile_32x46 and fakeram7_256x256
   * - ``MACRO_PLACE_HALO``
     - ``2 2``
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``, because the fake macros have no GDS
   * - ``SYNTH_MEMORY_MAX_BITS``
     - the flow's default of 4,096, so an array left in flops above that
       size fails synthesis
   * - ``CORE_UTILIZATION``
     - 40, used only from floorplan on

Constraints
-----------

- ``clk_i`` has a 2500 ps clock (400 MHz).
- Every input other than the clock, ``rst_ni`` included, has a maximum
  input delay of 500 ps (a fifth of the period), and every output has a
  maximum output delay of 500 ps. These set the setup budget of every port.
- Every input and output has a minimum delay of 0 ps, because a flop of the
  neighbouring block on ``clk_i`` can change an input, or need an output,
  at the clock edge. These are the port delays of every hold check.
- The reset net has no buffer tree before placement, so the SDC sets a
  false path from ``rst_ni`` and to every asynchronous set and reset pin
  unless ``KSV_TIME_RESET=1``. Synthesis keeps both exceptions and times
  data pins only. ``doc/layout.rst`` describes where the layout flow lifts
  them.

Results
-------

Setup figures are at the slow corner (``WC``, SS libraries, 0.63 V, 100 C)
and hold figures at the fast corner (``BC``), after synthesis and before
placement, with ideal clocks and no wire load. Each was measured with the
make target in its row and read from ``build/syn/<unit>_<build>/summary.txt``.
Area includes the macros. Every run of the tables below was made with one
port delay of 500 ps for setup and hold alike, before the ports had their
0 ps minimum. The setup figures hold as they are, and the hold figures are
of that SDC. None was run again with the present one.

.. list-table::
   :header-rows: 1

   * - unit
     - make target
     - cells
     - area (um2)
     - macros
     - worst setup slack (ps)
     - worst setup path
     - worst hold slack (ps)
   * - whole block (full)
     - ``make synth BUILD=full``
     - 2,351,900
     - 366,823
     - 324
     - +287.9
     - ``u_top.u_coef.u_fill.state_q[25]`` to a tag flop of way 1 of the
       coefficient cache
     - -2.3
   * - whole block (lite)
     - ``make synth BUILD=lite``
     - 1,538,090
     - 246,169
     - 213
     - +377.2
     - ``u_top.u_coef.u_fill.state_q[31]`` to a tag flop of way 1 of the
       coefficient cache
     - -2.3
   * - ``ksv_coef``
     - ``make synth UNIT=ksv_coef BUILD=full``
     - 141,882
     - 30,516
     - 4
     - +922.6
     - ``u_fill.state_q[23]`` to a tag flop of way 3 of the lookup (fill
       state to the tag read register)
     - +33.1
   * - ``ksv_regs``
     - ``make synth UNIT=ksv_regs BUILD=full``
     - 29,366
     - 5,309
     - 14
     - +1,039.7
     - ``apb_req_i[44]`` to the write enable of the job RAM macros (input
       port to the job table)
     - +3.2
   * - ``ksv_regs`` (lite)
     - ``make synth UNIT=ksv_regs BUILD=lite``
     - 25,990
     - 4,845
     - 14
     - +927.9
     - ``apb_req_i[45]`` to ``jq_wr_ptr_q[2]`` (input port to the job queue)
     - +3.5
   * - ``ksv_struct``
     - ``make synth UNIT=ksv_struct BUILD=full``
     - 71,892
     - 20,081
     - 36
     - +870.0
     - ``u_land.gen_reader[5].u_slots.rd_ptr_q[0]`` to
       ``u_land.u_resp.rd_data_o[0]`` (read pointer to the response flops)
     - +1.4
   * - ``ksv_glue``
     - ``make synth UNIT=ksv_glue BUILD=full``
     - 1,567
     - 149
     - 0
     - +1,363.4
     - ``axi_rsp_i[524]`` to ``struct_rsp_o[524]`` (port to port)
     - +30.8
   * - ``ksv_modadd``
     - ``make synth UNIT=ksv_modadd``
     - 8,878
     - 1,272
     - 0
     - +570.9
     - ``b_i[194]`` to ``sub_piece_q[193]`` (input port to stage 1)
     - +30.8
   * - ``ksv_acc``
     - ``make synth UNIT=ksv_acc BUILD=full``
     - 219,624
     - 54,381
     - 108
     - +931.9
     - ``kill_row_i[4]`` (input port) to the read address of a lane bank
       macro
     - +33.1
   * - ``ksv_gather``
     - ``make synth UNIT=ksv_gather BUILD=full``
     - 224,888
     - 62,296
     - 118
     - +316.0
     - the return line register to the write address of a cache data
       macro (the address fans out to all 64 tiles)
     - +17.8
   * - ``ksv_gather`` (lite)
     - ``make synth UNIT=ksv_gather BUILD=lite``
     - 101,951
     - 22,444
     - 30
     - +693.0
     - the ready queue read pointer of the ``ksv_mont`` dispatcher to its
       fill release register (``release_fill_o[2]``)
     - +13.9
   * - ``ksv_small``
     - ``make synth UNIT=ksv_small BUILD=full``
     - 115,132
     - 15,111
     - 0
     - +353.2
     - ``sub_once_part_q[69]`` to ``reduced_q[209]`` (the last reduction
       stage)
     - +30.8
   * - ``ksv_mont``
     - ``make synth UNIT=ksv_mont BUILD=lite``
     - 563,903
     - 69,404
     - 0
     - +853.5
     - ``u_unit.modulus_q[34]`` to ``acc_sum_q[46]`` of stages 10 to 15
       (modulus register to the accumulator)
     - +48.7
   * - ``ksv_out``
     - ``make synth UNIT=ksv_out BUILD=full``
     - 559,288
     - 73,425
     - 44
     - +690.9
     - ``out_valid_o`` of one stage of the checker multiplier to
       ``acc_carry_q[255]`` of the next
     - +37.8
   * - ``ksv_out`` (lite)
     - ``make synth UNIT=ksv_out BUILD=lite``
     - 9,127
     - 3,071
     - 21
     - +1,232.6
     - ``row_push_i`` to ``u_stream_a.count_q[5]`` (input port to the stream
       count)
     - +38.4

Both whole-block rows are for the present RTL, run with the area script.
Earlier runs with the speed script, on the RTL with the 128-row ring and the
miss buffer of ``ksv_coef``, gave 1,831,704 cells and +316.0 ps (full) and
1,176,444 cells and +378.5 ps (lite). The whole-block rows predate the
``JOB_PUSH`` context check of ``ksv_regs`` and the coefficient miss event of
``ksv_coef`` and were not rerun for them. The context compare is constant at
the four contexts of both builds, so the first leaves their logic unchanged.
The second changes the event flop's input and the fill register match behind
it, which no longer depends on ``kill_row``.

The rows of ``ksv_regs``, ``ksv_coef``, ``ksv_struct``, ``ksv_gather``,
``ksv_acc`` and ``ksv_out`` are of the present RTL. They were run one at a
time beside a layout router, and ``syn/synth_summary.py`` wrote each
summary and passed the table of each build. The ``ksv_modadd`` row is of
the RTL before the adder moved to 32-bit pieces. The ``ksv_struct`` row is
for the full build only, and both ``ksv_out`` rows keep the hierarchy. The
unit macro counts of the full build add up to the 324 of the whole block.

Against the runs that they replace, the new rows moved as follows:

- ``ksv_regs`` has 56 more cells and +1,039.7 against +759.4 ps in the full
  build, and 323 more cells and +927.9 against +837.9 ps in the lite build.
  Apart from white space, the files that it elaborates changed between the
  runs only in the constant context compare, in package constants that it
  does not read and in a RAM wrapper parameter left at its old value (we
  read the diff). We therefore take the difference to come from the
  mapping and have not examined it further.
  The worst full-build path now ends at the write enable of the job RAM,
  where one ``INVx1`` drives the enables of all 14 macros in 464 ps. That
  net has no buffer tree before placement.
- ``ksv_coef`` has 1,414 fewer cells and +922.6 against +941.1 ps after the
  miss event change. Its worst path now runs from the fill state to a tag
  read register of the lookup, as in the whole block.
- ``ksv_struct`` has 93 more cells and +870.0 against +858.0 ps, on the same
  path from a stream reader's read pointer to the response flops.
- ``ksv_out`` gives the same cells and slack as before in the lite build. The
  full build has 12,102 fewer cells and +690.9 against +754.9 ps, on the same
  kind of path between two stages of the checker multiplier, whose RTL did
  not change. Between the two runs the row pair became a push with a room
  signal and ``ElemWidth`` came to govern the buffers. A one-off Yosys
  equivalence check outside the make targets had shown the same logic
  before and after the second change, and we have not examined where the
  cells went.
- ``ksv_gather`` has 1,781 more cells in the full build and the same
  +316.0 ps on the same witness-cache write address, and its hold slack
  fell from +30.2 to +17.8 ps, on a flop that drives the write data of a
  context RAM macro directly. The lite build has 1,565 more cells and
  +693.0 against +735.0 ps. Its path starts at the same ready queue read
  pointer and now ends at the fill release register. Both runs come after
  the tag picks moved to ``ksv_pick_first``.
- ``ksv_acc``, with the area script, has 219,624 cells against 259,233
  and +931.9 against +890.7 ps, after the lane table came to be updated
  through decoded slots and the adder moved to 32-bit pieces. The worst
  path still runs from ``kill_row_i`` to a lane bank.

The worst hold slack of the whole block is a ``ksv_small`` result flop that
drives the write data of an intake macro of ``ksv_acc`` directly, as in
``ksv_coef`` below. Such flops drive macro pins with no cell between them,
and the -2.3 ps of both builds is left to the hold repair after clock tree
synthesis. The worst setup path of both builds runs from the fill
state of ``ksv_coef`` to a tag flop of its lookup, as in the lite run with
the speed script. The witness-cache return path, which was the worst of the
full build with the speed script (+316.0 ps in the ``ksv_gather`` run), is
no longer among the five worst endpoints.

The ``ksv_mont`` row is for the wrapper with the hierarchy kept and holds
for both builds. An earlier flat run at the module's defaults (a one-bit
``meta_t`` and ``addend_i`` as a port) gave 517,812 cells and +297.2 ps,
from ``piece_sum_q[65]`` to ``result_o[255]``. ``ksv_modadd`` has no wrapper
and its target is unchanged.

With the coefficient data on fakeram7_256x256 macros, ``ksv_coef`` meets
the clock by 922.6 ps and needs no RTL change. Before the element width
followed ``ElemWidth`` it gave 142,786 cells and +882.6 ps, on a path from
an input port with its 500 ps input delay through the fill address
addition into the read queue (``doc/ksv_coef.rst``). An earlier run with
the miss buffer gave 161,640 cells and also +922.6 ps, with its worst hold
slack (-1.9 ps) on a flop that drives a macro's write data directly. The
``ksv_regs`` full build gave +1,091.1 ps before the base masking.

The glue and ``ksv_struct`` in the lite build (``make synth UNIT=ksv_glue
BUILD=lite``, ``make synth UNIT=ksv_struct BUILD=lite``) gave the same
figures as in the full build when they were last run, on earlier RTL, and
were not run again.

Synthesis took 34 minutes for ``ksv_coef`` (55 with the miss buffer), 25
for ``ksv_gather``, 39 for the area-mapped ``ksv_acc``, 2 for ``ksv_regs``
and 4 for ``ksv_struct`` on the shared machine, so ``make synth-units`` has
not been run as one command. Only ``ksv_regs``,
``ksv_gather`` and ``ksv_out`` read the build options, so ``ksv_struct``,
``ksv_coef``, ``ksv_small``, ``ksv_mont`` and ``ksv_acc`` elaborate to the
same logic in both builds.

NTT engine
----------

``BUILD=ntt`` synthesizes the NTT engine at its shipped configuration,
whole (``make synth BUILD=ntt``, the same as
``make synth UNIT=ksv_ntt_top_syn BUILD=ntt``) or one unit through its
wrapper in ``syn/wrappers/``. The runs that hold ``ksv_mont`` (the whole
engine, ``ksv_ntt_bfly``, ``ksv_ntt_twiddle`` and ``ksv_ntt_scale``) keep
their hierarchy as in the SpMV builds, and the others are flat.
``BUILD=ntt_test`` synthesizes the whole engine at its test configuration
(``Test`` 1) for ``make gl BUILD=ntt_test``. On the present RTL it gave
688,205 cells, 39 macros and +36.9 ps of setup slack at the slow corner, in
21 minutes on the loaded machine (``doc/verification.rst``). The other runs
below are of the NTT RTL before the sequencer's tile-wait change and the
store's ``WLAST`` gate, both one-line changes. They were made just before the RAM
wrappers gained their macro threshold parameter, whose default of 4,096
bits keeps the mapping they had.

The whole engine has 4.7 million cells, and OpenROAD's flat database of it
did not fit the machine in the timing step: it reached 21.3 GB and was
killed, on two runs. ``make synth-timing`` therefore times the whole
engine in OpenSTA alone (``syn/timing_sta.tcl``), on the hierarchical
netlist from yosys and the SDC of the synthesis step, with the Liberty
files of the ``WC`` corner only. It writes the sections of the OpenROAD
report, so the summary and its checks are the same, except that hold is
reported at ``WC`` rather than ``BC``. ``SYN_TIMING=openroad`` or ``sta``
overrides the choice for any run.

.. list-table::
   :header-rows: 1

   * - unit
     - make target
     - cells
     - area (um2)
     - macros
     - worst setup slack (ps)
     - worst setup path
     - worst hold slack (ps)
   * - whole engine
     - ``make synth BUILD=ntt``
     - 4,733,958
     - 754,431
     - 493
     - +440.8
     - ``u_top.u_load/done_buffer_o[0]`` to the address of a tile buffer
       macro
     - +59.6 (``WC``)
   * - ``ksv_ntt_regs``
     - ``make synth UNIT=ksv_ntt_regs BUILD=ntt``
     - 39,839
     - 8,375
     - 35
     - +687.7
     - ``apb_req_i`` to the job queue's write pointer
     - +4.7
   * - ``ksv_ntt_seq``
     - ``make synth UNIT=ksv_ntt_seq BUILD=ntt``
     - 24,594
     - 3,436
     - 0
     - +1,332.6
     - ``ld_event_i`` to the record register
     - +35.4
   * - ``ksv_ntt_load``
     - ``make synth UNIT=ksv_ntt_load BUILD=ntt``
     - 26,632
     - 3,774
     - 0
     - +1,174.6
     - ``axi_rsp_i`` to the burst address
     - +44.0
   * - ``ksv_ntt_store``
     - ``make synth UNIT=ksv_ntt_store BUILD=ntt``
     - 32,268
     - 6,352
     - 8
     - +1,273.7
     - ``abandon_i`` to the segment register
     - +19.7
   * - ``ksv_ntt_tile``
     - ``make synth UNIT=ksv_ntt_tile BUILD=ntt``
     - 104,003
     - 115,605
     - 384
     - +20.8
     - ``buf_log_cols_i`` through the bank map to a macro address
     - +51.6
   * - ``ksv_ntt_twiddle``
     - ``make synth UNIT=ksv_ntt_twiddle BUILD=ntt``
     - 1,146,324
     - 194,361
     - 56
     - +614.5
     - inside the ``ksv_mont`` of the multiply stream
     - +35.1
   * - ``ksv_ntt_bfly``
     - ``make synth UNIT=ksv_ntt_bfly BUILD=ntt``
     - 2,267,161
     - 284,679
     - 0
     - +789.3
     - inside the ``ksv_mont`` of lane 0
     - +30.8
   * - ``ksv_ntt_scale``
     - ``make synth UNIT=ksv_ntt_scale BUILD=ntt``
     - 1,142,140
     - 142,653
     - 10
     - +814.8
     - inside the ``ksv_mont`` of the multiply stream
     - +18.6

The ``ksv_ntt_store`` row is of the present RTL, in which a beat counts as
available for an AW one cycle after its push. The whole-engine row and the
other unit rows are of the RTL before that change of one flop.

The unit runs give every port 500 ps of delay, and the thin margin of
``ksv_ntt_tile`` is on such an input. In the whole engine no path has less
than +440.8 ps. The whole engine took 31 minutes of
synthesis with a peak of 10.6 GB (the database step) and 11 minutes of
timing with a peak of 15.4 GB.
