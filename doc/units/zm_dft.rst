============================================
 zm_dft: streaming mixed-radix DFT and IDFT
============================================

1. Design
=========

zm_dft computes the unitary DFT or IDFT of one block of N complex samples,

    out[k] = (1/sqrt(N)) * sum_n x[n] * exp(s * 2 pi i n k / N)

with s = -1 for the DFT and s = +1 for the IDFT. N = 12 * prb_count for every
prb_count of the form 2^a 3^b 5^c up to 270, which gives the 53 sizes from 12
to 3,240. Size and direction are taken from each block. Input and output are
``cplx16_t`` in the same scale, and the output is saturated to the int16 range.
The top level instantiates the module three times.

The transform is split as N = 4K. The first stage reads the samples n2, n2 + K,
n2 + 2K and n2 + 3K of the block in one cycle, computes a radix-4 butterfly
across them and multiplies output k1 by exp(s 2 pi i n2 k1 / N). Output k1
becomes sample n2 of lane k1. Each lane then holds a sequence of K samples, and
the K-point DFT of lane k1 gives the outputs k1 + 4 k2 (k2 = 0 .. K-1). So the
four lanes run the same K-point transform in lockstep, and an output beat is
simply sample k2 of every lane.

The K-point transform is a decimation-in-frequency pipeline of six slot
stages. A slot has a radix of 1, 2, 3, 4 or 5, set per block from the size
table (radix 1 copies the data). Every stage, including the first, reads a
whole block from its own store, so a store is one wide RAM of four samples per
word and the lanes never compete for a bank. Only the input store, which is
read across the four quarters of the block, is split into eight banks. The
output stage reads the last store in natural frequency order and applies the
final scale.

Block floating point is used between stages. While a block is written into a
store, the store records how many redundant sign bits it has. The stage that
reads it shifts the block so that three guard bits remain, which keeps the
butterfly and twiddle products inside 16 bits for every input, and the shift is
added to a block exponent that travels with the block. The output stage folds
the exponent and 1/sqrt(N) into one multiply by a 15-bit constant and one
rounding shift.

Every stage runs at one word per cycle once it has started a block and never
stalls inside a block. A stage starts a block when the whole block is in its
input store and the next store has room for it. Only the input beats and the
output beats follow the stream handshakes.

The three instances have fixed roles, given below.

.. table:: Instances

   ========  =========  ======================================================================
   Instance  Direction  Blocks
   ========  =========  ======================================================================
   #0        IDFT       Equalized DFT-spread blocks of the first pass, between zm_dfe's
                        ``dft_in`` and ``dft_out``
   #1        DFT        Soft-symbol means of DFT-spread blocks of every non-final pass, both
                        contexts, between zm_dfe's ``soft_dft_in`` and ``soft_dft_out``, so
                        that the next pass reads them in the frequency domain
   #2        IDFT       Equalized DFT-spread blocks of the feedback passes, between zm_dfe's
                        ``fb_dft_in`` and ``fb_dft_out``
   ========  =========  ======================================================================

Each instance still takes the direction from every block's ``inverse`` flag,
so the roles are set by what zm_dfe sends. At the two-pass target load every
instance carries 733,824 samples per slot, 75% of its rate. With three or four
passes, #1 carries the soft symbols of both contexts at once and becomes the
limit, which slows the passes but cannot block them, because each lane's
soft blocks drain into its own soft turn ring in zm_dfe.

2. Ports
========

The ports are listed below. Both streams carry ``zm_pkg::dft_beat_t``.

==============  ========  =================  ==================================================
Port            Modport   Payload            Use
==============  ========  =================  ==================================================
``clk``         input     ``logic``          Clock
``rst_n``       input     ``logic``          Synchronous active-low reset
``in_stream``   sink      ``dft_beat_t``     Input blocks, ``last`` on the final beat
``out_stream``  source    ``dft_beat_t``     Output blocks, ``last`` on the final beat
==============  ========  =================  ==================================================

An input block has N/4 beats. Lane i of beat t holds sample 4t + i. The fields
``inverse`` and ``block`` must be the same on every beat of a block, and
``block.prb_count`` must be one of the 53 values. The block length is taken
from ``prb_count``, and ``last`` must be set on beat N/4 - 1 and only there.
The output block has the same layout with out[4t + i] in lane i of beat t. It
carries the ``inverse`` flag and the ``block`` field of its input block, and
blocks leave in the order they arrived.

While ``rst_n`` is low, ``in_stream.ready`` and ``out_stream.valid`` are low.
A reset drops every block inside the unit, including one that was partly
received, and a new block can be offered and is accepted in the first cycle
after ``rst_n`` rises.

3. Sizes
========

For a size N, K = N/4 = 2^a' 3^b' 5^c'. The six slot radices are, in slot
order 0 to 5, as many leading 1s as needed to fill six slots, then floor(a'/2)
fours, one two if a' is odd, b' threes and c' fives. No size needs more than
six. For example N = 3,240 (K = 810) uses 2, 3, 3, 3, 3, 5 and N = 12 (K = 3)
uses 1, 1, 1, 1, 1, 3.

Slot j has span m_j = K / (r_0 r_1 ... r_j) and sub-block length
n_j = r_j m_j. The size table in ``zm_dft_table_pkg`` holds these values with
the other constants below, all generated by ``rtl/dft/gen_twiddle.py``.

4. Arithmetic
=============

4.1 Notation
------------

All values are integers. ``x >> k`` is an arithmetic shift (floor division by
2^k). sat16 clamps to [-32768, 32767]. The product rounding of a complex
multiply is

    rnd14(v) = sat16((v + 2^13) >> 14)

    cmul(a, b) = ( rnd14(a.re b.re - a.im b.im), rnd14(a.re b.im + a.im b.re) )

so a factor of 16384 is exactly 1.0. Constants are rounded with
round(v) = floor(v + 0.5). The saturations in rnd14 are never reached by the
data path, because of the guard bits of section 4.4.

4.2 Twiddle factors
-------------------

Three tables of forward roots are used, with u the table index:

    R2[u] = ( round(16384 cos(2 pi u / 1024)), round(-16384 sin(2 pi u / 1024)) ),  u = 0 .. 1023
    R3[u] = ( round(16384 cos(2 pi u / 729)),  round(-16384 sin(2 pi u / 729)) ),   u = 0 .. 728
    R5[u] = ( round(16384 cos(2 pi u / 125)),  round(-16384 sin(2 pi u / 125)) ),   u = 0 .. 124

Let N = A B C with A = 2^alpha, B = 3^beta and C = 5^gamma. The table
multipliers of the size are

    M2 = ((B C)^-1 mod A) * (1024 / A) mod 1024
    M3 = ((A C)^-1 mod B) * (729 / B)  mod 729
    M5 = ((A B)^-1 mod C) * (125 / C)  mod 125    (M5 = 0 when C = 1)

where (v)^-1 mod A is the modular inverse. The twiddle factor of exponent e is

    T(e) = cmul( cmul( R2[e M2 mod 1024], R3[e M3 mod 729] ), R5[e M5 mod 125] )

for the DFT, and (T(e).re, -T(e).im) with the same T(e) for the IDFT. T(0) is
exactly (16384, 0).

4.3 Block normalization
-----------------------

Each normalization point looks at every real and imaginary part c of a whole
block (all N values at the input, all 4K values of the four lanes at a slot).
With m the bitwise OR of (c XOR (c >> 15)) mod 2^15 over the block, the
headroom is h = 15 - bitlength(m), so h = 15 for an all-zero block. The shift
is d = h - 3, except that a radix-1 slot uses d = 0. Each value is replaced by

    pre(c) = c * 2^d                                  if d >= 0
    pre(c) = floor(c / 2^k) + up,  k = -d             if d < 0

where up = 1 if the remainder c - 2^k floor(c / 2^k) is above 2^(k-1), or
equal to 2^(k-1) while floor(c / 2^k) is odd, and up = 0 otherwise. This is
rounding half to even. It is used instead of the project's round-half-up
because the shift runs on whole blocks and a half-up bias would build up in the
zero-frequency output.

The block exponent starts at E = 0 and every normalization subtracts its d.

4.4 First stage
---------------

With x' = pre(x) at the input normalization, for n2 = 0 .. K-1 and k1 = 0 .. 3

    y[k1] = sum_{n1=0..3} x'[n1 K + n2] * (s i)^(n1 k1)

which is exact (no rounding, at most 16,384 in magnitude), and

    v_k1[n2] = cmul( y[k1], T(n2 k1) )

Because pre() leaves at most 2^12 in magnitude, every sum and product of a
stage fits in 16 bits, and this is what the three guard bits pay for.

4.5 Slot stages
---------------

Slot j (j = 0 .. 5) with radix r, span m and sub-block length n = r m takes the
lane sequences v_k1 from the previous stage, normalizes the block (section 4.3)
and, for every lane, every group g = 0 .. K/n - 1, every k' = 0 .. m-1 and
every p = 0 .. r-1, computes

    a_q = pre( v[g n + q m + k'] ),  q = 0 .. r-1

    w_p = ( rnd14( sum_q a_q.re C_pq.re - a_q.im C_pq.im ),
            rnd14( sum_q a_q.re C_pq.im + a_q.im C_pq.re ) )

    v'[g n + p m + k'] = cmul( w_p, T(p k' N / n) )

with the butterfly coefficient C_pq = ( round(16384 cos(2 pi pq / r)),
round(-16384 sin(2 pi pq / r)) ) for the DFT and its conjugate for the IDFT.
The sums are exact before rnd14. A radix-1 slot therefore returns its input
unchanged.

4.6 Output
----------

After slot 5, the value of frequency k1 + 4 k2 is v_k1 at position
A(k2) = sum_j digit_j(k2) m_j, where digit_j are the digits of k2 in the mixed
radix (r_0, r_1, ..., r_5) with slot 0 least significant. With E the final
block exponent, f = floor(log2(sqrt(N))) and F = round(2^(14+f) / sqrt(N))
(so 8192 < F < 16384),

    sh   = 14 + f - E
    prod = c * F                                 for each part c of v_k1[A(k2)]
    out  = sat16( (prod + 2^(sh'-1)) >> sh' )     if sh >= 1, with sh' = min(sh, 31)
    out  = sat16( prod * 2^(-sh) )                if sh <= 0

5. Throughput and latency
=========================

The stores and their sizes are listed below. Each holds several blocks in a
ring, and a block takes consecutive addresses modulo the depth. Every store
has a block queue of 512 entries beside it, which holds the size, direction,
tag, exponent, ring address and headroom of each complete block. Together they
hold 2.88 Mbit, all in RAM wrappers.

============  ======  ===================  ======================================
Store         Count   Depth x width        Read by
============  ======  ===================  ======================================
Input         8       1,280 x 32 bits      First stage, four samples per cycle
Slot          6       2,560 x 128 bits     Slot stages 0 to 5, one word per cycle
Output        1       2,560 x 128 bits     Output stage, one word per cycle
Block queue   8       512 x 64 or 66 bits  The stage that reads the store
============  ======  ===================  ======================================

The input store holds 10,240 samples and every other store 2,560 words of four
samples. A stage reserves room for a block in the next store when it starts
reading it from its own store, and the room is released when the next stage
has read the block. A reservation is granted while the store has room for a
block of the largest size (3,240 samples or 810 words) and holds fewer than
512 blocks, so the decision never depends on the size of the waiting block. The
input applies the same rule on the first beat of a block, and ``in_stream.ready``
is low only while it fails or while ``rst_n`` is low.

A slot stage issues one read per cycle with no gap between blocks. Output p of
a butterfly group is computed five cycles after word p of the group was read,
from a history of the last nine words read. The butterfly therefore works in
the read cycles delayed by a fixed five, so a block whose radix in that slot is
smaller than the radix of the previous block starts at once, and a slot of
radix r adds 5 - r cycles to the latency. The output stage reads one word per
cycle while its 16-entry output FIFO has room for every read in flight.

Blocks of one size pass with no gap, at four samples per cycle in and out, and
so do blocks whose sizes change from one block to the next, such as the
alternating blocks of 3,240 and 36 points of dft_alternate.
Because every stage holds a whole block before it starts on it, a block that
is larger than the blocks ahead of it in the pipeline reaches the output later
than its input order alone would give, and the output pauses before it. The
input is not held up by this. While a stage reads a large block, the small
blocks behind it collect in its input store, about 270 blocks of N = 12 behind
a block of N = 3,240, and the 512-entry queues absorb them. No test has held up
the input outside reset (section 8).

The latency from the last input beat of a block to its first output beat,
with an empty pipeline and no output backpressure, is given below.

=======  =====  ===============
N        K      Latency, cycles
=======  =====  ===============
12       3      170
1,500    375    2,774
3,240    810    5,819
=======  =====  ===============

The other sizes fall on the same line, about 7 K + 150 cycles. A block that
follows a larger one leaves after it, so its latency is set by the larger
block. Blocks of N = 12 directly behind blocks of N = 3,240 took 6,626 cycles
in dft_burst.

6. Bank mapping
===============

The input store keeps sample n of a block at ring position P = base + n, where
base is a multiple of four. With q = floor(n / K) the quarter of the sample,
the bank is

    bank = { P[2], (P[1:0] + q) mod 4 }    when K is a multiple of 4
    bank = P[2:0]                          otherwise

and the row is floor(P / 8). A write beat covers four consecutive positions
inside one aligned group of four, so its banks differ in the low two bits. A
first-stage read takes n2 + j K for j = 0 .. 3. When K is a multiple of 4 the
four positions share P[1:0] and the low two bits of their banks are
P[1:0] + j mod 4. Otherwise j K mod 8 takes four distinct values, both for odd
K and for K = 2 mod 4. So no bank is read or written twice in a
cycle for any size, and the checker asserts this on every cycle.

7. Accuracy
===========

Let sigma be the root mean square of the real and imaginary parts of the input
block, in LSB, and S the number of slots with a radix above 1. For every size,
direction and input, each output part differs from the double-precision
result, saturated to the int16 range, by at most

    2 + (S + 2) * sigma / 512

and the root mean square of the error is at most 0.5 + (S + 2) * sigma / 2048.
The bound follows from the format. There are S + 2 normalization points, each
keeping the block within three bits of full scale, and each point adds rounding
noise of the order of 2^-12 of the block peak. The constants include a margin
of at least two over a sweep of the bit-true arithmetic above.

8. Measured figures
===================

Every figure below was measured with ``python3 dv/scripts/run_tests.py -k dft``,
which builds the testbench with Verilator and runs each test with assertions
on. The rate is four times the beats divided by the cycles between the first
and the last beat on that side, and a stall cycle is a cycle with
``in_stream.valid`` high and ``in_stream.ready`` low.

===============  =====================================================  ==========  ===========  ======
Test             Blocks                                                 Input rate  Output rate  Stalls
===============  =====================================================  ==========  ===========  ======
dft_steady_12    2,400 of N = 12                                        4.000       4.000        0
dft_steady_1500  19 of N = 1,500                                        4.000       4.000        0
dft_steady_3240  16 of N = 3,240                                        4.000       4.000        0
dft_rate         192 mixed, runs of 16 equal sizes and 64 random sizes  4.000       4.000        0
dft_sizes        106, all sizes ascending, both directions              4.000       3.263        0
dft_burst        300 of N = 12 and 100 of N = 24 between N = 3,240      4.000       4.000        0
dft_alternate    200, large and small sizes alternating                 4.000       4.000        0
===============  =====================================================  ==========  ===========  ======

The output rate of dft_sizes is below four because every block there is larger
than the one before it (section 5).

The accuracy bound of section 7 holds for every block of dft_sizes,
dft_stimulus, dft_mixed, dft_reset, dft_rate, dft_burst, dft_alternate and the
three steady tests. The largest ratio
of error to bound over all of them is 0.51 (N = 12, dft_steady_12), and 0.43
in dft_sizes.

9. Verification
===============

The testbench drives ``in_stream`` from a file, takes ``out_stream`` into a
file, and a post check compares each block with numpy.fft in double precision
against the bound of section 7, together with the block order, ``inverse``,
``block`` and ``last``. The tests are listed below.

===============  ==========================================================================
Test             Content
===============  ==========================================================================
dft_sizes        All 53 sizes in both directions, unit-power random data
dft_stimulus     N = 12, 24, 540, 1,500, 3,072 and 3,240, full-scale random, full-scale
                 QPSK, impulse and full-scale constant, both directions
dft_mixed        128 random sizes and directions, 20 % input gaps, 30 % output backpressure
dft_reset        Reset in the middle of a block of N = 3,240 with earlier blocks in flight,
                 then a block offered and accepted on the first cycle after reset
dft_steady_*     Back-to-back blocks of one size, no input stall allowed
dft_rate         Long mixed run, rate and latency printed
dft_burst        Long runs of N = 12 and 24 between blocks of N = 3,240, no input stall allowed
dft_alternate    Blocks of N = 3,240, 3,072, 2,916, 1,500 and 300 each followed by one of
                 N = 12 to 60, then runs of eight of N = 3,240 and eight of N = 36, no
                 input stall and an output rate of at least 3.999 samples per cycle allowed
===============  ==========================================================================

The unit has not been synthesized or timed on its own, so its pipelining for
491.52 MHz rests on the design rules of one 16x16 multiply or one add per
stage and has not been checked by a timing run.

The bound checkers assert the properties below on every cycle of every test.

=====================  ===================================================================
Checker                Property
=====================  ===================================================================
zm_dft_bank_checker    Every input beat raises four different bank write enables, every
                       first-stage read four different bank read enables
zm_dft_bank_checker    The input store never holds more than 10,240 samples or 512 blocks,
                       and its block queue is never full
zm_dft_store_checker   Reservations only with room, pops only with a block, ring bounds,
                       block queue never full
zm_dft_slot_checker    The words of a butterfly group reach the butterfly on consecutive
                       cycles, each with an index below the radix of its block
zm_dft_checker         Legal ``prb_count``, ``last`` on the final beat of each block in and
                       out, ``inverse`` and ``block`` constant in a block
zm_dft_checker         Output held while ``out_stream.ready`` is low, nothing accepted or
                       offered in reset, the output FIFO never overflows
=====================  ===================================================================

10. Testbench files
===================

The testbench reads its stimulus from ``dft_in.hex`` and writes every output
beat to ``dft_out.hex``, both in its run folder. Each line is one beat of
hexadecimal fields separated by single spaces:

==========  ======  ==========================================================
Field       Digits  Content
==========  ======  ==========================================================
inverse     1       ``inverse``
block       9       ``block`` (block_tag_t, 33 bits)
last        1       ``last``
sample 0    8       Lane 0 as {im, re}, 16 bits each
sample 1    8       Lane 1
sample 2    8       Lane 2
sample 3    8       Lane 3
==========  ======  ==========================================================

The output file has the same format, one line per output beat in output order.
The stimulus generator also writes ``dft_blocks.txt`` with one line per block
(index, ``prb_count``, ``inverse``, data kind and first beat), and the
testbench writes ``dft_timing.txt`` with one line per output block (index,
``prb_count``, cycle of the last input beat, of the first and of the last
output beat).
