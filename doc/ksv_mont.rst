ksv_mont design note
====================

``ksv_mont`` computes ``(a * b + addend) * R^-1 mod p`` with ``R = 2^ElemWidth``,
so ``R = 2^256`` in the product build. It takes one operand pair every second
cycle, never stalls and has a fixed latency. ``ksv_gather`` uses it for table
coefficients with a zero addend. The checker in ``ksv_out`` uses its own copy
and preloads the addend with ``p - Cz`` for a standard-domain row, so a
satisfied row gives exactly zero.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``in_valid_i``
     - 1
     - a pair is presented. Never asserted in two consecutive cycles
   * - ``a_i``
     - ElemWidth
     - full-width operand, must be below p
   * - ``b_i``
     - ElemWidth
     - digit-serial operand, any value below R
   * - ``addend_i``
     - ElemWidth
     - preloads the accumulator, must be below p
   * - ``meta_i``
     - ``meta_t``
     - sideband, returned unchanged with the result
   * - ``modulus_i``
     - ElemWidth
     - odd p, 64 to 255 bits at ElemWidth 256, below 2^(ElemWidth-1) otherwise
   * - ``ninv_i``
     - 64
     - ``-p^-1 mod 2^64``. Only bits 15:0 are used
   * - ``out_valid_o``
     - 1
     - one-cycle pulse exactly ``Latency`` cycles after the ``in_valid_i`` of the pair
   * - ``result_o``
     - ElemWidth
     - the reduced result, below p
   * - ``meta_o``
     - ``meta_t``
     - ``meta_i`` of the same pair

``modulus_i`` and ``ninv_i`` must hold still from the ``in_valid_i`` of the
first pair of a job until the ``out_valid_o`` of its last pair. They may
change while no pair is in flight. Only the valid bits are reset, so a reset
in mid-pipeline drops every pair in flight and nothing comes out until new
pairs have gone through.

Algorithm
---------

We use CIOS in radix 2^16 over ``D = ElemWidth / 16`` digit iterations (16
at full width), scanning the digits ``b_i`` of b against the whole of a. The
running sum starts at ``T = addend``. Iteration i computes

- ``m = (T + a * b_i) * n' mod 2^16`` with ``n' = ninv_i[15:0]``,
- ``T = (T + a * b_i + m * p) / 2^16``.

T stays in carry-save form from one iteration to the next, as a sum vector,
a carry vector and one extra low carry bit. One carry-propagate addition and
one conditional subtraction of p finish the result.

The hazard in this recurrence is the quotient digit, which needs the low
digit of ``T + a * b_i`` while T is still redundant. Resolving that digit
with an adder and then multiplying by n' would put an add and a multiply in
series on the loop. We expand the product over the redundant parts instead.

``m = S[15:0] * n' + C[15:0] * n' + low * n' + (a[15:0] * n' mod 2^16) * b_i   (mod 2^16)``

The constant ``a[15:0] * n' mod 2^16`` is computed once at entry. The four
terms form one truncated multiply-accumulate of three 16x16 low-half
products, so the low digit of T is never resolved.

After ``m * p`` is added, the low digits of the sum and carry vectors add to
0 or 2^16, because the true low digit is zero. Shifting both vectors right by
16 drops that digit, and its carry is exactly the OR of the low sum digit.
It becomes the low carry bit of the next iteration and enters the free
least significant bit of the next carry vector.

Pipeline
--------

A pair spends two cycles in each iteration stage. Pairs arrive at least two
cycles apart, so a stage never holds two pairs and its 16 multipliers are
shared between the two cycles. In the first cycle they form ``a * b_i`` and
in the second ``m * p``. The products of even digits do not overlap, nor do
those of odd digits, so each set packs into one vector. One 4:2 compressor
per stage adds the two product vectors to the carry-save sum in both cycles.

.. list-table::
   :header-rows: 1

   * - cycle after ``in_valid_i``
     - stage
     - work
   * - 1
     - entry
     - operands registered, ``a[15:0] * n' mod 2^16``
   * - 2 + 2i
     - iteration i, first cycle
     - 16 products ``a_j * b_i`` and 4:2 compression into T, quotient digit m
   * - 3 + 2i
     - iteration i, second cycle
     - 16 products ``p_j * m``, 4:2 compression, shift by one digit
   * - 2D + 2
     - total
     - T and ``T - p`` added in 64-bit pieces, with a 3:2 row that folds
       ``~p`` in first. Carries between pieces are kept open
   * - 2D + 3
     - select
     - piece carries resolved by carry select, then the choice of ``T - p``
       when ``T >= p``
   * - 2D + 4
     - output
     - ``out_valid_o``, ``result_o``, ``meta_o``

``Latency = 2 * D + 4``, which is 36 cycles at ElemWidth 256 and 12 cycles at
ElemWidth 64. The module declares it as ``localparam Latency``.

The deepest paths are a 2:1 operand multiplexer, a 16x16 multiply and two
3:2 levels in each iteration cycle, the three-product quotient accumulate in
the first cycle, and a 3:2 level ahead of a 64-bit add in the total stage.
The select stage has a 64-input AND for the piece propagate, a short carry
chain over the pieces, a 64-bit increment and a 2:1 multiplexer. The job
constants are registered once at the entry of the unit to cut the path from
the job registers, which is safe because they only change while the
pipeline is empty.

A trial synthesis at ElemWidth 64 with the stock ASAP7 flow gave 43,915
cells and 1,800 flops. Before placement, with ideal clocks and no wire load,
the worst register-to-register path at the slow corner took 1.72 ns of the
2.5 ns period. It runs from the phase flop of an iteration through its fanout
buffers, the operand multiplexer, a multiplier and the compressor. The
full-width unit meets the clock after synthesis with +853.5 ps
(``make synth UNIT=ksv_mont BUILD=lite``, ``doc/synthesis.rst``), and the
layout at ``ElemWidth`` 32 passes with +556.73 ps of setup slack at the slow
corner (``make pnr-resume UNIT=ksv_mont`` after the flow target ``grt``,
``doc/layout.rst``).
At 32 bits the final add is one 64-bit piece, so the layout holds no carry
select between pieces. The select first appears at 80 bits, and the unit
tests run it at 96 bits (``mont_w96_``).

Resources
---------

.. list-table::
   :header-rows: 1

   * - item
     - per iteration
     - total at ElemWidth 256
   * - 16x16 multipliers, full product
     - 16
     - 256
   * - 16x16 multipliers, low half only
     - 3
     - 49 (one of them at entry)
   * - 4:2 compressor
     - 272 bits
     - 16
   * - 64-bit adders
     -
     - 8 in the total stage, 8 incrementers in the select stage

A low-half multiplier is about half of a full one, so the unit holds about
280 multiplier equivalents. Every stage keeps a, the constant
``a[15:0] * n'``, the digits of b still to come and the sideband, together with
a 272-bit sum vector, a 272-bit carry vector and m. The multipliers are
plain ``*`` operators on 16-bit operands so that the flow maps them.

Bound
-----

Let ``a < p``, ``addend < p`` and ``b < R``, with ``p < 2^(ElemWidth-1)``.
By induction every iteration starts with ``T < a + p``, which holds at the
start because ``T = addend < p``. Then

``T + a * b_i + m * p < (a + p) + (2^16 - 1) * (a + p) = 2^16 * (a + p) < 2^16 * 2p``,

so the next T is below ``a + p < 2p``, and every sum that the compressors
form is below ``2^(ElemWidth+16)``. All inputs of a compressor are
nonnegative, so each partial sum is below that bound too, and the carries
that leave the top bit of a 272-bit compressor are zero. The hardware drops
them. After the last iteration ``T < 2p < 2^ElemWidth``, so one conditional
subtraction gives a result below p.

The final difference is formed as ``T - p + 2^W = S + C + low + ~p + 1``. It
reaches ``2^W`` exactly when ``T >= p``, which is the OR of the 3:2 row's top
carry and the carry out of the piece chain.

With ``a >= p`` or ``addend >= p`` the result is undefined. The assertion on
``result_o < modulus_i`` is therefore checked only for pairs that met the
contract at entry.

Assertions
----------

- ``in_valid_i`` is never asserted in two consecutive cycles.
- ``out_valid_o`` follows ``in_valid_i`` by exactly ``Latency`` cycles.
- ``result_o`` is below ``modulus_i`` for a pair with ``a < p`` and
  ``addend < p``.
- ``modulus_i`` and ``ninv_i`` are stable while a pair is in flight, p is odd
  and ``p * ninv_i = -1 mod 2^16`` when a pair enters.
- In every iteration the low digit of the sum after ``m * p`` is zero.
- T fits in ElemWidth bits and ``T - p + 2^W`` in ElemWidth + 1 bits.

Verification
------------

The unit testbench drives the full width, the reduced ElemWidth of 64, the
layout width of 32 and a width of 96, and compares every result with a
wide-integer model in the testbench. The
model computes n' and ``N = -p^-1 mod R`` by Newton iteration and
``R^-1 = (1 + p * N) / R``. Each result is also checked against the
identity ``result * R = a * b + addend mod p`` and ``result < p``, and its
cycle and sideband are checked. A Python script writes vectors computed
with galois over prime moduli, and the testbench checks both the design and
its own model against them.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``mont_edges``
     - moduli of 64 and 255 bits, the BLS12-381 scalar field, ``2^255 - 19``,
       ``2^255 - 1``, ``2^64 - 1`` and random ones, with a, addend in
       {0, 1, p - 1} and b in {0, 1, p - 1, R - 1} at the full rate. Then
       results preset through the addend to 0, 1, 2, p - 1, p - 2 and to
       values on both sides of each 64-bit boundary, which reach the final
       compare both as T and as T - p
   * - ``mont_full_rate``
     - 6,000 random pairs, one every second cycle, over 4 moduli
   * - ``mont_sparse``
     - random gaps of 2 to 120 cycles
   * - ``mont_reset``
     - reset asserted at random points in the cycle, in a valid cycle or
       with the pipeline partly full, then new pairs
   * - ``mont_checker``
     - rows as the checker issues them. A satisfied standard-domain row with
       the addend ``p - Cz`` must give 0, and a Montgomery-domain product of
       ``x * R`` and ``y * R`` must give ``x * y * R``
   * - ``mont_galois``
     - galois vectors over 6 primes
   * - ``mont_w64_*``
     - the same at ElemWidth 64 with moduli of 2 to 63 bits
   * - ``mont_w32_*``
     - the same at the layout width of 32 bits with moduli of 2 to 31 bits
   * - ``mont_w96_*``
     - the same at 96 bits, where the final add has a 64-bit and a 32-bit
       piece
