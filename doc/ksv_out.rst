ksv_out design notes
====================

``ksv_out`` takes released rows from ``ksv_acc`` and sends Az, Bz and Cz on
three AXI4-Stream managers. In the full build it also runs the
satisfiability checker on every row of a job with ``check_en`` set.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - file
     - contents
   * - ``ksv_out.sv``
     - shared admission, TLAST, idle and the stall event
   * - ``ksv_out_stream.sv``
     - one stream: RAM buffer, read issue and output slice
   * - ``ksv_out_check.sv``
     - the checker with its own ``ksv_mont``

Admission
---------

A row is written into all three stream buffers in the cycle of its
handshake, and that cycle is when the row is released in the sense of the
abort rule. ``row_room_o`` is high only when every stream holds fewer than
``Cfg.OutDepth`` rows and, for a checked job, the checker input RAM has a
free entry. It is computed from flops only.

The pair is a push with a room signal. ``ksv_acc`` raises ``row_push_i``
only while ``row_room_o`` is high, so every push is taken in its cycle, and
an assertion checks it. This is not an AXI4-Stream handshake. It lets ``ksv_acc`` drop the rows it still holds
on an abort, so with every stream held the last row released is row 31 and
an abort reports row 32.

TLAST is set when the row equals ``num_rows - 1``, which is registered at
``job_start_i``. Because ``ksv_acc`` never releases a row at or above
``kill_row``, a job that ends early sends no TLAST, and nothing else is
needed for that rule.

Streams
-------

Each stream keeps its rows (``Cfg.ElemWidth`` bits of data, the 32-bit row
and TLAST, 289 bits in the full and lite builds) in a ``ksv_ram_1r1w`` of
``Cfg.OutDepth`` entries. A read is issued when the RAM
is not empty and the two-entry ``ksv_reg_slice`` behind it will have room,
counting the row that leaves in this cycle. TDATA, TUSER, TLAST and TVALID
come straight from the slice flops, so TVALID never depends on TREADY in
the same cycle and the outputs hold while TREADY is low. The row count of
a stream covers the RAM, the read in flight and the slice. A stream can
therefore run exactly ``Cfg.OutDepth`` rows ahead of another, and a stream
that is held stops admission once it holds that many rows.

The ports are 256 bits wide in every build, as the specification gives
them. At a reduced ``Cfg.ElemWidth`` only the low ``Cfg.ElemWidth`` bits of
Az, Bz and Cz are taken from ``row_i`` and buffered, the bits above them are
ignored, and TDATA above them is driven to zero. The checker likewise takes
only the low bits.

A row reaches TVALID three cycles after its admission, and each stream
sends one row per cycle while TREADY is high. ``perf_out_stall_o`` is high
in every cycle in which a stream has TVALID high and TREADY low.
``idle_o`` is high when all three streams hold no row and the checker holds
no row.

Checker
-------

The checker is generated only when ``Cfg.SatChecker`` is set. Otherwise
``check_o`` is 0 and the checker never holds back admission.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - stage
     - action
   * - input RAM
     - 16 rows of row number and three elements (800 bits each), written at
       admission. A read is issued at most every second cycle, and only
       while fewer than 40 rows are between the read and the compare.
   * - stage 1
     - the RAM output is held. ``p - Cz`` is computed in 64-bit pieces,
       for both values of the incoming borrow
   * - stage 2
     - the borrow chain selects the pieces. ``ksv_mont`` takes Az, Bz and
       the addend, and the row and its expected value are written to the
       retire RAM
   * - retire RAM
     - 40 entries of row and expected value (288 bits), read when the
       product leaves the multiplier
   * - compare
     - the product is compared with the expected value. The first failure
       of the job is kept in ``check_o``

.. list-table::
   :header-rows: 1
   :widths: 20 25 20 35

   * - domain
     - addend
     - expected
     - a satisfied row gives
   * - Montgomery
     - 0
     - Cz
     - Az * Bz * R^-1 = Cz
   * - standard
     - p - Cz, or 0 for Cz = 0
     - 0
     - (Az * Bz - Cz) * R^-1 = 0

The multiplier takes one pair every two cycles and never stalls, so the
checker runs at one row per two cycles. Rows are checked in release order,
and the first failure found is the lowest failing row. ``check_o`` is
cleared at ``job_start_i``. The checker is idle when its input RAM is empty
and no row is between the read and the compare, so a job that is killed, or
has N = 0, ends as soon as the released rows are checked. The multiplier
carries the retire RAM pointer as its metadata, and an assertion checks
that products come back in order.

The retire depth covers the 64-cycle latency limit of ``ksv_mont`` at one
row per two cycles. The current multiplier has a latency of 36 cycles, so
about 20 rows are in flight at the full rate.

Every element register, the input RAM and the retire RAM are
``Cfg.ElemWidth`` bits wide per element. At a reduced width the two RAMs
would shrink to 4,096 bits or less, where ``ksv_ram_1r1w`` builds them from
flops, so their depth is doubled until they are larger and stay in macros
as in the full build. At ``ElemWidth`` 32 the input RAM is 64 rows of 128
bits and the retire RAM 80 entries of 64 bits. The deeper input RAM only
lets more rows wait for the checker, and the retire RAM already holds more
entries than rows can be in flight, so neither changes a result.

Verification
------------

``dv/unit/ksv_out`` drives rows and three sinks from the testbench. Expected
values come from wide-integer arithmetic in the testbench: the rows are
built from random a and b below p, with Cz = a * b mod p (or its Montgomery
form) and chosen rows given a wrong Cz. Built with ``TB_LAYOUT`` it places
``ksv_out_pnr`` (``OutDepth`` 64, ``ElemWidth`` 32) and runs the cases below
with 64 in place of 32, moduli below 2^31 and R = 2^32 (the ``out_layout_``
tests). There the expected TDATA is the low 32 bits of each element with
zeros above. ``random`` adds a job without the check whose rows are random
in all 256 bits, and a checked job in each domain whose rows are random
above bit 31 and hold 5% failing rows, so that the upper bits must be
dropped by the streams and ignored by the checker. ``check_moduli`` runs
the check cases on six random odd moduli of 2 to 31 bits.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - case
     - checks
   * - ``random``
     - order, TDATA, TUSER and TLAST under random valid and ready, the stall
       event count, both domains
   * - ``hold``
     - one stream held stops all three after 32 rows, a stream runs exactly
       32 rows ahead (a job of 100 rows, three times the depth plus 4)
   * - ``check_mont``, ``check_std``, ``check_small``
     - passing and failing rows, failure on the first and on the last row,
       checker off, a 255-bit and a 64-bit modulus
   * - ``killed``
     - 120 of 500 rows released, no rows, N = 0: no TLAST, the checker
       finishes
   * - ``abort``
     - every stream held: exactly 32 rows taken, ready low, then the source
       stops as an aborted ``ksv_acc`` does and rows 0 to 31 leave with no
       TLAST and are checked. Then all 40 rows (the depth plus 8) of a job
       taken with the streams held part of the time, so TLAST is on row 39
   * - ``rate``, ``rate_check``
     - one row per cycle without the checker, one per two cycles with it

The source pushes a row only while ``row_room_o`` is high and may take an
offer back in the next cycle, as ``ksv_acc`` does. Every cycle the testbench
also checks that TVALID does not change when
TREADY changes within the cycle, that a stalled transfer holds, and that
``idle_o`` is low while any row is still in a stream.
