Interface specification
=======================

Kanazawa-SpMV computes Az, Bz and Cz for one R1CS instance per job. Software
describes the three CSR matrices, the witness, a coefficient table and a
modulus context over APB4 and pushes the job into a queue. The engine reads
the matrices, the table and the witness over two AXI4 read ports and emits
row i of Az, Bz and Cz on three AXI4-Stream ports, in row order. Every
output element is reduced modulo the job's modulus p. When the job is done
the engine writes a completion record that software pops.

The block has one clock and one reset. All arithmetic is modulo an odd p of
64 to 255 bits chosen per job, with R = 2^256 for every modulus. The NTT
engine, a separate block in the same repository, has its own specification
in ``doc/ntt_interface.rst``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - port
     - direction
     - function
   * - ``clk_i``
     - in
     - clock, 400 MHz
   * - ``rst_ni``
     - in
     - asynchronous active-low reset, released inside the block through a
       two-stage synchronizer
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - APB4 subordinate: ``paddr`` (12 bits), ``pprot``, ``psel``,
       ``penable``, ``pwrite``, ``pwdata`` (32 bits), ``pstrb``, ``prdata``,
       ``pready``, ``pslverr``
   * - ``irq_o``
     - out
     - level interrupt, high while an enabled cause is pending
   * - ``axi0_req_o``, ``axi0_rsp_i``
     - out, in
     - AXI4 read manager 0: row pointers, entries and table elements.
       AR (``id`` 8 bits, ``addr`` 64 bits, ``len``, ``size``, ``burst``,
       ``cache``, ``prot``) and R (``id``, ``data`` 512 bits, ``resp``,
       ``last``)
   * - ``axi1_req_o``, ``axi1_rsp_i``
     - out, in
     - AXI4 read manager 1: witness elements, same signals as port 0
   * - ``axis_a_req_o``, ``axis_a_rsp_i``
     - out, in
     - AXI4-Stream manager for Az: ``tdata`` (256 bits), ``tuser``
       (32 bits), ``tlast``, ``tvalid``, ``tready``
   * - ``axis_b_req_o``, ``axis_b_rsp_i``
     - out, in
     - the same for Bz
   * - ``axis_c_req_o``, ``axis_c_rsp_i``
     - out, in
     - the same for Cz

The bus signals are grouped in the request and response structs of
``ksv_pkg`` (``apb_req_t``, ``apb_rsp_t``, ``axi_rd_req_t``,
``axi_rd_rsp_t``, ``axis_req_t``, ``axis_rsp_t``), which ``ksv_top`` takes
as type parameters. ``ksv_top_syn`` gives the same ports flat.

Two builds are shipped. The full build has the witness cache and the
satisfiability checker, and the lite build has neither. Register ``CAPS``
tells which build is present. The builds differ at the ports in ``CAPS``,
the checker result, the cache counters, the size and number of the witness
reads on port 1 (and so ``WIT_READS``) and in timing. The output streams
and every status are identical.

Memory formats
--------------

Every multi-byte value is little-endian.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - item
     - format
   * - row pointer
     - 64-bit unsigned entry index. Pointer r of a matrix is at
       ``ptr_base + 8 * r``. Row r holds entries ``ptr[r]`` to
       ``ptr[r+1] - 1``. A job of N rows reads N + 1 pointers per matrix.
       ``ptr[0]`` need not be 0.
   * - entry
     - 8 bytes at ``entry_base + 8 * index``. Bytes 0 to 3 hold the column
       index, bytes 4 to 7 the coefficient word.
   * - coefficient word
     - Bit 31 clear: bits 30:0 are a signed 31-bit integer s (-2^30 to
       2^30 - 1). Bit 31 set: bits 30:0 are an unsigned table index t.
   * - element
     - 256 bits. Witness element c is at ``witness_base + 32 * c``. Table
       element t is at ``table_base + 32 * t``.

Alignment is a precondition. ``ptr_base`` and ``entry_base`` must be 8-byte
aligned, ``table_base`` 32-byte aligned and ``witness_base`` 64-byte aligned,
so that witness elements 2k and 2k + 1 share one 64-byte beat. The engine
ignores the address bits below these alignments.

Table elements must be stored in Montgomery form (t * R mod p) and witness
elements in the domain chosen for the job. Every table and witness element
must be below p. The engine does not check this, and results for elements at
or above p are undefined.

Results
-------

For each row r below N and each matrix M in A, B and C the engine emits

    Mz[r] = sum over the entries (c, k) of row r of product(k, z[c]) mod p

where z[c] is witness element c and the product of a coefficient k with an
element w is:

- for a small coefficient s: ``s * w mod p``, in the range 0 to p - 1, so
  -1 times a zero element gives 0;
- for a table coefficient t: ``table[t] * w * R^-1 mod p``. With table[t] in
  Montgomery form this is the plain product of the coefficient with w, so
  the result keeps the witness's domain.

A row with no entry in a matrix gives 0 in that matrix. Entries of one row
may repeat a column, and each is added. The sums are exact modulo p, so the
order in which the engine adds them is not visible.

Jobs
----

A job is described by a descriptor and names one of the modulus contexts.
``CAPS.NUM_CONTEXTS`` gives their number, which is 4 in both shipped builds.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - descriptor field
     - meaning
   * - ``ptr_base``, ``entry_base`` of A, B and C
     - the three CSR matrices
   * - ``witness_base``, ``witness_len``
     - the witness and its length in elements (0 to 2^32)
   * - ``num_rows``
     - N, the row count (0 to 2^32 - 1). Rows 0 to N - 1 are computed.
   * - ``table_base``, ``table_len``
     - the coefficient table and its length in elements (0 to 2^20)
   * - ``context``
     - modulus context, below ``CAPS.NUM_CONTEXTS``
   * - ``mont_domain``
     - 1 when the witness is in Montgomery form. Only the checker uses it.
   * - ``check_en``
     - enables the satisfiability checker for the job (full build)
   * - ``job_id``
     - 16-bit tag copied into the completion record

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - context field
     - meaning
   * - ``modulus``
     - p, odd, 64 to 255 bits (bit 255 clear)
   * - ``mont_ninv``
     - -p^-1 mod 2^64
   * - ``barrett_mu``
     - floor(2^(n+32) / p), a 33-bit value
   * - ``nbits``
     - n, the bit length of p (64 to 255)

Software computes all four context values. A context whose values disagree
with each other gives undefined results.

Job sequencing
--------------

1. Software writes the staging descriptor registers and then writes
   ``JOB_PUSH``. The descriptor is copied into the job queue (8 entries) and
   the staging registers keep their values, so the next job needs only the
   fields that change.
2. A job leaves the job queue in any cycle in which ``STATUS.BUSY`` is 0,
   ``CTRL.ENABLE`` is set, the job queue is not empty and the completion
   queue (8 records) has room for the record the job will write. The
   descriptor and its context are copied into job registers that stay
   constant for the whole job. Context registers can therefore not change a
   job once it is queued (see the refusal rule below).
3. The witness-cache and coefficient-cache contents and the open-row state
   are cleared in the third cycle after the job leaves the job queue. The
   performance counters are cleared as given in "Performance counters".
4. The engine computes rows 0 to N - 1 and emits them in order.
5. The job ends when every row that will be emitted has left on all three
   streams, the checker (when enabled) has checked every such row, and no
   read is outstanding on either port. The completion record is then
   written and ``IRQ_STATUS.DONE`` is set.
6. The next job can leave the job queue in the cycle after the record is
   written.

Jobs run one at a time in push order. ``STATUS.BUSY`` is 1 from the cycle
after a job leaves the job queue through the cycle its completion record is
written. A job with N = 0 reads nothing, emits nothing and writes its record
with status OK 15 cycles after it leaves the job queue.

Completion record
~~~~~~~~~~~~~~~~~

The head of the completion queue is visible at ``CMP_INFO``, ``CMP_ROW`` and
``CMP_CHECK_ROW``. A write to ``CMP_POP`` removes it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - meaning
   * - ``JOB_ID``
     - the descriptor's job id
   * - ``STATUS``
     - 0 (OK) or the code of the error that ended the job
   * - ``VALID``
     - the completion queue is not empty, so the other fields are a record
   * - ``CHECK_EN``
     - the checker ran for this job
   * - ``CHECK_FAIL``
     - the checker found at least one failing row
   * - ``ROW``
     - the reported row of the error, 0 for status OK
   * - ``CHECK_ROW``
     - the first failing row, 0 when ``CHECK_FAIL`` is clear

Output streams
--------------

- Row r of a job leaves as one transfer on each of the three streams:
  ``tdata`` carries Az[r], Bz[r] or Cz[r] and ``tuser`` carries r.
- Rows leave in order 0, 1, 2 and so on, on each stream.
- ``tlast`` is set on row N - 1, which is emitted only when the job is not
  ended early. A job that ends early (any status other than OK) sends no
  ``tlast``.
- A row enters the three output buffers (32 rows each) in the same cycle.
  Each stream then drains on its own handshake, so one stream can run up to
  32 rows ahead of another. When one buffer is full no row enters any
  buffer, so backpressure on one stream stops all three once its buffer
  fills.
- ``tvalid`` never depends on ``tready`` in the same cycle, and ``tdata``,
  ``tuser`` and ``tlast`` hold while ``tvalid`` is high and ``tready`` low.
- Rows of the next job follow the rows of the previous one on each stream.
  Because a job ends only when its rows have left, the streams are empty
  when its completion record is written.

Errors, kill and drain
----------------------

.. list-table::
   :header-rows: 1
   :widths: 8 28 32 32

   * - code
     - name
     - event
     - reported row
   * - 0
     - OK
     - no error
     - 0
   * - 1
     - ``COLUMN_RANGE``
     - an entry's column is at or above ``witness_len``
     - the entry's row
   * - 2
     - ``POINTER_ORDER``
     - ``ptr[r+1] < ptr[r]`` in any matrix
     - r
   * - 3
     - ``TABLE_RANGE``
     - a table index is at or above ``table_len``
     - the entry's row
   * - 4, 5
     - ``STRUCT_SLVERR``, ``STRUCT_DECERR``
     - SLVERR or DECERR on a beat of row pointers or entries
     - the lowest row that needs data from that beat in the array whose
       read returned the error
   * - 6, 7
     - ``TABLE_SLVERR``, ``TABLE_DECERR``
     - SLVERR or DECERR on a table element read
     - the lowest row among the entries that need that element
   * - 8, 9
     - ``WITNESS_SLVERR``, ``WITNESS_DECERR``
     - SLVERR or DECERR on a witness read
     - the lowest row among the entries that need data from that read
   * - 10
     - ``ABORT``
     - software abort that names the running job
     - the first row not yet released to the output buffers

A row "needs" a pointer beat when it holds ``ptr[r]`` or ``ptr[r+1]``, and
an entry beat when it holds one of the beat's entries. An entry that needs a
table element shares the table read with every other entry that needs that
element while the read is in flight. A witness read serves the entry that
issued it and, with the witness cache, the entries merged into it
(``CACHE_MERGES``).

When an error is found the engine keeps ``kill_row``, the lowest row reported
so far in the job, with its cause. Rows below ``kill_row`` are still computed
and emitted in order, and no row at or above it is emitted. The job ends when
every row below ``kill_row`` has left and every read has returned, because
AXI reads cannot be cancelled, so late data is accepted and dropped. The
status of the record is the cause of the lowest reported row and ``ROW`` is
that row.

- Errors may be found in any order. A report at a lower row than the
  recorded one replaces it, so two errors found in reverse row order end
  with the lower row and its cause.
- When two causes report the same row, the recorded cause is the one found
  first. If both are found in the same cycle the order is free. Tests
  accept either cause for the same row.
- A row that holds an error never leaves, whatever other errors follow.
- Because every error row is at or below every row still to be emitted, the
  rows emitted are exactly rows 0 to ``kill_row - 1``.

The engine drains every read before it writes the completion record, so
data of one job never reaches another.

A report at or above N is ignored. In particular an abort written after
every row has been released leaves the job with status OK.

Abort
~~~~~

An abort is a write to ``CTRL`` with ``ABORT`` set. It names its job in
``CTRL.ABORT_JOB`` of the same write, and it acts only when a job with that
job id is running, from the cycle after it leaves the job queue until its
completion record is written. The job id is compared when the write takes
effect, so an abort meant for a job that has just ended never reaches the
job after it. Software that aborts jobs must give consecutive jobs different
ids.

A row is released when it enters the three output buffers. An abort that
acts reports ``ABORT`` at the first row of the job not yet released. Rows
released before it still leave on the streams, and no later row is emitted.
When every row of the job has already been released, the report is at or
above N and is ignored like any other, so the job finishes with status OK
and row N - 1 carries ``tlast``. A job whose abort is recorded sends no
``tlast``.

When an error has already been reported, the abort's row is at or below it,
so the abort wins only when it is strictly lower. An abort that names no
running job, or is written with no job running, does nothing.

Satisfiability checker
----------------------

In the full build, a job with ``check_en`` set tests every emitted row r for

- ``Az[r] * Bz[r] * R^-1 == Cz[r] (mod p)`` when ``mont_domain`` is 1,
- ``Az[r] * Bz[r] == Cz[r] (mod p)`` when ``mont_domain`` is 0.

The first (lowest) failing row is recorded in ``CHECK_ROW`` with
``CHECK_FAIL`` set, and ``IRQ_STATUS.CHECK_FAIL`` is set when the record is
written. Only emitted rows are checked, so a job that ends early reports on
rows 0 to ``kill_row - 1`` only. In the lite build, and with ``check_en``
clear, ``CHECK_EN`` and ``CHECK_FAIL`` read 0.

Interrupts
----------

``IRQ_STATUS`` holds three sticky causes, set when a completion record is
written and cleared by writing 1. ``irq_o`` is high while any cause is set
whose bit in ``IRQ_ENABLE`` is set. It is driven by a flop, so it follows
``IRQ_STATUS`` and ``IRQ_ENABLE`` one cycle later.

.. list-table::
   :header-rows: 1

   * - cause
     - set when a record is written with
   * - ``DONE``
     - any status
   * - ``ERROR``
     - a status other than OK
   * - ``CHECK_FAIL``
     - ``CHECK_FAIL`` set

Performance counters
--------------------

The counters are 64 bits wide. They are cleared at the end of the cycle
after a job leaves the job queue. They count from the third cycle after the
job leaves the job queue through the cycle of the record write, both
included, and then hold until the next job clears them. A read of a ``_LO``
register captures the upper half into a shadow that the next read of the
same counter's ``_HI`` register returns. A ``_HI`` read with no ``_LO`` read
of that counter since the last ``_HI`` read returns the live upper half.

.. list-table::
   :header-rows: 1

   * - counter
     - counts
   * - ``CYCLES``
     - every cycle in which the counters count
   * - ``NONZEROS``
     - entries read from the matrices and passed on
   * - ``WIT_READS``
     - read requests issued on port 1. In the full build every lookup that
       is neither a hit nor a merge issues one read, so
       ``CACHE_HITS + CACHE_MERGES + WIT_READS = CACHE_LOOKUPS`` for a job
       with status OK
   * - ``CACHE_LOOKUPS``
     - entries with a column in range, in the full build. An entry whose
       coefficient waits for a table read (see ``COEF_MISSES``) is counted
       here and reads its own element (see below), so it is never a hit or
       a merge
   * - ``CACHE_HITS``
     - lookups that found their element in the cache
   * - ``CACHE_MERGES``
     - lookups joined to a read already in flight for their line
   * - ``COEF_LOOKUPS``
     - table-coefficient lookups
   * - ``COEF_MISSES``
     - table lookups that found their element neither in the coefficient
       cache nor in a fill whose data had returned. Such an entry waits for
       a table read, its own or one already in flight, unless that read
       has failed
   * - ``OUT_STALLS``
     - cycles in which at least one stream holds ``tvalid`` high with
       ``tready`` low. Such a cycle counts once however many streams are
       stalled in it, and also when the other streams offer no transfer

The hit rate is ``CACHE_HITS / CACHE_LOOKUPS``. A merged access counts as a
miss. The cache counters read 0 in the lite build.

A table lookup that arrives after the fill of its index has returned, but
before the element is written into the coefficient cache, takes the element
from the fill. It counts as a coefficient hit, carries its coefficient like
any other hit and uses the witness cache.

AXI behaviour
-------------

Port 0 carries structure reads and table reads. Port 1 carries witness
reads. On both ports:

- ``rready`` is high whenever the engine is out of reset, because landing
  space is reserved when a read is issued.
- Every read is ``ARBURST`` INCR with ``ARCACHE`` 0 and ``ARPROT`` 0.
  Read data may return in any order across IDs and interleaved, with beats
  of one ID in order.
- The engine accepts ``resp`` of OKAY and EXOKAY as success, and SLVERR and
  DECERR as errors, on any beat.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - read
     - IDs
     - shape
   * - structure (port 0)
     - 0 to 15
     - ``ARSIZE`` 6 (64 bytes), up to 16 beats, never across a 1 KiB
       boundary, at most 16 in flight. A burst reads only beats that hold
       pointers or entries of the job. Entries are read only up to the
       largest pointer value read so far.
   * - table (port 0)
     - 16 to 31
     - one beat, ``ARSIZE`` 5 (32 bytes) at ``table_base + 32 * t``
   * - witness (port 1)
     - 0 to 255
     - one beat. Without the cache ``ARSIZE`` 5 at ``witness_base + 32 *
       c``. With the cache ``ARSIZE`` 6 at ``witness_base + 64 * (c >> 1)``
       for the line of elements 2k and 2k + 1. ``ARSIZE`` 5 reads one
       element when the other lies at or past ``witness_len``, when the
       element's cache line was busy with a read of other columns at the
       entry's lookup, and for every entry whose coefficient waits for a
       table read. Such a read does not fill the cache.

An element read with ``ARSIZE`` 5 is taken from byte lanes 0 to 31 of the
beat when address bit 5 is clear and 32 to 63 when it is set.

The table read that fetches an entry's coefficient and the witness read of
the same entry are independent. Either can be issued first and either can
return first, and the entry's product waits for both.

The engine never reads an element past ``witness_len`` or ``table_len``,
and never reads a witness element for an entry whose column is out of range.

Registers
---------

The register map below is generated from the register table
``regs/ksv_regs.csv``, which also gives the testbench register package, the
reset-value and hole sweep and the C header ``sw/ksv_regs.h``.

.. include:: registers.rst

Every register is 32 bits wide at a 4-byte aligned offset.

- An access to an address that holds no register returns PSLVERR, reads 0
  and changes nothing.
- A write to an RO register returns PSLVERR and changes nothing.
- A read of a WO register returns 0 without PSLVERR.
- ``PSTRB`` selects the bytes written in RW registers. A write with ``PSTRB``
  of 0 changes nothing, and pushes and pops nothing. The fields of ``CTRL``
  other than ``ABORT_JOB``, and those of ``IRQ_STATUS`` and ``IRQ_ENABLE``,
  lie in byte 0, so their writes need ``PSTRB[0]``.
- A write to an unmapped address or an RO register returns PSLVERR whatever
  ``PSTRB`` holds. The refusals below apply only to writes with a nonzero
  ``PSTRB``.
- A cause of ``IRQ_STATUS`` raised in the cycle of a write that clears it
  stays set.
- ``PPROT`` is ignored, so every access is allowed.
- The subordinate has no wait states, so ``PREADY`` is high in every access
  phase. It decodes each transfer in its setup phase, so a write takes effect
  at the end of the setup phase and ``PRDATA`` and ``PSLVERR`` of the access
  phase come from flops. The host must hold ``PADDR``, ``PWRITE``, ``PWDATA``
  and ``PSTRB`` from the setup phase through the access phase, as APB4
  requires. ``PADDR[1:0]`` is ignored.
- Bits of a register that hold no field read 0 and ignore writes.
- ``CTRL.ABORT`` and ``CTRL.FLUSH`` act on a write of 1 and always read 0.
  ``CTRL.ABORT_JOB`` is taken from the write that sets ``ABORT`` and always
  reads 0. A byte of it whose ``PSTRB`` bit is clear is taken as 0.

Refused requests
~~~~~~~~~~~~~~~~

The following writes return PSLVERR and change nothing:

- ``JOB_PUSH`` while the job queue holds 8 jobs;
- ``JOB_PUSH`` while the staged ``context`` is at or above
  ``CAPS.NUM_CONTEXTS``. The refused job names no context;
- ``CMP_POP`` while the completion queue is empty;
- any register of context k while a queued or running job names context k.
  A job names its context from its push through the cycle its completion
  record is written.

A refusal is decided on the queue state of the setup cycle, so a
``JOB_PUSH`` in the cycle a job leaves a full job queue and a ``CMP_POP`` in
the cycle a record reaches an empty completion queue are refused.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - case
     - outcome
   * - two entries on one witness column, in one row or in different rows
     - each entry gets the element and adds its own product. With the
       witness cache they may share one read.
   * - two entries on one table index
     - each gets the element. They may share one table read.
   * - many entries on one row
     - every product is added. A row may have any number of entries.
   * - ``JOB_PUSH`` with the job queue full
     - refused with PSLVERR, the queue is unchanged
   * - ``JOB_PUSH`` naming a context at or above ``CAPS.NUM_CONTEXTS``
     - refused with PSLVERR, the queue is unchanged. A full queue and such
       a context in one push give one refusal
   * - context write while a queued or running job names the context
     - refused with PSLVERR, the context is unchanged
   * - ``CTRL.FLUSH``
     - every queued job is removed without a completion record. The running
       job is not affected, and neither is a job that leaves the job queue
       in the setup cycle of the flush. A flushed job no longer names its
       context.
   * - ``CTRL.ENABLE`` and ``CTRL.ABORT`` set in one write
     - the abort does not act on a job that leaves the job queue in or
       after the setup cycle of the write
   * - abort while the job is draining after an error
     - the abort is recorded only when its row is below the recorded row,
       otherwise the record keeps the earlier cause
   * - abort with no job running
     - nothing happens
   * - abort whose ``ABORT_JOB`` differs from the running job's id
     - nothing happens, the running job is not affected
   * - abort after every row of the job has been released
     - ignored. The job finishes with status OK and ``tlast`` on row N - 1
   * - abort written as one job ends and the next leaves the job queue
     - acts on the job whose id it names if that job is still running at
       the write, and on no other
   * - abort and ``JOB_PUSH`` in one write sequence
     - the abort acts on the running job only. A job pushed afterwards
       runs normally.
   * - two errors in reverse row order
     - the record holds the lower row and its cause
   * - two causes on the same row
     - either cause may be recorded (order free)
   * - completion queue full
     - no job leaves the job queue until software pops a record
   * - ``CTRL.ENABLE`` cleared while a job runs
     - the job finishes. No further job leaves the job queue until it is
       set again
   * - reset in mid-job
     - every queue, register and counter returns to its reset value. Reads
       in flight on the AXI ports are abandoned, so the memory system must
       be reset together with the engine. The streams restart empty.

Reset
-----

After reset the registers hold the reset values of the register table, both
queues are empty, no job runs, ``irq_o`` is low, ``tvalid`` is low on every
stream, ``arvalid`` is low on both ports and ``rready`` is high. The
synchronizer releases the block two or three rising edges of ``clk_i``
after ``rst_ni`` rises, so an APB transfer is taken only if its access phase
ends at the fourth rising edge after ``rst_ni`` rises or later.
