Formal proofs
=============

We check the three correctness invariants of the engine with SymbiYosys at
reduced sizes: 4 gather tags, 4 open rows and an 8-bit or 16-bit element. Each
proof has a harness in ``formal/`` that instantiates the unit with a reduced
``ksv_cfg_t``, constrains the inputs to the unit's contract with ``assume``,
keeps shadow state and checks the invariant with immediate assertions.
``make formal`` runs every proof into ``build/formal/`` and prints one line per
run with its engine and depth. The target fails when a proof fails, is left
undecided, or a tool is missing.

Yosys reads the harnesses through ``read_slang``, so every property is written
as an immediate assertion in a clocked block. The same properties are written
as concurrent SVA in the harness for Verilator. The tag and row harnesses run
under random stimulus that obeys their assumptions in the ``fv_tags_random``
and ``fv_rows_random`` tests of ``make test``, with the harness assumptions
checked as assertions. The concurrent form of the modulus invariant of the
adder is ``p_sum_below_modulus`` in ``ksv_modadd``, which its unit tests run.
The accumulator also carries ``p_rows_in_order`` of its own.

Harnesses
---------

.. list-table::
   :header-rows: 1

   * - harness
     - unit and size
     - shadow state
   * - ``ksv_fv_tags``
     - ``ksv_gather`` without the witness cache, 4 tags
     - per tag: owned (allocation to dispatch or discard), in flight (AR to
       R), returned (R to dispatch or discard)
   * - ``ksv_fv_rows``
     - ``ksv_acc`` with 4 open rows, 4 lanes and 8-bit sums
     - rows opened and emitted, counts owed per slot and matrix, closed
       flags, intake occupancy
   * - ``ksv_fv_modadd``
     - ``ksv_modadd`` at ``Width`` 8 and 16
     - the reduced sum and the metadata, two cycles deep

The tag harness takes the allocation and done strobes of ``ksv_gather_tags``
by hierarchical reference (``u_gather.u_tags``), because ``ksv_gather`` has no
port that shows a discarded entry. A rename of those ports breaks the harness.

Properties and results
----------------------

The run times are those of one ``make formal`` on one core. The cover runs
take 6 s (tags), 29 s (rows) and under 1 s (adder).

.. list-table::
   :header-rows: 1

   * - property
     - harness
     - engine
     - depth
     - result
     - time
   * - A tag is allocated only when free, is read once, and is dispatched
       or discarded once, after its own return. The two dispatchers never
       name the same tag, and an idle gather owns no tag.
     - ``ksv_fv_tags``
     - smtbmc yices
     - 14
     - pass
     - 33 s
   * - Rows leave in order from 0, each once, only after they were opened,
       and below the job's row count and kill row. Az, Bz and Cz are below
       the modulus.
     - ``ksv_fv_rows``
     - smtbmc yices
     - 14
     - pass
     - 136 s
   * - Every sum equals (a + b) mod p and is below p, and the metadata
       follows it, at ``Width`` 8.
     - ``ksv_fv_modadd``
     - abc pdr
     - unbounded
     - pass
     - 2 s
   * - The same at ``Width`` 16.
     - ``ksv_fv_modadd``
     - smtbmc yices, k-induction
     - unbounded (induction, depth 6)
     - pass
     - 1 s

Each harness also has a cover run, which must reach every cover point:

- ``ksv_fv_tags``: all 4 tags in flight at once, both dispatchers done in
  one cycle, an AR issued with the whole pool owned.
- ``ksv_fv_rows``: row 4 emitted, so the ring has wrapped, a row emitted with
  nonzero Az and Bz, a full ring taking a product from both paths.
- ``ksv_fv_modadd``: a sum of p - 1 at the largest modulus, and a sum that
  wraps to zero.

The tag and row invariants are bounded. k-induction of the tag harness at
k = 12 fails on unreachable states, and abc pdr ran for ten minutes on the
tag harness without converging. We have not tried pdr on the row harness.
A clocked immediate assertion is checked on the step before the last, so a
run of depth N checks steps 0 to N - 2. The first row with products leaves
at step 12, so the row proof at depth 14 sees only the first such rows. Step
14 of the row proof had not finished after more than two minutes, which is
why the depth stops there.

Assumptions and what is left out
--------------------------------

- The tag proof runs without the witness cache, so every entry has its own
  read. Hits, merges and waiter counts of the full build are not covered.
- The tag harness narrows rows to 2 bits, columns and the witness length to
  3 bits and kill rows to 3 bits, and ties the coefficient and read data to
  zero. Kills, range errors and SLVERR or DECERR returns are left free.
- The environment returns R only for IDs in flight, one beat each, and
  returns a credit only for a product it holds. Entries hold while stalled.
- The row proof sends opens in row order below the job's row count, counts
  only for open, unclosed slots of the ring, products only against counts
  already sent, and at most as many products as each intake holds. Values
  are below an odd modulus of at least 3, and the modulus, row count and
  kill row are constant. Abort and output backpressure are free.
- Both proofs start from reset with ``job_start_i`` low, so the change from
  one job to the next is not covered. Reset under traffic is not covered.
- The row proof checks order and range of the outputs, not that each sum
  equals the sum of its products.
- No bounded liveness property is proved. A return-to-dispatch bound needs a
  depth beyond what BMC reaches on the tag harness in the CI budget.

Planted faults
--------------

To confirm that each proof can fail, we applied one one-line fault at a time
to a scratch copy of the RTL under ``build/formal/`` and reran the proof.

.. list-table::
   :header-rows: 1

   * - unit
     - fault
     - result
   * - ``ksv_gather_tags``
     - ``own_done_q[i]`` removed from the release rule, so a tag returns to
       the pool before its own entry is done
     - BMC fails at step 7 in 3 s, on the check that a tag is allocated
       only when free
   * - ``ksv_acc_rows``
     - the head advances by 2 on a release
     - BMC at depth 12 fails at step 8 in 5 s, on the row order check
   * - ``ksv_modadd``
     - the +1 of the two's complement of p dropped from the carry row
       (``{csa_majority, 1'b0}``)
     - the Width 16 proof fails at step 4, on the check that the sum
       equals (a + b) mod p

A first try on ``ksv_modadd``, selecting on bit ``SignBit - 1`` instead of
the sign bit, passed. The two bits are equal for every operand below the
modulus, so that fault is equivalent.
