NTT engine microarchitecture
============================

These notes give the contracts between the units inside ``ksv_ntt_top``.
What is seen at the ports and registers is in ``ntt_interface.rst``. Every
type named here is in ``rtl/ksv_ntt_pkg.sv``, and ``rtl/ksv_ntt_top.sv``
shows how the units are connected.

Units and data flow
-------------------

.. code-block:: text

    APB4 --> ksv_ntt_regs -- job, abort --> ksv_ntt_seq -- job constants, plan --> every unit
                  ^ record, perf                |  commands, buffer phases, abandon
                  |                             v
    read port <--> ksv_ntt_load --> ksv_ntt_tile (3 buffers x 4 banks) <--> ksv_ntt_bfly (lanes)
                        |               |                                       |
                        v               v                                       v
                  ksv_ntt_scale <--> ksv_ntt_store --> write port        ksv_ntt_twiddle
                        ^                                                (table, factor streams)
                        +---------------- factors -------------------------------+

We use these names throughout.

.. list-table::
   :header-rows: 1

   * - name
     - meaning
   * - T
     - ``TileLog``. A tile buffer holds 2^T elements.
   * - k, N
     - the job's ``log_n`` and N = 2^k
   * - P, m_p, N_p, R_p
     - the pass count, the stages of pass p, N_p = 2^m_p and
       R_p = N_p * ... * N_(P-1), from ``ntt_split``
   * - B
     - the columns of a tile, 2^log_cols
   * - L_m
     - the latency of ``ksv_mont``, ``mont_latency(ElemWidth)``, 36 cycles
       at 256 bits and 12 at 64

Job control
-----------

``ksv_ntt_regs`` pops a job from its queue in the cycle in which the
specification lets it leave the queue, reads the descriptor RAM and the
job's context in the next cycle and hands the job to ``ksv_ntt_seq`` with
``job_valid`` and ``job`` in the cycle after. The sequencer takes it
(``job_ready``) only when the previous job's record has been written, which
is always the case by then. It copies the job into its job registers, which
every other unit reads as ``job`` (descriptor and context) and ``plan``
(``ksv_ntt_plan_t``). Both are loaded at the hand-off and hold until the
next job's hand-off. Every unit is idle at ``job_start`` and clears its per-job
state there.

The hand-off cycle S is the job's start, two cycles after the pop, and the
counters are cleared in it. The sequencer checks the descriptor in S + 1
and pulses ``job_start`` in S + 2 with ``job`` and ``plan`` valid, and the
job runs from S + 3. A descriptor that fails the checks of the
specification ends at once with ``NttStatusBadDescriptor``: the sequencer
writes the record in S + 2 without a ``job_start`` pulse to the other units
and issues no command, so such a job has no ``job_start``. ``job_ready`` rises again in the cycle after a
record.

The sequencer's record (``ksv_ntt_record_t``, one-cycle ``record_valid``)
goes to the completion queue in ``ksv_ntt_regs``.

Tile order and commands
-----------------------

The sequencer walks tiles in the order pass, then vector, then tile. For
each tile it computes the load command, the compute command and the store
command, and the factor commands of each side that takes factors. The three
shapes are:

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - pass kind
     - load
     - compute
     - store
   * - single pass (P = 1), G vectors of the batch
     - G segments of N elements, segment i is vector v0 + i at its own
       ``src`` (``per_vector``), column layout
     - log_rows = k, log_cols = ceil(log2 G)
     - G segments of N elements to ``dst`` of each vector, column layout
   * - column pass p < P - 1, tile t of vector v
     - N_p segments of B = 2^(T - m_p) elements, stride R_(p+1), row layout,
       from ``src`` (p = 0) or ``scratch``
     - log_rows = m_p, log_cols = T - m_p
     - the same segments in ``scratch``, row layout
   * - last pass p = P - 1
     - B = 2^(T - m_p) segments of N_p elements, stride R_1, column layout,
       from ``scratch``
     - log_rows = m_p, log_cols = T - m_p
     - N_p segments of B elements, stride N / N_p, row layout, to ``dst``

G is 2^(T - k) for every tile of a single pass but the last, which takes
the rest of the batch. Its columns past G are computed on whatever the
buffer holds and are never stored. The tile's first element offsets are
given in ``ntt_interface.rst`` (Pass split and memory order).
``tw_shift`` is m_0 - m_p.

Buffer phases
-------------

The sequencer owns the phase of every buffer (``buf_phase``, with the
tile's ``log_cols``) and drives it to ``ksv_ntt_tile``. A buffer goes
``BufFree``, ``BufLoad``, ``BufCompute``, ``BufStore`` and back to
``BufFree``. It leaves ``BufLoad`` on the load's ``done`` for the buffer,
``BufCompute`` on the lanes' ``done`` and ``BufStore`` on the store's
``read_done``. A command is issued to a unit only for a buffer in that
unit's phase. A tile's load waits for a free buffer, its compute for the
twiddle table (``table_ready``) and, on the first read of a vector in pass
p + 1, the load waits until the store has given ``acked`` for every tile of
that vector in pass p.

Errors and abandon
------------------

``ksv_ntt_load`` and ``ksv_ntt_store`` report events (``ksv_ntt_event_t``)
exactly one cycle after the event cycle: the R handshake of an error beat,
the B handshake of an error response, or the cycle in which a burst with an
address past 2^64 would have been raised. ``abort`` from ``ksv_ntt_regs`` is
high in the abort cycle itself, so the sequencer delays it by one cycle to
rank it with the other events of its cycle. The sequencer ranks the events
of one cycle as the specification states and takes the first of the job.

The cycle after it takes the event, the sequencer raises ``abandon`` to the
load, the lanes, the store, ``ksv_ntt_twiddle`` and ``ksv_ntt_scale`` and
holds it until the record. With ``abandon``:

- the load raises no new AR, accepts and drops the data of every burst in
  flight, and writes nothing more into a buffer;
- the lanes issue no new butterfly. Butterflies in the pipeline finish and
  write their buffer, and no ``done`` is given for an abandoned tile;
- the store raises no new AW and reads its buffer no more from the cycle
  after ``abandon`` rises. A burst whose AW
  was raised sends all its beats, and every outstanding B is awaited. The
  beats of bursts whose AW was not raised, and the elements it still
  expects from the scale unit, are dropped;
- the twiddle unit drops its queued commands and the rest of its streams;
- the scale unit takes every element and factor offered on either side and
  drops it, paired or not, and drops its results as they arrive.

A command whose valid is up when the first event reaches the sequencer is
withdrawn in the cycle ``abandon`` rises, without a handshake, so no unit
may rely on its command input staying valid across the rise of ``abandon``.
A unit that reports an event halts. It raises no burst after the cycle of
its report and writes no data from a beat that arrives after the report,
and it reports nothing more until ``abandon`` has risen and fallen.
An abort that arrives before the job runs (cycles S + 1 and S + 2) is held
and ranked in S + 3, and one that arrives in the record cycle or later does
nothing.

Each of these units drops ``idle`` in the cycle after it accepts a command
and keeps it low while it holds any work, until its last ``done``,
``acked`` or event has been given. ``idle`` may rise in the cycle of that
last signal. For every job, ended early or not, the
sequencer writes the record in the first cycle c in which every unit was
idle in cycles c - 2 and c - 1 and the last ``acked`` was given in c - 2 or
earlier, so an event of the job's last B response, which arrives with that
``acked``, is ranked first. It then frees all three buffers.

Completion signals are timed as follows. The load's ``done`` is high in the
cycle the write of the tile's last element is presented to the buffers, so
a tile without a factor that follows one with a factor can finish first
(the buffer index tells them apart). The store's ``read_done`` is high in
the cycle the last element's data returns from the buffer, and
``aw_done`` and ``acked`` one cycle after the AW or B handshake. The lanes'
``done`` follows the tile's last write by one cycle and is suppressed under
``abandon``.

The sequencer's tile-wait event (``TILE_WAITS``) is high in every cycle of
the job, from the hand-off to the record, in which the lanes hold no tile.
A tile is held from the cycle after its compute handshake to the cycle
before its ``done``, because the ``done`` comes after its last write. Under
``abandon`` an abandoned tile gets no ``done``, and the lanes hold nothing
from the first cycle in which their ``idle`` is high.

An abort is ignored when the store's ``aw_done`` for the job's last tile
shows that its last AW handshake took place before the abort cycle.

Unit contracts
--------------

ksv_ntt_tile
~~~~~~~~~~~~

Three buffers of four banks. Each bank is a ``ksv_ram_1r1w`` of
2^(T - 2) elements, so a bank takes one read and one write in every cycle.
The bank of a logical address is ``tile_bank`` and its place in the bank
``tile_bank_addr``, both from ``ksv_ntt_pkg``, with the buffer's
``log_cols``. Element (row, col) of a tile is at logical address
row * B + col.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - port group
     - rule
   * - ``buf_phase_i``, ``buf_log_cols_i``
     - one phase and shape per buffer, from the sequencer. Each port group
       below names its buffer, because two buffers can be in one phase
       while one tile ends and the next begins
   * - load writes (``ld_wr_*``), 2 elements
     - to the buffer in ``BufLoad``, taken in the cycle they are presented
   * - store reads (``st_rd_*``), 2 elements
     - from the buffer in ``BufStore``. Data follows ``TileReadLatency``
       cycles after the address, on the same port index
   * - lane reads (``lane_rd_*``) and writes (``lane_wr_*``), 2 * NumLanes each
     - to and from the buffer in ``BufCompute``. Port 2l is the upper input
       (u) of lane l and port 2l + 1 the lower input (v)

There is no backpressure. The callers' access patterns never put two
accesses on one bank port in a cycle, and an assertion checks it, together
with the phase of the named buffer of every access. The two load writes of
one cycle go to one buffer, so when the scaled results of one tile and the
direct beats of the next meet, the load holds one of them.

The shapes that must be conflict-free are: the two lane ports of a lane
(rows n and n + 2^t of one column), the lanes of one group (below), the two
elements of a load beat (columns e and e + 1 of a row, or rows e and e + 1
of a column) and the two elements of a store beat (columns e and e + 1 of a
row, or rows r and r + 2^(m - 1) of a column).

ksv_ntt_bfly
~~~~~~~~~~~~

``NumLanes`` radix-2 decimation-in-frequency lanes. A lane reads u and v,
computes u + v with ``ksv_modadd`` and u - v with ``ksv_modsub``, and
multiplies the difference by its twiddle in a ``ksv_ntt_mul`` stream. The
sum waits for the product, so both are written in the same cycle, and the
write pattern of a cycle is the read pattern of the cycle L_lane earlier
(L_lane = ``TileReadLatency`` + ``ModAddLatency`` + L_m).

A tile of m stages and log_cols c has T_e = m + c address bits. Stage s
pairs address bit q = c + m - 1 - s. Butterfly index beta (T_e - 1 bits) is
the address with bit q removed, and its pair is (insert 0 at q,
insert 1 at q). The lanes take groups gamma = beta >> log2(NumLanes) in
increasing order, lane l taking beta = gamma * NumLanes + l. Its twiddle is
table entry (j << (s + tw_shift)), where j is the row of the upper element
modulo 2^(m - 1 - s). Stages follow each other in order. A tile smaller than
one group per lane leaves the unused lanes idle.

Hazard rule. Group gamma of stage s + 1 reads elements that stage s wrote in
its groups up to gamma | (2^(q_s - 1) >> log2(NumLanes)), where q_s is the
pair bit of stage s. The lanes count the groups of the tile whose writes
have completed and issue group gamma of stage s + 1 only when that count
exceeds s * S + (gamma | (2^(q_s - 1) >> log2(NumLanes))), with S the groups
of a stage. For a full tile at T = 12 the margin is hundreds of cycles, so
they never stall. A scoreboard assertion keeps the last stage written at
every address and fails a read of an element that the previous stage has not
written.

``cmd`` (valid/ready) takes one tile. The lanes may take the next tile once
the current one has issued its last group, and give ``done`` with the
buffer when the last write of a tile has completed.

ksv_ntt_twiddle
~~~~~~~~~~~~~~~

One ``ksv_ntt_mul`` stream, shared by root derivation, the table build and
the two factor streams, one product per cycle.

- At ``job_start`` it derives by squaring every root and ratio the job
  needs, then builds the table W[i] = w^i for i < N_0 / 2, where w is
  w_(N_0) (w_N for a single pass) and W[0] is ``mont_one``. It raises
  ``table_ready`` when the last entry is written, and holds it until the
  next ``job_start``. The table has one copy per lane, each a
  ``ksv_ram_1rw`` of 2^(T - 1) elements, written together and read by its
  own lane (``tw_rd_*``, data ``TwiddleReadLatency`` cycles after the
  address).
- ``ld_cmd`` and ``st_cmd`` (valid/ready) take the factor commands of each
  side in tile order. The sequencer issues a tile's factor command no
  earlier than its transfer command, and each stream reserves its output
  space before a product enters, so a consumer that stalls one side never
  blocks the other, and ``ld_factor`` and ``st_factor`` (valid/ready) give
  the factors in the order that side consumes its elements.
- A product chain whose next value is needed sooner than L_m is split into
  interleaved chains, so a stream keeps one factor per cycle while it is the
  only one running. When both streams run they share the multiplier.

The unit is built as follows. A round-robin arbiter shares the multiplier
among four requesters: the root chains, the table run and the two factor
streams. At job start the roots unit squares four chains (w, g, h and
``mont_one``) into a power RAM of 64 slots each, and every power a stream
needs is one of those slots (Q^(2^j) and A^(2^j) of the pre- and
post-scale, the steps g^B and h^B, u = w^(2^(k - m_0)) for the table and
w_(R_p)^(2^j) for the inter-pass factors). Nothing else starts until every
chain has landed, about (top slot + 1) x 38 cycles at 256 bits, so about
1,500 cycles at k = 32.

A stream engine runs the table or one factor command at a time. Value i is
made from value i - 2^l, l = min(floor(log2 i), d), read from a ring of the
last D = 2^d values. D is at least L_m + 4 rounded up to a power of two and
at least the widest column block, so 64 at 256 bits and 16 at 64 bits. From
value D on every source is D values back and the stream gives one value per
grant. An inter-pass run first makes X_t^(2^j) and the next tile's X, then
builds the column ratios by doubling, about (d - c + 1)(2^c + 1) seed
products per tile (66 at B = 32), against one for a multi-pass pre- or
post-scale tile and none for a single pass.

Each side has a factor queue of D + L_m + 8 entries on ``ksv_ram_1r1w``
with a four-entry skid, reserved by credits at the grant. The first D values
of a run are held in the queue until the last of them lands, so a tile
reaches its consumer at one factor per cycle once it starts, after a
start-up gap of about 310 cycles at 256 bits (90 at 64 bits). A tile of
4,096 factors takes about 4,400 cycles alone, which fits the compute time
of a tile from m = 5, and from m = 9 when both streams run. A run that
advances its seed (S_(t+1) = S_t x Q^(2^c)) issues that product only when
its first value has room in the queue, because the product overwrites the
seed that the first value reads.

ksv_ntt_scale
~~~~~~~~~~~~~

One ``ksv_ntt_mul`` stream that multiplies an element by its factor for the
load side and for the store side. An element and the head factor of its side
form a pair. The two sides take the multiplier in turn when both have a
pair. Each side's results leave in the order of its pairs, through an output
FIFO whose space is reserved when the pair enters, so the multiplier never
stalls. The side's meta (``ld_meta_t``, ``st_meta_t``) travels with its
element.
``idle`` is low from the cycle after a pair enters until its result has
left.

ksv_ntt_load
~~~~~~~~~~~~

Takes one ``ksv_ntt_xfer_cmd_t`` per tile and reads its segments in order,
cut into bursts at every 1 KiB boundary, with ``ARID`` 0, up to
``ReadBursts`` bursts in flight. A FIFO of ``ReadBursts`` entries keeps the
landing position of every burst in issue order. Each beat carries two
elements, which go to the tile buffer in one cycle, or through the load side
of ``ksv_ntt_scale`` one at a time when the command's ``factor`` is set.
``done`` gives the buffer when its last element has been written. The load
may take the next command while bursts of the previous one are in flight.
RREADY is low only while the beat cannot be taken.

The burst limit bounds the read rate of short segments. A pass with B = 2
reads one-beat bursts, so at a latency of L cycles above ``ReadBursts`` it
gets about ``ReadBursts`` / L beats per cycle (0.32 at 200 cycles), and a
pass with B = 4 twice that. The store's writes are bounded the same way by
``WriteBursts``. At the shipped configuration this slows the passes with B
of 2 or 4, which k = 19 to 22 and 28 to 32 have.

Before raising a burst, the load checks that every byte of it lies below
2^64, counting ``addr_carry`` and the carries of the segment additions, and
reports ``NttStatusAddressRange`` with the burst's pass and vector instead
of raising it. It then raises nothing more for the job.

ksv_ntt_store
~~~~~~~~~~~~~

Takes one ``ksv_ntt_xfer_cmd_t`` per tile, reads the buffer two elements per
cycle, in the segment order of the command, with rows in bit-reversed order
over ``log_rows`` bits, and packs two elements per beat into a beat FIFO,
through the store side of ``ksv_ntt_scale`` when ``factor`` is set. An AW
(``AWID`` 0, cut at 1 KiB boundaries like the load) is raised only when
every beat of its burst is in the FIFO, and its W beats are offered from
that cycle without waiting for AWREADY. Up to ``WriteBursts`` bursts await
their B. ``read_done`` gives the buffer when its last element has been read,
``aw_done`` pulses when the last AW of a tile has its handshake, and
``acked`` pulses, in tile order, when every B of a tile has arrived. The
address check is the load's.

ksv_ntt_regs
~~~~~~~~~~~~

The register block of the specification. It keeps the job queue on a
``ksv_ram_1r1w``, the completion queue, the contexts, the interrupt causes
and the counters. ``abort`` is high for one cycle, the abort cycle, when an
abort names the running job. ``perf`` (``ksv_ntt_perf_t``) carries the
counter events of each cycle.

Storage and cells
-----------------

At the shipped configuration the RAM wrappers place the arrays as follows.
Each bank of a tile buffer (1,024 x 256) takes 32 ``fakeregfile_128x64``
macros, so the three buffers take 384. The twiddle table has one copy per
lane, each 2,048 x 256 on eight ``fakeram7_256x256``, so the table holds
1 Mbit, twice the 512 kbit of a single copy. The second copy is needed only
for one-column tiles, where the two lanes read different twiddles in one
cycle.
The factor and scale queues, the job queue and the store's beat FIFO take
the rest of the fakeregfile macros. The eight ``ksv_mont`` (two per lane,
two in the twiddle unit and two in the scale unit) are most of the
engine's 4.7 million cells (``make synth UNIT=ksv_ntt_top_syn BUILD=ntt``).
