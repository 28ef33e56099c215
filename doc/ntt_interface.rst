NTT engine interface specification
==================================

The NTT engine (``ksv_ntt_top``) computes number-theoretic transforms of
length N = 2^k over a run-time odd modulus p. Software describes a batch of
vectors, the roots and the scale factors over APB4 and pushes the job into a
queue. The engine reads each vector over an AXI4 read port, transforms it in
tiles of 2^TileLog elements and writes the result over an AXI4 write port.
Every twiddle is made on chip from the one root of the job. When the job is
done the engine writes a completion record that software pops.

The engine is a block of its own. It shares no signal with the SpMV engine.
It has one clock and one reset, and all arithmetic is modulo p with
R = 2^ElemWidth (2^256 in the shipped configuration).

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
     - APB4 subordinate, the signals of the SpMV engine's port
       (``paddr`` 12 bits, ``pwdata`` and ``prdata`` 32 bits)
   * - ``irq_o``
     - out
     - level interrupt, high while an enabled cause is pending
   * - ``axi_rd_req_o``, ``axi_rd_rsp_i``
     - out, in
     - AXI4 read manager: AR (``id`` 8 bits, ``addr`` 64 bits, ``len``,
       ``size``, ``burst``, ``cache``, ``prot``) and R (``id``, ``data``
       512 bits, ``resp``, ``last``), with ``rready``
   * - ``axi_wr_req_o``, ``axi_wr_rsp_i``
     - out, in
     - AXI4 write manager: AW (the AR fields), W (``data`` 512 bits,
       ``strb`` 64 bits, ``last``) and B (``id``, ``resp``), with
       ``bready``

The bus signals are grouped in request and response structs, which
``ksv_ntt_top`` takes as type parameters: ``apb_req_t`` and ``apb_rsp_t``
and the read structs ``axi_rd_req_t`` and ``axi_rd_rsp_t`` of ``ksv_pkg``,
and the write structs ``axi_wr_req_t`` and ``axi_wr_rsp_t`` of
``ksv_ntt_pkg``. ``ksv_ntt_top_syn`` gives the same ports flat.

Configuration
-------------

One configuration struct (``ksv_ntt_cfg_t``) sets the engine. ``CAPS``
reports ``NumLanes``, ``TileLog``, ``MaxLog``, ``NumContexts`` and the two
queue depths. ``ElemWidth``, which sets R and so every Montgomery form that
software computes, is not in ``CAPS`` and must be known from the build
(256 in the shipped configuration). ``TileLog`` lies from 3 to 15, and
``MaxLog`` at most 4 (``TileLog`` - 1), because a split has at most four
passes.

.. list-table::
   :header-rows: 1

   * - parameter
     - shipped
     - test
     - meaning
   * - ``NumLanes``
     - 2
     - 2
     - butterfly lanes, 1 or 2
   * - ``TileLog``
     - 12
     - 6
     - T, a tile buffer holds 2^T elements
   * - ``MaxLog``
     - 32
     - 16
     - the largest k
   * - ``ElemWidth``
     - 256
     - 64
     - width of the arithmetic, and R = 2^ElemWidth
   * - ``JobDepth``
     - 8
     - 8
     - entries of the job queue and of the completion queue
   * - ``NumContexts``
     - 4
     - 4
     - modulus contexts
   * - ``ReadBursts``
     - 64
     - 64
     - read bursts in flight
   * - ``WriteBursts``
     - 64
     - 64
     - write bursts awaiting their response

The test configuration runs three- and four-pass transforms in simulation
time. Both configurations keep the memory format of 32-byte elements.

The transform
-------------

For each vector x of the batch the engine writes

    X[j] = c * h^j * sum over i of (a * g^i * x[i]) * w^(i*j)   (mod p)

for i and j from 0 to N - 1, in natural order on both sides. The pre-scale
(a, g) applies only when ``PRESCALE`` is set and the post-scale (c, h) only
when ``POSTSCALE`` is set. Each is 1 when off. With a forward root w this
is the forward transform. With ``PRESCALE``, a = 1 and g the coset generator
it is the coset transform, and with w^-1 and ``POSTSCALE`` with c = N^-1 (and
h = g^-1 for a coset) it is the inverse.

Every product in the engine is a Montgomery product x * y * R^-1 mod p with
one operand in Montgomery form. Software therefore gives w, a, g, c and h
in Montgomery form (w * R mod p and so on), and the data keeps its domain:
data in the standard domain gives standard-domain results, and data in
Montgomery form gives Montgomery-form results. The engine needs no domain
bit.

Preconditions, which the engine does not check:

- p is odd and below 2^(ElemWidth - 1). The shipped configuration takes
  moduli of 64 to 255 bits.
- Every input element, w, a, g, c, h and ``mont_one`` is below p. Every
  output is then below p.
- w has order exactly N, so w^(N/2) = p - 1. The butterflies rely on it,
  because u - v stands for u + w^(N/2) * v. The one exception is w = 1,
  for which the engine computes the Walsh-Hadamard form
  X[j] = c * h^j * sum over i of (a * g^i * x[i]) * (-1)^popcount(i & rev(j)),
  where rev(j) reverses the k low bits of j. Any other root of lower order
  gives no defined result.
- No region of one vector overlaps a region of another vector, in any
  pass. With more than one pass, the scratch region of a vector also
  overlaps no destination region. The source may be the destination or the
  scratch of the same vector, but a source that only partly overlaps
  either gives no defined result.

After a job of more than one pass the scratch holds intermediate values,
so a source equal to the scratch is overwritten. A job sees every write of
the jobs before it, because the next job leaves the queue only after the
record.

Memory format
-------------

An element is 32 bytes, little-endian. Element i of vector v is at
``base + v * stride + 32 * i`` for each of the three regions (source,
destination and scratch). In the test configuration the engine reads
bits 63:0 of an element, ignores the rest, and writes the rest as 0. A
region holds N elements.

Jobs
----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - descriptor field
     - meaning
   * - ``src_base``, ``dst_base``, ``scratch_base``
     - the regions of vector 0, each a multiple of 64 bytes
   * - ``stride``
     - bytes from the regions of one vector to those of the next, a
       multiple of 64
   * - ``log_n``
     - k, 1 to ``MaxLog``
   * - ``num_vectors``
     - V, 1 to 65,535
   * - ``context``
     - modulus context, below ``NumContexts``
   * - ``prescale``, ``postscale``
     - scale enables
   * - ``root``, ``pre_mul``, ``pre_ratio``, ``post_mul``, ``post_ratio``
     - w, a, g, c and h in Montgomery form
   * - ``job_id``
     - 16-bit tag copied into the completion record

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - context field
     - meaning
   * - ``modulus``
     - p
   * - ``mont_ninv``
     - -p^-1 mod 2^64
   * - ``mont_one``
     - R mod p, the Montgomery form of 1

Software computes the three context values.

Job sequencing
~~~~~~~~~~~~~~

1. Software writes the staging registers and then ``JOB_PUSH``. The
   descriptor is copied into the job queue and the staging registers keep
   their values.
2. A job leaves the job queue in a cycle in which ``CTRL.ENABLE`` is set,
   the job queue is not empty, the completion queue has room and no job
   that left the queue before it is still without its record. The job
   starts two cycles later. A job pushed to an idle engine with an empty
   queue leaves it in the cycle after the setup phase of its ``JOB_PUSH``.
   Its descriptor and context are copied into job registers that hold for
   the whole job.
3. The descriptor is checked (Errors below). A job that fails the check
   makes no memory access and writes its record two cycles after its
   start, so its ``CYCLES`` is 3. Its event is at the start, so an abort
   never acts on it.
4. The engine transforms the vectors as the pass split below gives.
5. The job ends when every read has returned, every write has its response
   and the engine is empty. The completion record is then written and
   ``IRQ_STATUS.DONE`` is set.
6. The next job can leave the queue from the cycle after the record.

Completion record
~~~~~~~~~~~~~~~~~

The head of the completion queue is visible at ``CMP_INFO`` and
``CMP_POS``. A write to ``CMP_POP`` removes it. With the queue empty both registers
read 0.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - meaning
   * - ``JOB_ID``
     - the descriptor's job id
   * - ``STATUS``
     - 0 (OK) or the code of the event that ended the job
   * - ``RESP``
     - the AXI response of a read or write error, otherwise 0
   * - ``VALID``
     - the completion queue is not empty
   * - ``VECTOR``, ``PASS``
     - where the event was, as the error table gives, 0 for OK

Pass split and memory order
---------------------------

A vector with k <= T is transformed in one pass. A larger one takes
P = ceil(k / (T - 1)) passes of m_0 >= m_1 >= ... >= m_(P-1) stages,
m_p = floor(k / P) + (1 if p < k mod P). Let N_p = 2^(m_p) and
R_p = N_p * N_(p+1) * ... * N_(P-1), so R_0 = N, and let M = N / N_(P-1).

Tiles run in the order pass, then vector, then tile. Every load and store
is a list of segments of consecutive elements. The engine reads the
segments of a tile in order and writes them in order. Offsets below are
element offsets inside the vector's region.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - pass
     - tiles
     - load
     - store
   * - single (P = 1)
     - tile t holds vectors v0 = t * 2^(T - k) to v0 + G - 1, with
       G = 2^(T - k) except in the last tile, which holds the rest
     - for each vector of the tile, one segment of N elements at offset 0
       of its source
     - the same segments in each vector's destination
   * - column pass p < P - 1
     - per vector, t = 0 to N / 2^T - 1. With C = R_(p+1) / B and
       B = 2^(T - m_p), sub-problem s = t / C and column block
       b = t mod C
     - N_p segments of B elements at offsets
       ``s * R_p + b * B + n * R_(p+1)``, n = 0 to N_p - 1, from the
       source (p = 0) or the scratch
     - the same segments, at the same offsets, in the scratch
   * - last pass p = P - 1
     - per vector, t = 0 to N / 2^T - 1, with B = 2^(T - m_p),
       t = q + (N_0 / B) * (k_1 + N_1 * k_2 + ...) for q below N_0 / B
     - B segments of N_p elements at offsets
       ``R_1 * (q * B + i) + R_2 * k_1 + R_3 * k_2 + ...``,
       i = 0 to B - 1, from the scratch
     - N_p segments of B elements at offsets ``B * t + M * j``,
       j = 0 to N_p - 1, in the destination

The split at the shipped configuration (T = 12):

.. list-table::
   :header-rows: 1
   :widths: 8 6 14 14 58

   * - k
     - P
     - m_0, m_1, ...
     - B of each pass
     - segments of a tile in each pass, count x elements at a stride of
       elements (the load and the store of a column pass are alike)
   * - 1 to 12
     - 1
     - k
     - a tile holds up to 2^(12 - k) vectors
     - one segment of N elements per vector
   * - 13
     - 2
     - 7, 6
     - 32, 64
     - 128 x 32 at 64; load 64 x 64 at 64, store 64 x 64 at 128
   * - 14
     - 2
     - 7, 7
     - 32, 32
     - 128 x 32 at 128; load 32 x 128 at 128, store 128 x 32 at 128
   * - 15
     - 2
     - 8, 7
     - 16, 32
     - 256 x 16 at 128; load 32 x 128 at 128, store 128 x 32 at 256
   * - 16
     - 2
     - 8, 8
     - 16, 16
     - 256 x 16 at 256; load 16 x 256 at 256, store 256 x 16 at 256
   * - 17
     - 2
     - 9, 8
     - 8, 16
     - 512 x 8 at 256; load 16 x 256 at 256, store 256 x 16 at 512
   * - 18
     - 2
     - 9, 9
     - 8, 8
     - 512 x 8 at 512; load 8 x 512 at 512, store 512 x 8 at 512
   * - 19
     - 2
     - 10, 9
     - 4, 8
     - 1,024 x 4 at 512; load 8 x 512 at 512, store 512 x 8 at 1,024
   * - 20
     - 2
     - 10, 10
     - 4, 4
     - 1,024 x 4 at 1,024; load 4 x 1,024 at 1,024, store 1,024 x 4 at 1,024
   * - 21
     - 2
     - 11, 10
     - 2, 4
     - 2,048 x 2 at 1,024; load 4 x 1,024 at 1,024, store 1,024 x 4 at 2,048
   * - 22
     - 2
     - 11, 11
     - 2, 2
     - 2,048 x 2 at 2,048; load 2 x 2,048 at 2,048, store 2,048 x 2 at 2,048
   * - 23
     - 3
     - 8, 8, 7
     - 16, 16, 32
     - 256 x 16 at 32,768; 256 x 16 at 128; load 32 x 128 at 32,768, store 128 x 32 at 65,536
   * - 24
     - 3
     - 8, 8, 8
     - 16, 16, 16
     - 256 x 16 at 65,536; 256 x 16 at 256; load 16 x 256 at 65,536, store 256 x 16 at 65,536
   * - 25
     - 3
     - 9, 8, 8
     - 8, 16, 16
     - 512 x 8 at 65,536; 256 x 16 at 256; load 16 x 256 at 65,536, store 256 x 16 at 131,072
   * - 26
     - 3
     - 9, 9, 8
     - 8, 8, 16
     - 512 x 8 at 131,072; 512 x 8 at 256; load 16 x 256 at 131,072, store 256 x 16 at 262,144
   * - 27
     - 3
     - 9, 9, 9
     - 8, 8, 8
     - 512 x 8 at 262,144; 512 x 8 at 512; load 8 x 512 at 262,144, store 512 x 8 at 262,144
   * - 28
     - 3
     - 10, 9, 9
     - 4, 8, 8
     - 1,024 x 4 at 262,144; 512 x 8 at 512; load 8 x 512 at 262,144, store 512 x 8 at 524,288
   * - 29
     - 3
     - 10, 10, 9
     - 4, 4, 8
     - 1,024 x 4 at 524,288; 1,024 x 4 at 512; load 8 x 512 at 524,288, store 512 x 8 at 1,048,576
   * - 30
     - 3
     - 10, 10, 10
     - 4, 4, 4
     - 1,024 x 4 at 1,048,576; 1,024 x 4 at 1,024; load 4 x 1,024 at 1,048,576, store 1,024 x 4 at 1,048,576
   * - 31
     - 3
     - 11, 10, 10
     - 2, 4, 4
     - 2,048 x 2 at 1,048,576; 1,024 x 4 at 1,024; load 4 x 1,024 at 1,048,576, store 1,024 x 4 at 2,097,152
   * - 32
     - 3
     - 11, 11, 10
     - 2, 2, 4
     - 2,048 x 2 at 2,097,152; 2,048 x 2 at 1,024; load 4 x 1,024 at 2,097,152, store 1,024 x 4 at 4,194,304

The split at the test configuration (T = 6):

.. list-table::
   :header-rows: 1
   :widths: 8 6 14 14 58

   * - k
     - P
     - m_0, m_1, ...
     - B of each pass
     - segments of a tile in each pass, count x elements at a stride of
       elements (the load and the store of a column pass are alike)
   * - 1 to 6
     - 1
     - k
     - a tile holds up to 2^(6 - k) vectors
     - one segment of N elements per vector
   * - 7
     - 2
     - 4, 3
     - 4, 8
     - 16 x 4 at 8; load 8 x 8 at 8, store 8 x 8 at 16
   * - 8
     - 2
     - 4, 4
     - 4, 4
     - 16 x 4 at 16; load 4 x 16 at 16, store 16 x 4 at 16
   * - 9
     - 2
     - 5, 4
     - 2, 4
     - 32 x 2 at 16; load 4 x 16 at 16, store 16 x 4 at 32
   * - 10
     - 2
     - 5, 5
     - 2, 2
     - 32 x 2 at 32; load 2 x 32 at 32, store 32 x 2 at 32
   * - 11
     - 3
     - 4, 4, 3
     - 4, 4, 8
     - 16 x 4 at 128; 16 x 4 at 8; load 8 x 8 at 128, store 8 x 8 at 256
   * - 12
     - 3
     - 4, 4, 4
     - 4, 4, 4
     - 16 x 4 at 256; 16 x 4 at 16; load 4 x 16 at 256, store 16 x 4 at 256
   * - 13
     - 3
     - 5, 4, 4
     - 2, 4, 4
     - 32 x 2 at 256; 16 x 4 at 16; load 4 x 16 at 256, store 16 x 4 at 512
   * - 14
     - 3
     - 5, 5, 4
     - 2, 2, 4
     - 32 x 2 at 512; 32 x 2 at 16; load 4 x 16 at 512, store 16 x 4 at 1,024
   * - 15
     - 3
     - 5, 5, 5
     - 2, 2, 2
     - 32 x 2 at 1,024; 32 x 2 at 32; load 2 x 32 at 1,024, store 32 x 2 at 1,024
   * - 16
     - 4
     - 4, 4, 4, 4
     - 4, 4, 4, 4
     - 16 x 4 at 4,096; 16 x 4 at 256; 16 x 4 at 16; load 4 x 16 at 4,096, store 16 x 4 at 4,096

Pass 0 of a multi-pass job reads the source and writes the scratch, the
passes between work in place in the scratch, and the last pass reads the
scratch and writes the destination. A single pass reads the source and
writes the destination and never touches the scratch.

The first read of vector v in pass p + 1 waits until every write of vector
v in pass p has its response. Reads and writes of different tiles otherwise
overlap in any order.

Bursts
~~~~~~

- A segment is cut into bursts at every 1 KiB address boundary, so a burst
  has 1 to 16 beats of 64 bytes and never crosses a 4 KiB boundary. The
  bursts of a segment are issued in address order.
- Every burst is ``AxBURST`` INCR, ``AxSIZE`` 6, ``AxCACHE`` 0, ``AxPROT``
  0, ``AxID`` 0. ``WSTRB`` is all ones and ``WLAST`` marks the last beat.
- Element 2i of a beat's pair is in bits 255:0 and element 2i + 1 in bits
  511:256.
- Up to ``ReadBursts`` reads are in flight and up to ``WriteBursts``
  writes await their response. Read data returns in order, as AXI requires
  for one ID, and so do write responses.
- ARs are raised in the order above, tile after tile, and so are AWs. The
  reads of one tile never interleave with those of the next, nor the writes.
- An AW is raised only when every beat of its burst is ready. Its W beats
  are offered from the cycle in which the AW is raised and may complete
  before the AW handshake, so a subordinate may wait for write data before
  it accepts the AW. The beats of one burst follow each other without a gap
  caused by the engine, and W beats are never offered before their AW is
  raised.
- ``rready`` is low only while the engine cannot take a beat. ``bready`` is
  high whenever the engine is out of reset.
- The engine accepts OKAY and EXOKAY as success and SLVERR and DECERR as
  errors, on any R beat and any B response.

Errors, abort and drain
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 8 24 38 30

   * - code
     - name
     - event
     - ``PASS``, ``VECTOR``
   * - 0
     - ``OK``
     - no event
     - 0, 0
   * - 11
     - ``BAD_DESCRIPTOR``
     - at the start: k = 0 or above ``MaxLog``, V = 0, a base or the stride
       not a multiple of 64 bytes, or a context not below ``NumContexts``
       (possible only in a configuration of fewer than four contexts). No
       memory access is made.
     - 0, 0
   * - 12
     - ``ADDRESS_RANGE``
     - a burst any byte of which would lie at or above 2^64. The burst is
       not raised.
     - the burst's
   * - 13
     - ``READ_ERROR``
     - SLVERR or DECERR on an R beat, with ``RESP`` set to it
     - the burst's
   * - 14
     - ``WRITE_ERROR``
     - SLVERR or DECERR on a B response, with ``RESP`` set to it
     - the burst's
   * - 10
     - ``ABORTED``
     - a software abort that names the running job
     - those of the first tile not stored

A burst's pass and vector are those of the tile and segment it belongs to.
A tile is stored when the handshake of its last AW has taken place, and the
vector of a tile of a single pass is its first vector.

The first event of a job ends it, and later events of the job are not
recorded. Events in one cycle are ranked by the lowest (pass, vector), then
read before write, then errors before an abort. On either side, the
response error of a burst already raised ranks before the address error of
a burst not yet raised. The event cycle is the R handshake of an error beat, the B
handshake of an error response, the abort cycle of an abort, and for
``ADDRESS_RANGE`` the cycle in which the burst would have been raised.

When a job ends early:

- no AR or AW rises from the third cycle after the event cycle on. One
  already raised stays up until its handshake, as AXI requires, and a write
  burst whose AW was raised sends every beat;
- read data still in flight is accepted and dropped;
- no tile still loading or being transformed is ever written;
- the record is written when every read has returned, every write has its
  response and the engine is empty. The destination and scratch contents
  of the job are then undefined.

Abort
~~~~~

An abort is a write to ``CTRL`` with ``ABORT`` set, naming its job in
``ABORT_JOB`` of the same write. Like every write it takes effect at the
end of its setup phase, and the next cycle is the abort cycle. It acts only
when a job with that id is running in the abort cycle, from the cycle after
its start to the cycle before its record. An abort whose abort cycle is the
record cycle or later does nothing, and never reaches the next job. An abort whose job's last AW handshake took place
before the abort cycle is ignored, and the job completes normally with
status OK. An abort that names no running job does nothing.

Interrupts
----------

``IRQ_STATUS`` holds two sticky causes, set when a record is written and
cleared by writing 1. ``irq_o`` is high while a cause is set whose bit in
``IRQ_ENABLE`` is set. ``DONE`` is set by every record and ``ERROR`` by a
record with a status other than OK. A cause raised in the cycle of a write
that clears it stays set. ``irq_o`` is driven by a flop, so it follows
``IRQ_STATUS`` and ``IRQ_ENABLE`` one cycle later: after a write that
enables a pending cause or clears the last enabled one, ``irq_o`` changes
in the second cycle after the write's setup phase.

Performance counters
--------------------

The counters are 64 bits wide, cleared at the start of a job, counted while
it runs and held after its record is written until the next job starts.
The ``_LO`` and ``_HI`` reads follow the SpMV engine: a ``_LO`` read
captures the upper half, which the next ``_HI`` read of the same counter
returns, and a ``_HI`` read with no ``_LO`` read since the last one returns
the live upper half. ``CYCLES`` counts the cycle of the start and the cycle
of the record write, both included.

.. list-table::
   :header-rows: 1

   * - counter
     - counts
   * - ``CYCLES``
     - cycles from the start of the job to its record
   * - ``BUTTERFLIES``
     - butterflies issued by the lanes. The last tile of a single pass, with
       G vectors, computes 2^ceil(log2 G) columns, and the unused ones are
       counted too
   * - ``READ_BEATS``
     - R beats received
   * - ``WRITE_BEATS``
     - W beats sent
   * - ``TILE_WAITS``
     - cycles of the job in which the lanes hold no tile
   * - ``PORT_STALLS``
     - cycles in which ``arvalid``, ``awvalid`` or ``wvalid`` is high
       without its ready. A cycle counts once

A job of k and V without padding has V * (N / 2) * k butterflies, and each
pass reads and writes every element once.

Registers
---------

The register map (``doc/ntt_registers.rst``) is generated from the register
table ``regs/ksv_ntt_regs.csv``, which also gives the testbench register
package, the reset-value and hole sweep and the C header
``sw/ksv_ntt_regs.h``.
``CAPS`` and every other register are 32 bits at 4-byte aligned offsets.
Element registers hold 256 bits in eight words, word 0 lowest, whatever the
configuration. The access rules of the SpMV engine's registers apply
unchanged: PSLVERR on an unmapped address or a write to an RO register,
byte strobes on RW registers, no wait states, the write taking effect at the
end of the setup phase, ``ABORT`` and ``FLUSH`` acting on a write of 1, and
``ABORT_JOB`` taken from the write that sets ``ABORT``. The bits of one
``CTRL`` write each act by their own rule. The SpMV engine's refusal of a
push that names an absent context does not apply here, because such a job
ends with ``BAD_DESCRIPTOR``. The registers of a context at or above
``NumContexts`` are unmapped, so a read or a write returns PSLVERR and
changes nothing.

``STATUS.BUSY`` is set while a job that has left the queue has not yet
written its record. ``JOBQ_COUNT``, ``JOBQ_FULL`` and ``JOBQ_EMPTY`` count
the jobs still in the job queue, and ``CMPQ_COUNT``, ``CMPQ_FULL`` and
``CMPQ_EMPTY`` the records in the completion queue.

The following writes return PSLVERR and change nothing:

- ``JOB_PUSH`` while the job queue is full;
- ``CMP_POP`` while the completion queue is empty;
- any register of context n while a queued or running job names context n.

Refusals act on the state of the setup cycle, before a job leaves the queue
or a record enters the completion queue in that cycle. A push to a full
queue is refused even when a job leaves it in the same cycle, a pop of an
empty completion queue is refused even when a record arrives in the same
cycle, and a context stays named through the record cycle of its last job.

``CTRL.ENABLE`` and ``FLUSH`` act only on jobs that are still in the queue.
A job that leaves the queue in the setup cycle of a write that clears
``ENABLE`` or sets ``FLUSH``, or in an earlier cycle, is not affected. It
starts and runs to its record.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - case
     - outcome
   * - ``JOB_PUSH`` during a job
     - the job is queued and starts after the running job's record
   * - ``JOB_PUSH`` with the job queue full
     - refused with PSLVERR, the queue is unchanged
   * - context write while a queued or running job names the context
     - refused with PSLVERR
   * - source equal to the destination
     - legal. Every element is read before its vector's last pass writes
       it.
   * - source equal to the scratch
     - legal. Pass 0 writes each element back to the offset it was read
       from, after reading it.
   * - scratch overlapping the destination, a source partly overlapping
       the destination or the scratch, or regions of different vectors
       overlapping
     - undefined results (precondition)
   * - abort in the load phase, the compute phase, the pass barrier or
       the store of a job
     - ``ABORTED`` with the first tile not stored
   * - abort in the cycle of the last AW handshake or later
     - if the handshake took place before the abort cycle the abort is
       ignored and the job ends OK, otherwise ``ABORTED`` with the last
       tile's pass and vector
   * - abort after the last AW, while responses are outstanding
     - ignored. A write error still arriving ends the job with
       ``WRITE_ERROR``
   * - an R error and a B error in one cycle
     - ranked by (pass, vector), then the read
   * - an R error, a B error and an abort in one cycle
     - ranked by (pass, vector), then the read, then the write, then the
       abort
   * - an error after the first event of the job
     - not recorded
   * - ``CTRL.FLUSH``
     - every job still in the queue is removed without a record. A job
       that has left the queue is not affected.
   * - ``CTRL.ENABLE`` cleared
     - no further job leaves the queue until it is set again. A job that
       has left the queue runs to its record.
   * - reset in mid-job
     - every queue, register and counter returns to its reset value. Bursts
       in flight are abandoned, so the memory system must be reset together
       with the engine.

Reset
-----

After reset the registers hold the reset values of the register table, both
queues are empty, no job runs, ``irq_o`` is low, ``arvalid``, ``awvalid``
and ``wvalid`` are low, and ``rready`` and ``bready`` are high. While
``rst_ni`` is low, ``irq_o``, ``arvalid``, ``awvalid`` and ``wvalid`` are
low. The synchronizer releases the block two or three rising edges of
``clk_i`` after ``rst_ni`` rises, so an APB transfer is taken only if its
access phase ends at the fourth rising edge after ``rst_ni`` rises or later.
