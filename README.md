# Kanazawa-SpMV

Kanazawa-SpMV is the R1CS witness engine of a zero-knowledge prover. It
multiplies the sparse matrices A, B and C of one constraint system by a
witness z and emits Az, Bz and Cz, over a run-time odd modulus of 64 to 255
bits (the BLS12-381 scalar field in practice). The matrices are read in CSR
form over two AXI4 read ports and the results leave on three AXI4-Stream
ports, one row of each per transfer, on one 400 MHz clock. The repository
also holds a second block, the NTT engine (`ksv_ntt_top`), which shares the
field arithmetic but no signal with it (see "NTT engine" below).

```
 APB4 --> ksv_regs -- job, kill_row --> every unit             irq_o <-- ksv_regs
               ^ errors, idle
 port 0 <--> ksv_struct -- entries --> ksv_coef -- entries --> ksv_gather <--> port 1
   ^  ^          |                        |                     |       |
   |  +----------+----- table fills ------+                 ksv_small ksv_mont
   |             | row opens, counts                            |       |
   |             v                                              v       v
   |          ksv_acc <------------------- products ------------+-------+
   |             | rows in order
   |             v
   |          ksv_out (checker) --> Az, Bz, Cz streams
```

## Features

- Matrices in CSR form with 64-bit row pointers and 8-byte entries, a
  witness of up to 2^32 elements of 256 bits, 0 to 2^32 - 1 rows per job.
- Coefficients as signed 31-bit integers or as indices into a table of up
  to 2^20 elements in Montgomery form. Products keep the witness's domain.
- A 1,024-entry coefficient cache of four ways and 256 sets, with 16 fill
  registers. A table miss does not hold its entry, whose witness read
  overlaps the table read.
- 256 witness reads in flight and 256 open rows, released in order.
- Eight-deep job queue and completion queue, four modulus contexts, sticky
  interrupt causes and per-job performance counters over APB4.
- Errors (column out of range, decreasing row pointer, table index out of
  range, AXI errors) and an abort that names the running job end the job
  with a status and a row. Rows below the reported row are still emitted.
- Build options: a 2,048-element witness cache and a satisfiability checker.
  The full build has both and the lite build neither.
- Every array over 4,096 bits sits on the ASAP7 platform's fakeregfile and
  fakeram macros behind the RAM wrappers. `doc/synthesis.rst` gives the
  macros of each unit.

The specification is `doc/interface.rst`. The unit contracts are in
`doc/microarchitecture.rst`, `doc/design_review.rst` lists the faults found
by the design review and by the tests, with the tests that cover them, and
`doc/verification.rst` is the test plan.

## Release 1.0

This is release 1.0 of the block, in both builds and with every feature
above. On its tree `make ci` passes, `make synth` meets 2.5 ns at the slow
corner in both builds, `make gl` passes on both whole-block netlists and
`make model` finds no error or deadlock. `make pnr` runs 13 layouts, the
nine SpMV runs of the layout table and the four small NTT units. All nine
SpMV runs pass. No NTT unit has been laid out with the present
constraints, so `make pnr` does not pass on this tree. None of the known
issues is a wrong output or a hang of either build, and the gaps that
remain are listed there.

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file lists `ksv_full.f`, `ksv_lite.f` and `ksv_ntt.f` (NTT engine), simulation models of the RAM macros in `rtl/macros/` |
| `dv/` | testbenches, reference model, test manifests, test inputs, cover-point binds (`dv/cover/`), mutant table (`dv/mutants/`) |
| `formal/` | SymbiYosys harnesses and the checkers bound into the top-level testbench |
| `model/` | Murphi models of the gather and fill protocols |
| `doc/` | specification and design notes |
| `regs/` | register tables of both engines and their generator |
| `sw/` | generated C register headers |
| `syn/` | OpenROAD flow configuration, SDC, synthesis and layout wrappers, report checks |

## Running

`make ci` runs what CI runs (`lint`, `elab`, `test`, `coverage`, `formal`
and `mutants`) and prints a summary. It fails when any of its targets fails.
The other targets run outside CI.

| target | what it does |
|---|---|
| `make lint`, `make format` | Verible format check, Verilator `-Wall`, slang and the generated register files (`doc/verification.rst`) |
| `make elab` | Yosys with `read_slang` on both SpMV builds and the NTT engine's shipped and test configurations, failing on a latch, combinational loop, undriven or multiply driven net, then `make elab-stops`, which builds every size stop of `rtl/` at an illegal size and at its legal neighbour |
| `make test` | every testbench of a `dv/**/tests.txt` manifest, with coverage (`doc/verification.rst`) |
| `make coverage` | line, branch and cover-point coverage of `rtl/` against 90% (`doc/verification.rst`) |
| `make formal` | the SymbiYosys proofs at 4 tags and 4 open rows, and of the NTT engine's burst walk, released queue, subtractor, register block queues and pass barrier (`doc/formal.rst`) |
| `make mutants` | 30 one-line RTL faults per engine, each on a copy of the tree, `ENGINE=spmv` or `ENGINE=ntt` for one table (`doc/mutants.rst`) |
| `make model` | the Murphi models (`doc/models.rst`) |
| `make synth` | synthesis and timing of the whole block or of one unit, `BUILD=full`, `lite` or `ntt`, or `ntt_test` for the whole NTT engine at its test configuration (`doc/synthesis.rst`) |
| `make pnr` | layout and checks of the nine SpMV runs of the layout table and the four small NTT units, one after the other (`doc/layout.rst`) |
| `make gl` | reset test and one top-level case on the whole-block netlist in Icarus, `BUILD=full`, `lite` or `ntt_test` (`doc/verification.rst`) |

`.ci/run` installs ccache and the Python packages, checks that every tool
of every target is present, runs `make ci` and fails if no test passed or
any test outside the known issues failed. `python3 dv/run_tests.py -k NAME`
runs the tests whose name or build contains NAME, `-x NAME` leaves tests
out, and `--rerun NAME [--seed N]` reruns one test on its own seed.

## Measured results

Each figure is from one run of the make target named beside it. The
coverage, formal, mutant and `.ci/run` figures, the unit syntheses and the
SpMV layouts are of the present tree, and the others of the release 1.0
tree. The whole-block syntheses and the gate-level runs were made on the RTL
just before it was formatted with Verible, which changed only white space and
line breaks (every file has the same tokens, comments included). Three RTL
changes came after the release, and the other figures were not measured
again for them (see known issues). The rate figures count nonzeros from the job's push
to its completion interrupt, with fixed memory latency and always-ready
sinks.

| figure | target | measured | make target |
|---|---|---|---|
| nonzeros per cycle, 2^14 rows of 4 entries, 25% table coefficients from 512 distinct values at random indices of a 2^20-element table, 200 cycles | at least 0.85 | 0.983 (full and lite) | `make test` (`top_full_perf_mixed`, `top_lite_perf_mixed`) |
| the same with row lengths uniform over 0 to 8 | at least 0.85 | 0.898 | `make test` (`top_full_perf_mixed_varied`) |
| nonzeros per cycle, only table coefficients, from 512 distinct values at random indices of a 2^20-element table | at least 0.45 | 0.494 (full and lite) | `make test` (`top_full_perf_table_only`, `top_lite_perf_table_only`) |
| nonzeros per cycle, banded rows, the columns of row r uniform over r to r + 1,023, with the witness cache | at least 0.95 | 0.980 | `make test` (`top_full_perf_banded_cache`) |
| witness-cache hit rate, banded rows, the columns of row r uniform over r to r + 1,023 | at least 90% | 92.9% | `make test` (`top_full_perf_banded_cache`) |
| nonzeros per cycle, one row of 32,768 entries per matrix | at least 0.85 | 0.966 (full and lite) | `make test` (`top_full_rate_long_row`, `top_lite_rate_long_row`) |
| the same, columns in one 1,024-element window (full build) | at least 0.95 | 0.970 | `make test` (`top_full_rate_long_row_window`) |
| nonzeros per cycle, 50 rows of 256 to 1,024 entries | at least 0.85 | 0.966 (full and lite) | `make test` (`top_full_rate_wide_rows`, `top_lite_rate_wide_rows`) |
| the same, window moving 16 columns per row (full build) | at least 0.95 | 0.967 | `make test` (`top_full_rate_wide_rows_window`) |
| nonzeros per cycle, one entry per row in A, B and C, 300 cycles | at least 0.75 | 0.758 (full), 0.757 (lite) | `make test` (`top_full_rate_one_entry`, `top_lite_rate_one_entry`) |
| the same at 200 cycles | at least 0.85 | 0.933 (full and lite) | `make test` (`top_full_rate_one_entry_200`, `top_lite_rate_one_entry_200`) |
| nonzeros per cycle, 2^16 rows of one entry in A only, 200 cycles | at least 0.85 | 0.912 (full and lite) | `make test` (`top_full_rate_one_a_200`, `top_lite_rate_one_a_200`) |
| line coverage of `rtl/`, both engines, unit and top-level tests of every build | at least 90% | 99.2% (3,726 of 3,755), on the present tree | `make coverage` |
| branch coverage of `rtl/` | at least 90% | 98.7% (1,042 of 1,056), on the present tree | `make coverage` |
| cover points of the test plan hit (both engines) | all | 228 of 229, one excluded as unreachable with its reason | `make coverage` |
| formal proofs | all pass | 28 of 28 runs pass: 14 proofs unbounded, 4 bounded (depth 12, 12, 14 and 28), 10 cover runs | `make formal` |
| Murphi models of the gather and fill protocols | no error or deadlock | none in any: 983,816 states (gather messages), 513,601 (lookup pipeline), 1,699,848 (fill messages) | `make model` |
| mutants | every one killed, proved equivalent or waived (at most two per engine) | SpMV: 27 killed, 1 proved equivalent, 2 waived. NTT: 29 killed, 1 proved equivalent | `make mutants` |
| worst setup slack, 2.5 ns, slow corner, after synthesis | 0 or more | +288 ps (full), +377 ps (lite), and the unit rows in the table below | `make synth BUILD=<build>`, `make synth UNIT=<unit> BUILD=<build>` |
| layout: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC, with delays on all ports | every unit | all nine SpMV runs pass (see the layout table). No NTT unit has been laid out with the present constraints | `make pnr-resume UNIT=<unit> PNR_CORES=N`, after the steps that `doc/layout.rst` gives for each run |
| gate-level test of both whole-block netlists | reset from X leaves every control output known, one top-level test passes | lite: 13 of 13 control outputs known for 500 cycles, and the `tiny_montgomery` case matches in 485 cycles. Full: 13 of 13 known, and `tiny_check_standard` (a table coefficient and the checker) matches in 523 cycles. Both in Icarus, with compile peaks of 10,085 and 14,950 MiB. The Verilator top-level test was run on neither (see known issues) | `make gl BUILD=lite`, `make gl BUILD=full` |
| `make ci` from a clean clone with an empty HOME | half an hour on 8 cores, well inside 2 hours on 2 | On the present tree, on 4 of the 8 cores (`taskset -c 0-3`) beside a detailed router on the others, with an empty compiler cache: 54 min 21 s of wall time (`test` 3,033 s, with `formal` 1,435 s and `mutants` 1,458 s beside it) and 205 minutes of CPU time, 813 tests passed and the 1 listed failed, about 4 GB left in `build/`. No 8-core or 2-core run was made on this tree, and the CPU time over two cores gives about 103 minutes | `.ci/run` |

Synthesis figures are from the timing step after synthesis, with ideal
clocks. The whole-block rows are of the release tree, and the unit rows of
the present one (`doc/synthesis.rst`).

| unit | build | cells | macros | worst setup slack | make target |
|---|---|---|---|---|---|
| whole block | full | 2,351,900 | 324 | +288 ps | `make synth BUILD=full` |
| whole block | lite | 1,538,090 | 213 | +377 ps | `make synth BUILD=lite` |
| `ksv_regs` | full | 29,366 | 14 | +1,040 ps | `make synth UNIT=ksv_regs BUILD=full` |
| `ksv_regs` | lite | 25,990 | 14 | +928 ps | `make synth UNIT=ksv_regs BUILD=lite` |
| `ksv_struct` | both | 71,892 | 36 | +870 ps | `make synth UNIT=ksv_struct BUILD=full` |
| `ksv_coef` | both | 141,882 | 4 | +923 ps | `make synth UNIT=ksv_coef BUILD=full` |
| `ksv_gather` | full | 224,888 | 118 | +316 ps | `make synth UNIT=ksv_gather BUILD=full` |
| `ksv_gather` | lite | 101,951 | 30 | +693 ps | `make synth UNIT=ksv_gather BUILD=lite` |
| `ksv_acc` | both | 219,624 | 108 | +932 ps | `make synth UNIT=ksv_acc BUILD=full` |
| `ksv_out` | full | 559,288 | 44 | +691 ps | `make synth UNIT=ksv_out BUILD=full` |
| `ksv_out` | lite | 9,127 | 21 | +1,233 ps | `make synth UNIT=ksv_out BUILD=lite` |
| `ksv_small` | both | 115,132 | 0 | +353 ps | `make synth UNIT=ksv_small BUILD=full` |
| `ksv_mont` | both | 563,903 | 0 | +853 ps | `make synth UNIT=ksv_mont BUILD=lite` |
| glue (`ksv_rst_sync`, `ksv_axi_rd_mux`) | both | 1,567 | 0 | +1,363 ps | `make synth UNIT=ksv_glue BUILD=full` |

Each unit is laid out at the reduced configuration of `doc/layout.rst`,
with the SDC of synthesis. The ports have 500 ps of outside delay for setup
and 0 ps for hold, and the repairs from the clock tree on also time the
reset pins. Slack is in ps at 2.5 ns after routing. Most runs went to global
routing at 2 threads before the make target of their row ran the router and
the checks, and `doc/layout.rst` (Results) gives the steps and thread counts
of each.

| unit | configuration | cells / macros | DRC / unrouted | WC setup / hold | BC setup / hold | result | make target |
|---|---|---|---|---|---|---|---|
| glue | as synthesized | 2,632 / 0 | 0 / 0 | +1,228 / +21 | +1,376 / +11 | pass | `make pnr-resume UNIT=ksv_glue PNR_CORES=7` |
| `ksv_regs` | `NumContexts` 2 | 37,922 / 14 | 0 / 0 | +71 / +80 | +1,081 / +14 | pass | `make pnr-resume UNIT=ksv_regs PNR_CORES=7` |
| `ksv_small` | `ElemWidth` 48 | 29,244 / 0 | 0 / 0 | +483 / +43 | +1,333 / +17 | pass | `make pnr-resume UNIT=ksv_small PNR_CORES=7` |
| `ksv_mont` | `ElemWidth` 32 | 16,751 / 0 | 0 / 0 | +557 / +92 | +1,600 / +42 | pass | `make pnr-resume UNIT=ksv_mont PNR_CORES=6` |
| `ksv_struct` | `StructBursts` 8, `NumOpenRows` 64, 128-bit beat | 55,992 / 7 | 0 / 0 | +93 / +55 | +1,083 / +24 | pass | `make pnr-resume UNIT=ksv_struct PNR_CORES=7` |
| `ksv_coef` | `CoefLines` 128, `ElemWidth` 32, 8 fill registers, RAMs above 512 bits on macros | 34,957 / 4 | 0 / 0 | +26 / +75 | +1,086 / +35 | pass | `make pnr-resume UNIT=ksv_coef PNR_CORES=7` |
| `ksv_gather` | `NumTags` 32, `WitnessCacheLines` 128, `ElemWidth` 33, 128-bit beat, RAMs above 1,024 bits on macros | 40,759 / 11 | 0 / 0 | +79 / +81 | +1,135 / +30 | pass | `make pnr-resume UNIT=ksv_gather PNR_CORES=7` |
| `ksv_acc` | `NumOpenRows` 32, `ElemWidth` 65, RAMs above 1,024 bits on macros | 49,015 / 29 | 0 / 0 | +88 / +60 | +939 / +23 | pass | `make pnr-resume UNIT=ksv_acc PNR_CORES=8` |
| `ksv_out` | `OutDepth` 64, `ElemWidth` 32 | 24,761 / 9 | 0 / 0 | +187 / +92 | +1,180 / +8 | pass | `make pnr-resume UNIT=ksv_out PNR_CORES=7` |

## NTT engine

`ksv_ntt_top` is a second block, usable alone beside the SpMV engine. It
computes forward, inverse and coset number-theoretic transforms of 2^1 to
2^32 elements over the same run-time odd modulus, on batches of up to 65,535
vectors, with one AXI4 read port, one AXI4 write port (512-bit data, 64-bit
address), its own APB4 registers and interrupt, and no signal shared with the
SpMV engine. Every twiddle is made on chip from the one root of the job.

```
 APB4 --> ksv_ntt_regs -- job, abort --> ksv_ntt_seq -- commands, buffer phases --> every unit
               ^ record                    ^ events, done, idle                  irq_o <-- ksv_ntt_regs
 read port <--> ksv_ntt_load --> ksv_ntt_tile (3 buffers x 4 banks) <--> ksv_ntt_bfly (2 lanes)
                      |               |                                       |
                      v               v                                       v
                ksv_ntt_scale <--> ksv_ntt_store --> write port        ksv_ntt_twiddle
                      ^                                           (roots, table, factors)
                      +---------------------- factors ---------------------+
```

- X[j] = c h^j sum of a g^i x[i] w^(ij) in natural order, with the pre-scale
  (a, g) and the post-scale (c, h) each switched by a descriptor bit. Data in
  either domain keeps its domain, and a root of one gives the Walsh-Hadamard
  form.
- Tiles of 2^12 elements in three rotating buffers (load, compute, store).
  A vector of up to 2^12 elements is one pass, and several small vectors
  share a tile. A larger one takes two or three passes through a scratch
  region, with the inter-pass factors applied as a tile is stored.
- Two radix-2 lanes, each a butterfly per cycle, with a scoreboard assertion
  on the stage order. Four 1R1W banks per buffer serve four lane reads, four
  lane writes and two elements a cycle to each memory side without conflict.
- Roots by squaring, a twiddle table built at job start, and factor streams
  of one product per cycle split into interleaved chains.
- Bursts of at most 16 beats cut at 1 KiB boundaries, 64 reads in flight and
  64 writes awaiting their response, one ID on each port.
- Eight-deep job and completion queues, four modulus contexts, sticky
  interrupt causes and six per-job counters. A bad descriptor, an address
  past 2^64, a read or write error or an abort ends the job with a status,
  a pass and a vector. The next job starts only when the engine is empty.

The specification is `doc/ntt_interface.rst`, with its generated register
map `doc/ntt_registers.rst`, and `doc/ntt_microarchitecture.rst` gives the
unit contracts. `doc/design_review.rst` lists the faults found in the plan
and in the specification (DR15 to DR31) with their tests. A test
configuration (`TileLog` 6, `ElemWidth` 64, `MaxLog` 16) runs three- and
four-pass transforms in simulation time.

The NTT engine came after release 1.0 and is not part of it. Its RTL runs
in `make lint`, `make elab`, `make test` and `make coverage` (with its own cover points), and
`make synth BUILD=ntt` synthesizes it. `make formal` proves its burst
walk, released queue, subtractor and register block queues and checks its
pass barrier to a bound,
and `make mutants` runs its own 30 mutants.
`make gl BUILD=ntt_test` checks its netlist at the test configuration.
`make pnr` lays out its four small units (`ksv_ntt_seq`, `ksv_ntt_load`,
`ksv_ntt_store`, `ksv_ntt_regs`) whole at the shipped configuration. None
of them has been laid out with the present constraints, and none has
passed `make pnr` (see known issues).

The rates count butterflies without padding, V (N / 2) k, over `CYCLES`,
which counts from the cycle of the job's start (two cycles after it leaves
the job queue) through the cycle of its record write, with 200 cycles of
fixed latency and always-ready ports in the shipped configuration.

| figure | target | measured | make target |
|---|---|---|---|
| butterflies per cycle, one vector of 2^16 | at least 1.8 (0.9 x 2 lanes) | 1.915 | `make test` (`ntt_ship_perf_one`) |
| the same, 8 vectors of 2^12 with the pre-scale (coset) | at least 1.7 (0.85 x 2) | 1.832 | `make test` (`ntt_ship_perf_coset`) |
| the same, 32 vectors of 2^10 with the post-scale (inverse) | at least 1.7 (0.85 x 2) | 1.843 | `make test` (`ntt_ship_perf_inverse`) |
| the same, one two-pass coset transform of 2^16 with the pre-scale | reported only | 1.886 | `make test` (`ntt_ship_perf_coset_two_pass`) |
| NTT tests | all pass | 314 of 314 pass | `make test` |
| gate-level test at the test configuration (688,205 cells, +36.9 ps) | reset from X leaves every control output known, one top-level test passes | 9 of 9 control outputs known for 500 cycles, and a forward transform of 2 vectors of 2^5 matches galois in 800 cycles, in Icarus at a compile peak of 4,141 MiB | `make synth BUILD=ntt_test`, `make gl BUILD=ntt_test` |
| worst setup slack, 2.5 ns, slow corner, after synthesis | 0 or more | +440.8 ps for the whole engine (4,733,958 cells, 493 macros), and the unit rows below | `make synth BUILD=ntt`, `make synth UNIT=<unit> BUILD=ntt` |

Synthesis figures are from the timing step after synthesis, with ideal
clocks. The rows predate two one-line changes, the tile-wait count of
`ksv_ntt_seq` and the `WLAST` gate of `ksv_ntt_store`, and the whole-engine
row also a one-flop change in `ksv_ntt_store`. The whole engine is timed in
OpenSTA on its hierarchical netlist (`doc/synthesis.rst`).

| unit | cells | macros | worst setup slack | make target |
|---|---|---|---|---|
| whole engine | 4,733,958 | 493 | +440.8 ps | `make synth BUILD=ntt` |
| `ksv_ntt_regs` | 39,839 | 35 | +687.7 ps | `make synth UNIT=ksv_ntt_regs BUILD=ntt` |
| `ksv_ntt_seq` | 24,594 | 0 | +1,332.6 ps | `make synth UNIT=ksv_ntt_seq BUILD=ntt` |
| `ksv_ntt_load` | 26,632 | 0 | +1,174.6 ps | `make synth UNIT=ksv_ntt_load BUILD=ntt` |
| `ksv_ntt_store` | 32,268 | 8 | +1,273.7 ps | `make synth UNIT=ksv_ntt_store BUILD=ntt` |
| `ksv_ntt_tile` | 104,003 | 384 | +20.8 ps | `make synth UNIT=ksv_ntt_tile BUILD=ntt` |
| `ksv_ntt_twiddle` | 1,146,324 | 56 | +614.5 ps | `make synth UNIT=ksv_ntt_twiddle BUILD=ntt` |
| `ksv_ntt_bfly` | 2,267,161 | 0 | +789.3 ps | `make synth UNIT=ksv_ntt_bfly BUILD=ntt` |
| `ksv_ntt_scale` | 1,142,140 | 10 | +814.8 ps | `make synth UNIT=ksv_ntt_scale BUILD=ntt` |

## Known issues

The test runner reads the test names in this list. A listed test that fails
is reported and does not fail `make test`.

- `struct_ring_one_a`: the unit testbench's ring model holds a row 280 cycles past its last entry, as the whole block does, which caps one-entry rows at 0.905 entries per cycle for any unit against a threshold of 0.951 that assumes one per cycle, and `struct_ring_one_a_lag200` passes with a hold of one latency (`doc/ksv_struct.rst`).
- The SpMV whole-block synthesis and gate-level figures predate the `JOB_PUSH` context check of `ksv_regs`, the coefficient miss event that leaves out the fill bypass and the macro threshold parameter of the RAM wrappers, because those targets were not rerun on this tree (`doc/synthesis.rst`).
- A speed-mapped 256-row `ksv_acc` has no synthesis figure, because its run was still in ABC mapping after 90 minutes and was lost when the disk filled, so its row is of the area script (`doc/synthesis.rst`).
- The hierarchical syntheses share one module among the stages of a multiplier through the slang frontend's instance caching, which the frontend marks experimental (`doc/synthesis.rst`).
- The unit syntheses do not time a combinational path across two units as one path, because every unit port carries 500 ps of delay, and only the whole-block run does. The reset release from the synchronizer to the units is timed in no run, because the whole-block synthesis keeps the reset exceptions and the layouts are of single units (`doc/synthesis.rst`).
- Hold slack after synthesis is -2.3 ps in both whole-block builds, on flops that drive macro pins directly, and is left to the hold repair after clock tree synthesis (`doc/synthesis.rst`).
- The setup margin of `ksv_gather` depends on how synthesis buffers the write address of the witness-cache data RAM, because it drives 64 macros (`doc/ksv_gather.rst`).
- The RAM macro models hold read data between reads and return old data on a read of the address being written, which the fake macros' Liberty files do not state (`doc/synthesis.rst`).
- The `ksv_mont` layout at 32 bits has one piece in its final add, so no layout holds the carry select between pieces, which is simulated at 96 bits (`doc/ksv_mont.rst`).
- The layout configurations run only in unit testbenches and only at the sizes they use, because the layouts are of single units (`doc/layout.rst`).
- The gate-level reset test holds every input idle, so it finds a flop without reset only where the flop's input depends on unknown state (`doc/verification.rst`).
- Three size stops cannot fire from a parameter alone: the latency check of `ksv_ntt_bfly` compares package constants and is fired on a copy of `ksv_ntt_pkg`, the log_n check of `ksv_ntt_seq` fires only beside the pass-count check, and the latency half of the `ksv_small` check compares two constants (`doc/verification.rst`).
- The Verilator top-level test of `make gl` has never run on a whole-block netlist, because it ran out of the machine's 24 GB on an earlier netlist, so `make gl` runs it only with `GL_ARGS=--verilator`.
- The two-state cell models that `make gl` writes for Verilator have run only on a stand-in netlist, and the clock-gate cells have none, because the Verilator check has not run on a whole-block netlist (`doc/verification.rst`).
- The cell rewrite of the Icarus checks was proven equal to the netlist only once, on a unit netlist, because every run compares the cell types but not the wiring (`doc/verification.rst`).
- The full-build gate-level compile cannot run beside a whole-block synthesis at its timing step, because it needs about 15 GiB (`doc/verification.rst`).
- The top-level tests check `CYCLES` only within bounds, because neither the third cycle after the job leaves the job queue, where the count begins, nor the cycle of its record write is seen at the ports.
- `OUT_STALLS` and the sum `CACHE_HITS + CACHE_MERGES + WIT_READS = CACHE_LOOKUPS` are not checked for a job with a successor already queued, because the counters are cleared at the end of the cycle after the next job leaves the job queue (`doc/verification.rst`).
- A job of 2^32 - 1 rows runs in a test only when an abort or an error ends it early, because the reference model computes every row.
- The drain check cannot see the cycle of a record, so a late beat of a finished job is caught only if the next job reads first or the beat comes after the rise of `irq_o` (`doc/verification.rst`).
- The sweeps of `top_*_iface_irq_race` and `top_*_iface_flush_edge` take their timing from one calibration run at fixed latency, so they check the order of the outcomes and one kept cause rather than fixed cycles.
- The `_LO`/`_HI` counter shadow across a carry is tested only in the `ksv_regs` unit testbench, because it needs a forced counter value.
- Structure arrays across 2^64 and entry indices of 2^61 or more are tested only in the `ksv_struct` unit testbench, so the other units never see the rows of such a job (`doc/ksv_struct.rst`).
- The memory model accepts a 32-byte witness read for any column that a table entry names, because the ports do not show which coefficient lookups missed (`doc/verification.rst`).
- The top-level tests `top_*_dr2_kill_waiter` cannot build a waiter below its primary's row, because entries now reach `ksv_gather` in row order, so only a unit test and the `gather_msg` model cover it (`doc/design_review.rst`).
- In `top_*_coef_miss_stress` only two of the three jobs hold the failing fill beat until all 256 witness reads are outstanding, because job 3 fails a fill among rows of mostly table coefficients instead (`doc/design_review.rst`).
- Three proofs of `make formal` are bounded (depth 12, 12 and 14), and with the witness cache that depth reaches neither a woken dispatch nor a reused fill number (`doc/formal.rst`).
- The wait bound of the fill checks bound into the top-level tests is argued, not proved, because `make formal` proves it only at 4 tags without the witness cache (`doc/formal.rst`).
- The release of a complete head row is bounded only over cycles without a product add, because a product add has priority over a merge (`doc/formal.rst`).
- The formal tag harness runs the witness cache at four lines, because `ksv_gather_return` does not elaborate with two (`doc/formal.rst`).
- The cycle-by-cycle Murphi model of the cache lookup covers one path and one line, because a copy with four entries did not finish within ten minutes (`doc/models.rst`).
- The replay of the fill model's reuse counterexample sees a fill register freed early only through the `p_free_rule` assertion, because such a free changes no output (`doc/models.rst`).
- Two mutants are waived (m11, m19), m20 is shown equivalent by a SymbiYosys proof rather than by eqy, and m15 and m24 were drawn a second time because their first lines left with the miss buffer (`doc/mutants.rst`).
- After a kill, `ksv_struct` keeps reading entries up to the last checked row only for a `kill_row` above the row being emitted, which no unit of the block reports (`doc/ksv_struct.rst`).
- A tag discarded for a failed fill still takes a `ksv_mont` dispatch slot, which delays that path by two cycles per tag, and woken tags leave in round-robin tag order rather than in return order (`doc/ksv_gather.rst`).
- With several slots waiting to merge, `ksv_acc` merges only every other cycle, because the next candidate is chosen before the lane bits of the last merge are updated (`doc/ksv_acc.rst`).
- The top-level testbench keeps its tasks out of line with Verilator's IMPURE warning off, and that this simulates correctly rests on unchanged suite results, not on the tool's documentation (`doc/verification.rst`).
- Verible's formatter leaves 15 lines of `rtl/` over 100 columns and its `--verify` exits 0 on a syntax error, so `make lint` runs it file by file and fails on any message (`doc/verification.rst`).
- The CPU time of a clean `make ci` over two cores is about 103 minutes, inside the 2-hour limit but not well inside it, and no 2-core run was made on this tree, because the NTT engine's tests, mutants and proofs added about 30 CPU minutes and the savings found without weakening a check were about 14 (`doc/verification.rst`).
- The NTT engine has no gate-level test at its shipped configuration, because its netlist of 4.7 million cells would need about twice the 15 GiB that the full SpMV build's gate-level compile took at 2.4 million, so `make gl BUILD=ntt_test` checks the test configuration, with one single-pass case and no bus errors or back-pressure (`doc/verification.rst`).
- The hold repair puts the buffers of the short paths from an input on the segments they share with the long ones, up to 53 on one path of `ksv_coef`, and three units hold more than 40,000 instances after it although each synthesizes below 40,000 cells: `ksv_struct` (55,999), `ksv_acc` (49,016) and `ksv_gather` (40,769) (`doc/layout.rst`).
- No NTT unit has passed `make pnr`, because none of the four small units has been laid out with the present constraints, as the machine runs one detailed router at a time and the SpMV runs have held it, and `ksv_ntt_tile`, `ksv_ntt_scale`, `ksv_ntt_twiddle` and `ksv_ntt_bfly` have only proposed reduced configurations, not synthesized (`doc/layout.rst`).
- NTT mutant n01 is shown equivalent by a SymbiYosys proof on the completion FIFO rather than by eqy, because eqy did not finish partitioning `ksv_ntt_regs` in 10 minutes (`doc/mutants.rst`).
- The NTT cover points of single-pass tiles of 2^7 to 2^10 columns and of held scale results are reached only in the `ksv_ntt_bfly` and `ksv_ntt_scale` unit testbenches, because no shipped top-level test has such tiles and the load and store always take scale results (`doc/verification.rst`).
- The NTT top-level testbench cannot see the cycle of an `ADDRESS_RANGE` event, because its burst is never raised, so it ranks the event by the memory order, the bursts raised and the event's earliest cycle, and a case that these leave open fails rather than being predicted, so every address-range case is built with its order fixed (`doc/verification.rst`).
- The NTT pass barrier is checked by BMC at depth 28 only, which reaches the first job up to the barrier load of vector 1 in pass 1, and its progress has no proof (`doc/formal.rst`).
- The job and completion queues of `ksv_ntt_regs` are proved at `JobDepth` 2 only, with the job RAM in flops, so the macro RAM of the shipped depth is checked only by the checker bound into the simulations (`doc/formal.rst`).
- The sequencer's unit test does not check `perf_tile_wait_o` while an abandoned tile may still be in the lanes, and the scale unit's output FIFO depth is measured but not checked, because the unit notes state neither (`doc/verification.rst`).
- The NTT top-level tests check `CYCLES` exactly only for bad descriptors and for jobs pushed to an idle engine, and `TILE_WAITS` exactly only for a bad descriptor, because the start and record cycles of other jobs are not seen at the ports (`doc/verification.rst`).
- The NTT counters' `_LO`/`_HI` capture has no test, because no NTT test counts to 2^32, and the rule that `rready` is low only while the engine cannot take a beat has none, because the condition is not seen at the ports (`doc/verification.rst`).
- No top-level test runs a three- or four-pass transform in the shipped configuration, because one job of 2^23 elements takes about 50 million cycles, so those splits run only in the sequencer and twiddle unit tests (`doc/verification.rst`).
- The shipped-size sequencer test skips k = 27 and 29 to 31 and runs k = 28 and 32 only up to an abort, and the lane and twiddle tests at `TileLog` 12 run a sample of tiles and shapes, to keep CI inside its time (`doc/verification.rst`).
- Passes whose segments are two or four elements long (k = 19 to 22 and 28 to 32 in the shipped configuration) read and write below the compute rate at high latency, because the port keeps at most 64 one- or two-beat bursts in flight (`doc/ntt_microarchitecture.rst`).
- Each factor tile of the twiddle unit starts after a gap of about 310 cycles at 256 bits, and the root derivation at a job's start takes the multiplier for up to about 1,500 cycles (k = 32), also for a single pass (`doc/ntt_microarchitecture.rst`).
- The MSM engine on BLS12-381 G1 with bucket accumulation, usable alone, which the requirements ask for, is not built.
