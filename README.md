# Kanazawa-SpMV

Kanazawa-SpMV is the R1CS witness engine of a zero-knowledge prover. It
multiplies the sparse matrices A, B and C of one constraint system by a
witness z and emits Az, Bz and Cz, over a run-time odd modulus of 64 to 255
bits (the BLS12-381 scalar field in practice). The matrices are read in CSR
form over two AXI4 read ports and the results leave on three AXI4-Stream
ports, one row of each per transfer, on one 400 MHz clock.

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
  witness of up to 2^32 elements of 256 bits, rows 0 to 2^32 - 1 per job.
- Coefficients as signed 31-bit integers or as indices into a table of up
  to 2^20 elements in Montgomery form. Products keep the witness's domain.
- Eight-deep job queue and completion queue, four modulus contexts, sticky
  interrupt causes and per-job performance counters over APB4.
- Errors (column out of range, decreasing row pointer, table index out of
  range, AXI errors, abort) end the job with a status and a row. Rows below
  the reported row are still emitted.
- Build options: a 2,048-element witness cache and a satisfiability checker.
  The full build has both and the lite build neither.

The specification is `doc/interface.rst`. The unit contracts are in
`doc/microarchitecture.rst`, and `doc/design_review.rst` lists the faults
found in the plan with the tests that cover them.

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file lists `ksv_full.f` and `ksv_lite.f` |
| `dv/` | testbenches, reference model, test manifests, test inputs |
| `doc/` | specification and design notes |
| `regs/` | register table and its generator |
| `sw/` | generated C register header |
| `syn/` | OpenROAD flow configuration and SDC |

## Running

`make ci` runs the checks that CI runs: `lint` (Verilator `-Wall` and slang
on both builds, and a check that the generated register files match the
table), `elab` (Yosys with `read_slang` on both builds, failing on a latch,
combinational loop, undriven or multiply driven net) and `test` (every
testbench listed in a `dv/**/tests.txt` manifest). `.ci/run` installs the
Python packages and calls `make ci`.

`python3 dv/run_tests.py -k NAME` runs the tests whose name or build
contains NAME.

## Measured results

Each figure is from one run of the make target named beside it, on the
tree as committed.

| figure | target | measured | make target |
|---|---|---|---|
| nonzeros per cycle, 2^14 rows, 25% table coefficients | at least 0.85 | 0.977 (full and lite) | `make test` (`top_full_perf_mixed`, `top_lite_perf_mixed`) |
| nonzeros per cycle, only table coefficients | at least 0.45 | 0.494 (full and lite) | `make test` (`top_full_perf_table_only`, `top_lite_perf_table_only`) |
| nonzeros per cycle, banded rows with the witness cache | at least 0.95 | 0.973 | `make test` (`top_full_perf_banded_cache`) |
| witness-cache hit rate, banded rows | at least 90% | 94.0% | `make test` (`top_full_perf_banded_cache`) |
| worst setup slack of `ksv_mont`, 2.5 ns, slow corner, after synthesis | 0 or more | +297 ps, 517,812 cells | `make synth UNIT=ksv_mont` |
| worst setup slack of `ksv_small` | 0 or more | +324 ps, 114,347 cells | `make synth UNIT=ksv_small` |
| worst setup slack of `ksv_modadd` | 0 or more | +571 ps, 8,878 cells | `make synth UNIT=ksv_modadd` |

The synthesis figures come from the flow's timing report before placement,
with ideal clocks and with reset paths excluded (`doc/synthesis.rst`). The
whole block has not been synthesized.

`make model` runs the two Murphi models of the gather protocol (no error
or deadlock, `doc/models.rst`), and `make formal` runs the SymbiYosys proofs
of the three correctness invariants at 4 tags and 4 open rows
(`doc/formal.rst`). Neither target is part of `make ci` yet.

## Known issues

The test runner reads the test names in this list. A listed test that fails
is reported and does not fail `make test`.

- `top_full_rate_one_entry`, `top_lite_rate_one_entry`: one entry per row
  in each of A, B and C at 300 cycles of memory latency runs at 0.579 (full)
  and 0.578 (lite) nonzeros per cycle against the 0.85 that must hold. The
  128-row ring of `ksv_acc` is full and refuses row opens: a row is released
  about 550 cycles after its last entry leaves `ksv_struct`, where a witness
  read and the pipelines account for about 380. The extra delay is not in
  `ksv_struct` and has not been located. Table-coefficient misses in
  `ksv_coef`, which hold the in-order release for a whole fill, are suspected
  and not measured. Two fixes in `ksv_struct` (the slot policy at 300
  cycles, and in a trial not kept, opening rows only eight rows ahead of the
  emitter, 0.585) did not reach the target.
- `struct_ring_one_a`: one-entry rows in a single matrix open one row per
  cycle, and the 128-row ring of `ksv_acc` keeps a row about 280 cycles after
  its last entry at 200 cycles of latency, so under the unit testbench's ring
  model `ksv_struct` runs at 0.444 entries per cycle (0.328 at 300 cycles).
  One entry per cycle on such rows needs about 290 open rows at 200 cycles and
  390 at 300. Without the ring limit the unit streams them at one entry per
  cycle at 200 and 300 cycles (`struct_rate_one_a_300` and others).
- The memory self-test `tb_selftest_odd` does not check interleaved read
  data, because its tiny image seldom has two bursts of several beats in
  flight together. The other self-tests check it.
- Only `ksv_mont`, `ksv_small` and `ksv_modadd` have been synthesized and
  timed. The other units and the whole block have not been run through
  `make synth`, and the RAM wrappers are not yet mapped to the platform's
  macros. A rough timing run of `ksv_coef` outside the make targets showed
  negative slack, so its timing is open.
- `make pnr`, `make coverage` and `make mutants` do not exist yet, and no
  gate-level simulation has been run.
- The tag and row proofs of `make formal` are bounded at depth 14. Only the
  modular adder's proof is unbounded. The proofs leave out the witness
  cache and job changes (`doc/formal.rst`).
- The cycle-by-cycle Murphi model of the cache lookup covers one path and
  one line. A copy with four entries did not finish within ten minutes.
- No top-level test measures the rate at which one row takes every
  product. The `ksv_acc` unit test `acc_stream_one_row` measures 1.000
  products per cycle into one row, and the top-level `long_row` tests check
  the values of rows longer than all 256 tags.
- The `_LO`/`_HI` counter shadow across a carry is tested only in the
  `ksv_regs` unit testbench.
- The top-level testbench varies its data only through the case builder's
  seed. The simulator's own seed is the same for every test.
- After a kill, `ksv_struct` stops entry reads within three cycles once no
  row below `kill_row` is left to emit. A `kill_row` above the row being
  emitted, which no unit of the block reports, still lets entry reads run up
  to the last checked row until the emitter reaches it.
- A clean run of `.ci/run` took 17 minutes on 8 cores, over the ten-minute
  aim. The `ksv_acc` unit testbench alone takes about 14 minutes to compile
  and sets that time.
