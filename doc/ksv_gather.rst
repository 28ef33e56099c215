ksv_gather
==========

``ksv_gather`` takes decoded entries from ``ksv_coef``, fetches the witness
element of each over port 1, or takes it from the witness cache, and sends
each coefficient and element pair to ``ksv_small`` or ``ksv_mont``. A table
entry that missed in ``ksv_coef`` arrives pending, with a fill number and
generation instead of its coefficient, and is paired here with the fill
result that ``ksv_coef`` sends later. The witness cache is present when
``Cfg.WitnessCache`` is set. Without it every entry reads its own element.
In the shipped builds an element is 256 bits and a read beat 512 bits,
which the sections below assume. The element width follows
``Cfg.ElemWidth`` and the beat width the bus type, as described under
"Element and beat width".

Structure
---------

.. code-block:: text

    centry --> input slice --> lookup --+--> hit queue ---------+
                                 |      +--> tag + context --+  |
                                 |      +--> AR queue --> AR |  |
                                 |                           v  v
    R --> return register --> witness RAMs, ready queue --> dispatcher --> ksv_small
                          |-> line flops, data RAM          dispatcher --> ksv_mont
                          \-> fill buffer, waiting tags --> woken tags --^
    fill results ------------^

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``ksv_gather``
     - input slice, AXI request, error reduction, events, idle
   * - ``ksv_gather_lookup``
     - range and kill checks, line state, line RAM and data RAM, tag
       requests, read address
   * - ``ksv_gather_tags``
     - tag pool, candidate tag, per-tag flags, waiter counts, release rule
   * - ``ksv_gather_issue``
     - 4-entry AR queue and the AR channel
   * - ``ksv_gather_return``
     - R beat register with the state of its tag, routing of the returned
       tag and data
   * - ``ksv_gather_dispatch``
     - one per path: ready, merge and hit queues, context and witness RAM
       copies, arbiter, credits, dispatch and output registers
   * - ``ksv_gather_fill``
     - fill result register and 16-entry fill buffer, waiting and woken tag
       sets, woken head register

Normal operation
----------------

An entry passes the input slice and enters the lookup stage, where its
column is compared with the witness length and its row with ``kill_row``.
An entry at or above the kill row is dropped. An entry with a column at or
above the witness length is reported with ``StatusColumnRange`` and its row,
and dropped. Neither takes a tag.

Otherwise the entry takes the candidate tag, which the tag pool reserves one
cycle ahead as the lowest free tag, and writes its context (row, matrix, column bit 0,
coefficient) into the context RAM of its path. A read is queued with
``ARID`` equal to the tag, ``ARLEN`` 0 and ``ARBURST`` INCR. ``ARCACHE`` and
``ARPROT`` are 0. The lookup stalls when no tag is free or the AR queue is
full.

``RREADY`` is always high. A returned beat is registered together with the
path, half, primary flag and line of its tag, which are read from the
per-tag state as the beat arrives. The beat is then written into both
witness RAM copies at its tag, and the tag joins the ready queue of its
path. Reading the tag state a cycle early keeps the 256-to-1 per-tag mux off
the path into the 2,048 line flops. It is safe because a tag with a read in
flight is never allocated. For a primary, the line is also decoded in that
cycle into two registered one-hot halves of 32 bits (line bits 9:5 split by
the response, and line bits 4:0), so the update of each line flop is an AND
of one bit of each and no register drives more than about 64 loads. The dispatcher takes one source per cycle (ksv_mont one per two
cycles), reads the context and the witness element and sends the pair from
an output register. The tag is then released.

.. list-table::
   :header-rows: 1

   * - read
     - ``ARADDR``
     - ``ARSIZE``
     - element
   * - without cache, pending line of another tag
     - ``witness_base + 32 * column``
     - 5
     - half of the beat selected by ``column[0]``
   * - cache miss
     - ``witness_base + 64 * (column >> 1)``
     - 6
     - both halves
   * - cache miss, other element at or past the witness end
     - ``witness_base + 32 * column``
     - 5
     - half selected by ``column[0]``

Witness cache
-------------

The cache has 1,024 direct-mapped lines of one 64-byte beat, indexed by
column bits 10:1, with line tag bits 31:11. A line is invalid, pending on
its primary tag, or valid.

- A hit (valid line, same line tag) takes no tag. The entry goes with its
  element through the 4-entry hit queue of its path. The lookup stalls only
  when that queue is full.
- A miss (invalid line, or valid with another line tag) takes a tag, marks
  the line pending with the tag as primary and reads the beat.
- An access of either element of a pending line with the same line tag
  takes a tag, issues no read and links to the primary. The waiter and its
  primary go into the merge queue of the waiter's path. The head of that
  queue is eligible once the primary's read has returned, and the waiter
  reads the primary's witness word at its own half.
- An access to a pending line with another line tag reads its own element
  with 32 bytes and leaves the line alone.

A return of a primary writes the beat into the data RAM and marks the line
valid, or invalid after an error. It does this whatever the row of the
entries involved, because a waiter from a lower row can be linked.

The line valid and pending bits are flops and are cleared by
``job_start_i``. The line tag and primary are in a 1R1W RAM that only a
miss writes. A lookup samples the flops in the cycle it reads the line RAM
and data RAM. A one-entry bypass register carries the allocation made by the
previous lookup in that cycle, which is the only write the snapshot can miss.
A return in that cycle is ordered after the lookup, which then links and
counts as a merge.

A link is counted in the primary's waiter count in the first cycle the
lookup holds the pending state, even when it then waits for a tag. From then
on the entry is not dropped by a kill. It takes its tag and is discarded at
the dispatcher. A primary is released only when its own entry has been
dispatched or discarded, its waiter count is zero and no lookup counts a
link to it in that cycle. Each waiter decrements the count when it is
dispatched or discarded.

Storage
-------

.. list-table::
   :header-rows: 1

   * - storage
     - size
     - kind
   * - witness RAM, one copy per dispatcher
     - 256 x 512 (256 x 256 without cache)
     - ``ksv_ram_1r1w``
   * - context RAM, small path
     - 256 x 66
     - ``ksv_ram_1r1w``
   * - context RAM, Montgomery path
     - 256 x 291
     - ``ksv_ram_1r1w``
   * - cache data
     - 1,024 x 512
     - ``ksv_ram_1r1w``
   * - line tag and primary
     - 1,024 x 29
     - ``ksv_ram_1r1w``
   * - line valid and pending
     - 2 x 1,024
     - flops
   * - ready queue, per path
     - 256 x 8
     - flops
   * - merge queue, per path
     - 256 x 16
     - flops
   * - per-tag state
     - 256 x 34
     - flops
   * - fill buffer (valid, generation, failed, value)
     - 16 x 259
     - flops
   * - waiting and woken tags
     - 2 x 256
     - flops

The widths above are those of the shipped builds. At an element width W
the witness RAM is 2W bits wide (W without the cache), the Montgomery
context 35 + W, the cache data RAM 2W and each fill buffer value W.

Every return writes both witness copies, because a waiter on one path can
read a primary of the other path. The context of a tag is read only by the
dispatcher of its own path, so each context copy holds only the tags of its
path and the small copy keeps 31 coefficient bits. Each RAM sees at most one
read and one write per cycle. The witness word is a whole beat with the
cache, because a waiter may need the other element of its primary's beat.

Element and beat width
----------------------

``Cfg.ElemWidth`` (W) sets the width of every element path in the unit: the
witness RAM copies, the cache data RAM, the coefficient of the Montgomery
context RAM, the fill buffer values, the hit queues, and the dispatch and
output registers. The ports keep the 256-bit ``elem_t`` of the package. The
unit reads only the low W bits of a table coefficient and of a fill value,
and drives the bits of ``small_elem_o``, ``mont_coef_o`` and
``mont_elem_o`` above W to zero. The small coefficient keeps its 31 bits at
any W. At W = 256 the logic is that of the shipped builds.

An element takes E bytes, W/8 rounded up to a power of two, and element c
sits at ``witness_base + E * c``. A cache line holds two elements. The reads
are:

.. list-table::
   :header-rows: 1

   * - read
     - ``ARADDR``
     - ``ARSIZE``
     - W = 256
     - W = 33 (layout)
   * - one element
     - ``witness_base + E * column``
     - log2 E
     - 5
     - 3
   * - line (cache miss with both elements in range)
     - ``witness_base + 2E * (column >> 1)``
     - log2 2E
     - 6
     - 4

The beat width is taken from the ``axi_rsp_t`` type, so a wrapper can bind
a narrower bus with the same RTL. It must be a power-of-two multiple of 8E
bits that holds at least one line, or elaboration stops. An element lies in
the slot of 8E bits at its byte offset in the beat, which the column bits
below log2 of the slots per beat select, because the witness base is
64-byte aligned. The tag keeps those column bits, and the return selects the
element's slot (without the cache) or the two slots of its line (with it)
before the witness RAMs, so their width does not depend on the beat. Slot
bits above W are not read. At W = 256 and 512 bits the beat holds two slots,
column bit 0 selects one, and with the cache the beat is the line.

Pending coefficients
--------------------

``ksv_coef`` sends a table entry that missed at once, with ``pending`` set,
its fill number and the generation of that allocation, and no value. Its
result follows on ``fill_result_i`` (number, generation, failed, value), one
per fill and without backpressure. It can arrive before the entry, while the
entry waits for a tag, while its read is in flight, or after the read has
returned.

A pending entry takes a tag and reads its own element with ``ARSIZE`` 5 at
``witness_base + 32 * column`` (the element read of "Element and beat
width"). It never looks up, allocates or links in the witness cache, so no
hit or waiter ever sits in a queue for a fill. Its tag
keeps the fill number and generation in its per-tag state, in place of the
coefficient. It counts as one witness read and as one cache lookup that is
neither a hit nor a merge. Pending entries are always table entries, so
only the ``ksv_mont`` path holds them.

Fill results are registered on arrival and written into a 16-entry buffer
indexed by the fill number. The buffer keeps valid, generation, failed and
the value, is cleared by ``job_start_i`` and sits in flops. A result
overwrites its entry only after every entry of the previous allocation of
its number has been released, which ``ksv_coef`` guarantees by its free
rule, so the buffer never changes under a tag that still needs it.

When a pending tag returns, the return stage reads the buffer at the tag's
number. A buffer entry that is valid with the tag's generation, or the
result being written in that cycle, means the coefficient is there and the
tag joins the ready queue. Otherwise the tag is marked as waiting. The
buffer is read and the tag is linked in the same cycle, so the only result
that falls between the read and the link is the one in the arrival register,
and it is compared directly. Without that compare the tag would wait for a
result that has already passed. A result arriving in a later cycle finds
the tag waiting.

Each arriving result is compared with every waiting tag. All matching tags
move to the woken set in that cycle. A round-robin pick over the tag
numbers loads one woken tag per cycle into a head register, which the ``ksv_mont`` dispatcher takes as a
fourth source beside its hit, ready and merge queues. Both this pick and the
candidate's pick over 256 tags are a prefix OR in log2 steps
(``ksv_pick_first``), because a loop over the tags maps to a chain 256 deep
under the area script of the whole-block synthesis. A buffer entry that
still holds the other generation (the result of the previous allocation of
the number) does not match, so a tag of a new allocation waits for its own
result.

A pending tag whose witness read failed goes to the ready queue at once and
is reported at dispatch as any failed read, without waiting for its fill.

At dispatch the coefficient comes from the fill buffer for a pending tag and
from the context RAM otherwise. The fill number is read from the per-tag
state when the tag is popped and registered, so only a 16-way select of the
buffer value lies between the dispatch register and the output register.

Failed fills
~~~~~~~~~~~~

A failed result (SLVERR or DECERR on the fill) is kept in the buffer with
its failed bit. ``ksv_coef`` reports it with the row of the register's
allocating entry, so ``ksv_gather`` reports nothing for it. Every tag that
refers to it is discarded at the dispatcher without a credit. Tags already
waiting are woken and discarded. Tags whose reads are still in flight find
the failed entry when they return and are discarded in turn. Their rows
are at or above the reported row, so no row below it loses a product. A kill
that lands between the failed result and the discard changes nothing,
because the tag is discarded either way.

Fill releases
~~~~~~~~~~~~~

Every entry that arrived with a fill number is released exactly once on
``fill_release_o`` and ``fill_release_id_o``, registered, when it is
dispatched or discarded:

.. list-table::
   :header-rows: 1

   * - port
     - source
   * - 0
     - the lookup, for a pending entry dropped by a kill or reported with a
       column out of range (it never took a tag)
   * - 1
     - the ``ksv_mont`` dispatcher, for a pending tag dispatched or
       discarded (killed, failed read or failed fill)

Each source handles at most one entry per cycle and the ``ksv_small``
dispatcher never holds a pending tag, so no more than two releases can occur
in a cycle and none is queued. Because the count of a fill register covers
the entry until this release, a number is never reallocated while an entry
of the old allocation is still in the unit.

Dispatch, credits and kill
--------------------------

Each dispatcher arbitrates round robin between its hit queue, its ready
queue, the head of its merge queue and, for ``ksv_mont``, the woken head. It pops only while the credit count
exceeds the entries in its dispatch register, which have not taken their
credit yet. The ksv_mont dispatcher pops at most every second cycle.

In the dispatch register the entry's row is known. An entry whose read
failed is discarded and reported with its own row and
``StatusWitnessSlverr`` or ``StatusWitnessDecerr``. An entry at or above
``kill_row_i``, or of a failed fill, is discarded silently and takes no
credit. Any other entry
takes a credit and is sent in the next cycle. Credits start at
``SmallIntakeDepth`` and ``MontIntakeDepth`` and return on each
``small_credit_i`` and ``mont_credit_i`` pulse. The metadata sent with each
pair is its row and matrix, and no tag leaves the unit, because a hit holds
none.

Up to three reports can meet in one cycle (a range error and one per
dispatcher). Only the one with the lowest row is sent on ``err_o``, one cycle
later, because the job control keeps only the lowest row.

Events and idle
---------------

.. list-table::
   :header-rows: 1

   * - output
     - pulses on
   * - ``perf_wit_read_o``
     - each port 1 AR handshake, one cycle later
   * - ``perf_cache_lookup_o``
     - each entry that completes a lookup (hit, miss, merge or 32-byte read,
       including a pending entry)
   * - ``perf_cache_hit_o``
     - each hit
   * - ``perf_cache_merge_o``
     - each link to a pending line

``idle_o`` is registered and high when no tag is held, the input slice,
lookup stage, AR queue and return register are empty, both dispatchers hold
nothing, no tag waits on a fill or is woken, every credit is home and no
report or release is waiting.

Assertions
----------

- A tag is allocated only as the candidate, returns once while held and is
  dispatched or discarded once.
- The tag of an arriving beat is held and is not allocated in that cycle,
  so the state read for it is still valid at its return.
- An ARID is never reused while in flight, and every return has a read in
  flight.
- A waiter's primary is held with a nonzero waiter count at the waiter's
  dispatch, and a link is counted only on a held primary.
- The ready and merge queues never overflow, and a pushed hit is accepted.
- Credits never go below zero or above their start value.
- A return and a miss never write the same line in one cycle, a return finds
  its line pending, and a miss never allocates a pending line.
- The line valid and pending flops change only at the line of that cycle's
  allocation and the line of that cycle's return.
- The ksv_mont output never pulses in two consecutive cycles.
- A pending entry is a table entry, and in the lookup it only ever reads
  its own element.
- A returning tag is not already waiting or woken, a waiting tag is matched
  only by a result of its own number and generation, a woken tag is woken
  once, and the woken head is neither waiting nor woken.
- A result never arrives for a number whose buffer entry already holds its
  generation, nor while an entry of the previous allocation of its number
  is still in the unit.
- The buffer holds the tag's own allocation when a pending tag with a good
  read is dispatched.
- Every release names a number that an entry in the unit carries, with
  counts kept per number and generation, the ``ksv_small`` path never
  releases, and nothing is carried when the unit is idle.

Verification
------------

The unit testbench in ``dv/unit/ksv_gather`` runs in both builds. It has an
AXI memory with random latency, any return order and injected SLVERR and
DECERR, a credit model with random delay and a kill model that follows
reports by two cycles. The memory image is a hash of the address and a job
salt. Every dispatched pair (row, matrix, coefficient, element) must match an
entry sent, and every entry below the final kill row must leave exactly
once. Reported rows must name an out-of-range entry or an entry on a failed
beat. With no kill, the lookup, hit, merge and read counts must add up.

The testbench also plays the fill side of ``ksv_coef``. An allocation binds
to the lowest free fill number and toggles its generation, sends one
result, and frees the number once the result is sent and every entry that
carried it has been released. Entries of an allocation that leave after its
result are sent as hits with the value, or dropped when the fill failed,
except entries marked to stay pending, which model an entry held in the
output register of ``ksv_coef``. A failed result lowers the kill row to the
lowest row of its entries after a set number of cycles (``+fill_report``).
A pending entry must be dispatched with its allocation's value, an entry of
a failed fill never, and every release must name a number that a sent
entry still carries, counted per number, so a missing, extra or misnamed
release fails.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``random``
     - colliding columns, line tag conflicts, columns at the witness end,
       reordered rows, three jobs with different bases and lengths
   * - ``errors``
     - SLVERR and DECERR, out-of-range columns, kill in mid-job
   * - ``latency``
     - 50 to 300 cycles of latency, fast credits
   * - ``credits``
     - credits returned up to 200 cycles late, full hit queues
   * - ``long_row``
     - one row of 700 entries, tags recycled
   * - ``duplicate``
     - a column repeated two to four times within a row
   * - ``dr2``
     - waiter from a lower row on a slow primary, kill between them,
       and the primary's read failing
   * - ``window``
     - accesses in each cycle around a primary's return (cache build only)
   * - ``starve``
     - every tag busy while a waiter for a pending line waits for a tag
       past its primary's return
   * - ``merge_half``
     - waiters on the other half of a pending beat in both orders and on
       both paths, waiters on a 32-byte read at the witness end, and
       waiters held in the merge queue while their primary's line is
       replaced (cache build only), with the read, merge and hit counts
   * - ``rate_small``, ``rate_mont``
     - back-to-back entries of one path, with a minimum rate
   * - ``miss_stream``
     - uniform columns over a 2^20-element witness, so nearly every lookup
       misses and allocates while a return updates another line (cache
       build only), with a minimum lookup rate
   * - ``fill_random``
     - the ``random`` mix with 60% of table entries pending on one of the
       last six allocations, results 20 to 300 cycles after binding, and
       numbers reused all through the job (all three builds)
   * - ``fill_errors``
     - the same with 6% of fills failing, witness errors and out-of-range
       columns
   * - ``fill_latency``
     - 80% of table entries pending, reads of 50 to 300 cycles and results
       of 50 to 500 cycles
   * - ``fill_window``
     - one pending entry per round with the result landing from 8 cycles
       before the entry to 39 cycles after it, so in each cycle from before
       the entry reaches the unit to after its read has returned, at a
       fixed latency of 25 cycles. Every third round a second entry stays
       pending and arrives after the result. The run fails unless some
       return found the result, one met it in the arrival register and
       some waited
   * - ``fill_reuse``
     - a number reused while the previous allocation's result is in the
       buffer. The new entry returns 200 cycles before its own result and
       must wait for it, and a later entry takes a result that came before
       it. Each pair must share a number with opposite generations
   * - ``fill_fail``
     - a failed fill with three tags returned and three still in flight,
       an entry of it held until after the error, rows below and above
       the reported row on another fill, and a pending entry with its
       column out of range. The report lands 0 to 10 cycles
       after the error over the six jobs, so the kill meets the discard at
       each point. The kill row must end at 10
   * - ``fill_cache``
     - pending entries on a valid line and on a line pending on a slow
       primary, beside plain entries that hit and merge on them (cache
       build only). Exactly five reads, two of them 64 bytes, one hit and
       one merge

The ``rate`` tests send entries on 64 columns with no input or AR stalls, a
read latency of 20 cycles and credits returned within 8 cycles. The rate is
counted from the first entry taken to the last pair sent. ``miss_stream``
sends 20,000 small-coefficient entries with a read latency of 100 cycles,
so a read returns in almost every cycle, and also counts lookups from the
first to the last. It fails below 0.95 lookups per cycle, when fewer than
99% of lookups miss, or when no allocation meets a return. The
``rate_mont_fill`` tests send only pending table entries. With
``fill_early`` the result comes 1 to 10 cycles after the allocation binds,
so most entries leave ``ksv_coef`` as hits or find the result in the buffer.
With ``fill_late`` it comes 40 to 60 cycles after, so nearly every tag
waits and is woken. In ``fill_late`` the testbench source itself waits
about 2,000 cycles for a free fill number, because its allocations hold a
number until their last entry is released.

.. list-table::
   :header-rows: 1

   * - test
     - pairs
     - cycles, cache build
     - cycles, lite build
     - minimum
   * - ``rate_small``
     - 4,000
     - 4,031
     - 4,028
     - 0.95 per cycle
   * - ``rate_mont``
     - 2,000
     - 4,027
     - 4,027
     - 0.475 per cycle
   * - ``rate_mont_fill_early``
     - 2,000
     - 4,040
     -
     - 0.475 per cycle
   * - ``rate_mont_fill_late``
     - 2,000
     - 4,133
     - 4,131
     - 0.475 per cycle
   * - ``miss_stream``
     - 20,000
     - 20,000 lookups in 20,000 cycles
     -
     - 0.95 per cycle

For the fill pairing we applied five one-line faults to copies of the RTL,
each run against one test: no compare with the arriving result at a return
(``fill_window``), a buffer check that ignores the generation
(``fill_reuse``), a failed fill that is not discarded (``fill_fail``), no
release for a pending entry with a column out of range (``fill_fail``)
and a pending entry allowed to hit (``fill_cache``). Each fault fails its
test. Two are caught by the testbench (a hang at drain, pairs that match no
entry) and three by assertions of the RTL: the generation fault by the
check that the buffer holds the tag's own allocation at dispatch, the
missing release by the idle check of the carried counts, and the hit by the
check that a hit takes no tag. The missing release at first passed
``fill_errors``, which never drew a pending entry out of range before its
row was killed, so ``fill_fail`` was given one.

We applied eight one-line faults to copies of the RTL and ran the
cache-build tests against each: no lookup bypass, a link counted only with
the tag, a release that ignores the waiter count, line state read at the
decision instead of with the RAMs, a fixed witness half, no kill check at
the dispatcher, a witness word holding only the primary's own element, and
an allocation that waits while a return updates the line state. Every fault
fails at least one test. The late-count fault was caught only after
``starve`` was added. The own-element fault fails ``merge_half``, and the
waiting allocation drops ``miss_stream`` to 0.52 lookups per cycle.

The memory model works at the element width of the build. Each element slot
of E bytes is a hash of its address, and the expected element is the low W
bits of its slot, so the slot bits above W carry noise. Lanes outside a
narrow transfer and beat bits above the bus width are random, and so are the
bits above W of every table coefficient and fill value sent. The model
checks ``ARSIZE``, alignment and the witness range at the sizes of "Element
and beat width". Three builds run reduced widths:

.. list-table::
   :header-rows: 1

   * - build
     - configuration
     - what it adds
   * - ``gather_layout``
     - the layout wrapper ``ksv_gather_pnr`` itself: ``NumTags`` 64,
       ``WitnessCacheLines`` 512, ``ElemWidth`` 33, 128-bit beat
     - the configuration that is laid out, with a beat that is one line.
       A test fails unless the wrapper binds the configuration it
       models
   * - ``gather_wide``
     - the same fields on the 512-bit beat
     - eight slots per beat, so the line and element selects of the return
   * - ``gather_wide_lite``
     - the same without the cache
     - the element select over eight slots without the cache

``gather_layout`` runs ``random``, ``errors``, ``duplicate``,
``merge_half``, ``window`` and the fill tests ``fill_random``,
``fill_errors`` and ``fill_cache``. The two wide builds run ``random``,
``errors`` and ``fill_random``, and ``gather_wide`` also ``merge_half`` and
``fill_cache``. We applied three one-line faults to copies of the RTL, each
run against one test: a read address with the 32-byte element stride of
the full build (``gather_layout_random``), the lower slot taken for both
elements of a line (``gather_wide_random``) and an element slot that ignores
column bit 0 (``gather_wide_lite_random``). Each fails its test, the first
on reads outside the witness and the others on pairs that match no entry.

Timing
------

We synthesized the full build three times while fixing its timing, each
with ``make synth UNIT=ksv_gather`` as it stood before the per-unit wrappers,
with the fakeregfile macro libraries added to the flow configuration and the
RAM wrappers that tile arrays over 4,096 bits onto ``fakeregfile_128x64``.
Slack is the worst setup slack at the slow corner after synthesis, with
ideal clocks, read with OpenSTA from the synthesized netlist.

.. list-table::
   :header-rows: 1

   * - run
     - RTL
     - worst slack
     - failing endpoints
     - worst path
   * - 1
     - as before
     - -262 ps
     - 914
     - returned tag, per-tag line mux, decode into the line flops
   * - 2
     - tag state read as the beat arrives
     - -601 ps
     - 1,983
     - line register decoded into 2,048 line flops, with one weak
       inverter driving 68 loads
   * - 3
     - return line predecoded into two registered one-hot halves
     - -282 ps
     - 2
     - hold mux of the line register, whose net also drives the write
       address of the 64 data RAM tiles

Run 3 has 180,839 cells and 118 macros, and every other endpoint has at
least +300 ps, the least being the data RAM write address. The line
register is now loaded in every cycle, which removes its hold mux. With
that change ``make synth UNIT=ksv_gather`` gives +316.0 ps in the full
build, on the same write address, and +711.7 ps in the lite build
(``doc/synthesis.rst``).

With the fill pairing in place we ran ``make synth UNIT=ksv_gather
BUILD=full`` and ``BUILD=lite`` once each on a shared machine, and again
on the present RTL, whose element and beat widths follow the configuration.
The table gives the second runs. The first had given 222,664 cells, the
same worst path and slack and +30.1 ps of hold in the full build, and
98,581 cells and +769.7 ps on the same path in the lite build. Read into
Yosys (``proc``, ``flatten``, ``opt -full``, ``wreduce``, ``stat``), the
present RTL gives the same word-level cells as the earlier one in the full
build, and one more inverter in the lite build, so we take the 1,805 more
cells and 35 ps less slack of the lite build to come from the mapping. We
have not examined them further.

.. list-table::
   :header-rows: 1

   * - build
     - cells
     - macros
     - worst setup slack
     - worst setup path
     - hold slack, BC
   * - full
     - 223,107
     - 118
     - +316.0 ps
     - return line register to the write address of the cache data RAM,
       as before
     - +30.2 ps
   * - lite
     - 100,386
     - 30
     - +735.0 ps
     - ready queue read pointer of the ``ksv_mont`` dispatcher through the
       per-tag fill select into the dispatch register
     - +13.8 ps

A rerun of both builds on the present RTL gave 224,888 cells and +316.0 ps
on the same path with +17.8 ps of hold in the full build, and 101,951
cells and +693.0 ps in the lite build, from the ready queue read pointer to
the fill release register, with +13.9 ps of hold (``doc/synthesis.rst``).
The full-build hold now ends on a flop that drives the write data of a
context RAM macro directly.

The fill pairing added about 43,000 cells to the full build and 48,000 to
the lite build, mostly the 16 x 256 buffer in flops with its write enables
and read select, the per-tag fill state with its two 256-way selects, and
the compare of every waiting tag with each result.

Known limits
------------

- The merge queue is in order, so a waiter whose primary is slow holds back
  later waiters of the same path. Merges are rare at the targets.
- The write address of the cache data RAM fans out to 64 macros, so its
  margin depends on how synthesis buffers that net.
- The unit testbench checks the rate of each path alone, not the rate
  targets of the whole engine, which are left to the top-level tests.
- The fill checks of ``make formal`` are proved by k-induction only without
  the witness cache (``tags:fill``), at 4 tags. With the cache they are
  bounded (``tags:fillcache``, depth 12), see ``doc/formal.rst``.
- A tag discarded for a failed fill or a kill still takes a ``ksv_mont``
  dispatch slot, so a failed fill with many tags delays that path by two
  cycles per tag. A tag of a failed fill whose read is still in flight
  holds its tag until the read returns.
- Woken tags leave in round-robin tag order, not in the order of their
  returns.
- Element widths below 256 bits and beats narrower than 512 bits run only
  in the unit testbench, at ``ElemWidth`` 33 with beats of 128 and 512
  bits. No top-level test runs them, and the formal tag harness runs at 256
  bits. The unit ignores the bits of its inputs above W and does not check
  that they are zero.
- The unit is laid out at its layout configuration by
  ``make pnr UNIT=ksv_gather``, and its layout results are in
  ``doc/layout.rst``.
