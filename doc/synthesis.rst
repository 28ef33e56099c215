Synthesis
=========

We synthesize with the stock OpenROAD flow on the ASAP7 PDK. One flow
configuration (``syn/config.mk``) and one SDC (``syn/constraints.sdc``) serve
every unit and the whole block. The make variable ``UNIT`` names the top
module, and the flow runs in ``build/syn/<unit>/``.

.. code-block:: text

    make synth UNIT=ksv_small      # one unit
    make synth                     # the whole block through ksv_top_syn

``make synth`` runs yosys and then the flow's post-synthesis timing report
(``synth-report``), and stops there. ``syn/synth_summary.py`` then reads the
reports and prints the cell count, the worst setup slack with its corner and
path, and the worst hold slack. It also writes them to
``build/syn/<unit>/summary.txt``, and it fails when a report or one of its
sections is missing. ``SYN_CORES`` sets the flow's thread count (default 2).

Sources
-------

- The whole block (``ksv_top_syn``, the flat-port wrapper) is read from
  ``rtl/ksv_full.f``. Another list can be named with ``KSV_FILE_LIST``, and
  top-level parameters are given as name value pairs in ``KSV_TOP_PARAMS``
  (for example ``KSV_TOP_PARAMS="Lite 1"`` with ``rtl/ksv_lite.f``).
- A unit is read from the same file list, and the frontend elaborates only
  the tree under ``UNIT``, so a unit that instantiates another one (``ksv_acc``
  with ``ksv_modadd``, ``ksv_out`` with ``ksv_mont``) finds it. A unit is
  synthesized with its default parameters, which for the multipliers means
  the full 256-bit width and a one-bit ``meta_t``.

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
   * - ``CORNER``
     - ``WC``
   * - ``CORNERS``
     - ``WC BC``, each with its NLDM libraries and ``ADDITIONAL_LIBS``
   * - ``CORE_UTILIZATION``
     - 40, used only from floorplan on

Constraints
-----------

- ``clk_i`` has a 2500 ps clock (400 MHz).
- Every input other than the clock, ``rst_ni`` included, has an input delay
  of 500 ps (a fifth of the period), and every output has an output delay of
  500 ps.
- The reset net has no buffer tree before placement, so until then we time
  data pins only. The SDC sets a false path from ``rst_ni`` and to every
  asynchronous set and reset pin. Stages from placement on must run with
  ``KSV_TIME_RESET=1``, which removes both exceptions.

Results
-------

Setup figures are at the slow corner (``WC``, SS libraries, 0.63 V, 100 C)
and hold figures at the fast corner (``BC``), after synthesis and before
placement, with ideal clocks and no wire load.
Each was measured with the make target in its row and read from
``build/syn/<unit>/summary.txt``.

.. list-table::
   :header-rows: 1

   * - unit
     - make target
     - cells
     - area (um2)
     - worst setup slack (ps)
     - worst setup path
     - worst hold slack (ps)
   * - ``ksv_modadd``
     - ``make synth UNIT=ksv_modadd``
     - 8,878
     - 1,272
     - +570.9
     - ``b_i[194]`` to ``sub_piece_q[193]`` (input port to stage 1)
     - +30.8 (BC)
   * - ``ksv_small``
     - ``make synth UNIT=ksv_small``
     - 114,347
     - 14,903
     - +323.7
     - ``sub_twice_part_q[69]`` to ``reduced_q[116]`` (stage 12 to 13)
     - +30.8 (BC)
   * - ``ksv_mont``
     - ``make synth UNIT=ksv_mont``
     - 517,812
     - 64,216
     - +297.2
     - ``piece_sum_q[65]`` to ``result_o[255]`` (final carry select)
     - +48.7 (BC)

All three units meet the 2500 ps clock at the slow corner with no timing
exception beyond the reset rule above. In ``ksv_small`` the worst path is the
carry resolution and three-way select of the conditional subtractions, and in
``ksv_mont`` it is the carry select of the final addition into the output
register. Yosys took about 37 minutes for ``ksv_small`` and about 96 minutes
for ``ksv_mont`` on a loaded machine, most of it in abc.
