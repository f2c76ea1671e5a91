=========================================
zm_demap: soft demapper and LLR output
=========================================

1. Design
=========

zm_demap turns equalized symbols into max-log LLRs, soft-symbol means and
variances, and the per-layer reliability Delta_p. It has two input lanes. Lane 0
carries the first-pass context and lane 1 the feedback context. Each lane takes
four symbols per cycle with a per-sample weight w = 1/nu, in blocks of one layer
of one symbol of one job.

Both lanes share one arithmetic structure. A lane computes the LLR codes of
every sample in a fixed-latency pipeline. A block of a final pass is written as
packed LLR bytes into the lane's block store, which holds two blocks of the
largest size, and the output takes complete blocks from the lanes, one 512-bit
beat per cycle. A block of a
non-final pass produces no LLRs. Its LLR codes instead drive the soft-symbol
pipeline, whose means and variances leave on the soft stream, and the variances
are accumulated into Delta_p.

Lane 1 and the soft stream are used only by the feedback passes. At the top
level lane 1 takes zm_dfe's ``fb_demap_out`` (blocks of passes 1 to 3) and
lane 0 its ``demap_out`` (pass 0). ``soft_out`` goes to zm_dfe's ``soft_in``
and ``delta_out`` to zm_sched, which takes a record in every cycle. A block of
pass 0 therefore always arrives on lane 0 and a block of a later pass on lane
1, and a job's LLR blocks all come from the lane of its final pass.

The LLR of bit b of a sample is the max-log value

::

    LLR_b = w * ( min_{s: b=1} |y - s|^2  -  min_{s: b=0} |y - s|^2 )

over the 3GPP NR constellation of the block's modulation (TS 38.211, section
5.1). Positive values favour b = 0. Because the NR mapping is separable, the
value is computed per dimension from the nearest levels with the bit at 0 and
at 1, found by slicing. No constellation point is searched in hardware.

2. Ports
========

The ports are listed in the table below. Every stream is a ``zm_stream_if``
with valid, ready, last and data.

================  =========  ===================  ==============================================
Port              Modport    Payload              Use
================  =========  ===================  ==============================================
``clk``           input      ``logic``            Clock
``rst_n``         input      ``logic``            Synchronous active-low reset
``first_in``      sink       ``sym_beat_t``       Lane 0, first-pass context
``feedback_in``   sink       ``sym_beat_t``       Lane 1, feedback context
``llr_out``       source     ``llr_beat_t``       LLR blocks, ``last`` on the final beat
``soft_out``      source     ``soft_beat_t``      Soft symbols of non-final blocks
``delta_out``     source     ``delta_rec_t``      Delta_p records, ``last`` always set
================  =========  ===================  ==============================================

``soft_beat_t`` and ``delta_rec_t`` are declared in ``zm_demap_pkg``. Their
fields are given in the next table, most significant field first.

================  =========================  ============================================
Type              Field                      Meaning
================  =========================  ============================================
soft_beat_t       ``mean[3:0]``  (cplx16_t)  Soft-symbol mean, Q4.12, index = sample
soft_beat_t       ``variance[3:0]`` (16 b)   Soft-symbol variance, unsigned Q2.14
soft_beat_t       ``block`` (block_tag_t)    Tag of the block, copied from the input
delta_rec_t       ``tag`` (8 b)              Job tag
delta_rec_t       ``symbol`` (4 b)           Symbol of the block that closed the record
delta_rec_t       ``layer`` (4 b)            Layer
delta_rec_t       ``pass`` (2 b)             Pass field of the block
delta_rec_t       ``delta`` (ufloat_t)       Running Delta_p, section 6
================  =========================  ============================================

An input block has N = 12 * prb_count samples, four per beat (sample 4i + k in
slot k of beat i), and ``block`` must be the same on all of its beats. N is
always a multiple of four. The modulation comes from ``block.modulation``.

3. LLR arithmetic
=================

3.1 Constants
-------------

The constants of each modulation are given in the next table. Qm is the number
of bits per symbol, m = Qm/2 the bits per dimension and L = 2^m the levels per
dimension.

==========  ===  =====  ==  =====  ===
Modulation  Qm   C      q   K      k
==========  ===  =====  ==  =====  ===
QPSK        2    23170  14  32768  0
16QAM       4    25905  13  52429  3
64QAM       6    26545  12  49932  5
256QAM      8    26703  11  49345  7
==========  ===  =====  ==  =====  ===

C * 2^-q approximates c = sqrt(2), sqrt(10), sqrt(42) or sqrt(170), the inverse
of the normalization, and K * 2^-(16+k) approximates 1/c^2.

3.2 Levels and bits
-------------------

Each dimension is an L-level PAM with levels a = -(L-1), ..., -1, 1, ..., L-1.
Dimension bit j (j = 0 .. m-1) is symbol bit b_{2j} for the real part and
b_{2j+1} for the imaginary part. With s_j = 1 - 2 b_j the level is

::

    a = s_0 * (2^(m-1) - s_1 * (2^(m-2) - ... - s_{m-1}))

which is the TS 38.211 mapping with the normalization removed (for m = 1 the
level is s_0).

Region r (0 .. L-1) is the interval around level a_r = 2r - L + 1. For bit j of
region r, let v be the value of bit j at level a_r. Then a_v = a_r, and a_(1-v)
is the level whose bit j is 1 - v and which is nearest to a_r. The nearest such
level is unique for the reflected Gray code. D = a_0 - a_1 and S = a_0 + a_1
are small integers, and D is even and not zero.

3.3 Steps
---------

The following steps give one LLR code bit-exactly. Y is the int16 real or
imaginary part of the sample and the weight is w = M * 2^(E - 15) (M unsigned
16 bits, E signed 8 bits). All operations are on unbounded integers,
``>>>`` is an arithmetic shift right (floor division by a power of two) and
lzc31(u) is the number of leading zeros of u as a 31-bit number.

#. P = Y * C and x = P >>> (q - 8). x is the scaled coordinate y*c with 20
   fraction bits.
#. r = min(max((x >>> 21) + L/2, 0), L - 1).
#. t = 2x - S * 2^20, with D and S from region r and bit j.
#. neg = (D < 0) xor (t < 0), and u = (abs(D) / 2) * abs(t).
#. If u = 0, then n = 31 and um = 0. Otherwise n = lzc31(u) and
   um = (u * 2^n) >>> 15, which has bit 15 set.
#. Wm = (M * K + 2^15) >>> 16.
#. Pr = um * Wm and s = E - 17 - k - n.
#. If s >= 0, mag = min(Pr * 2^s, 127). If s < 0,
   mag = min((Pr + 2^(-s-1)) >>> (-s), 127).
#. code = -mag if neg, else mag. A block with ``erasure`` set gets code = 0 for
   every bit.

The code is the LLR in units of 0.25 (LLR = code / 4), so the LSB is 0.25 and
the range is [-31.75, 31.75]. The code -128 is never produced.

3.4 Accuracy
------------

Against the exact max-log value computed in double precision from the same Y
and w, the value before the final rounding (Pr * 2^s) differs by at most

::

    delta = 4 * (w / c^2) * (abs(D) + 2) * (2 * x_real * e_c + 2^-19) + abs(v) * 2^-13

in LSB units, where x_real = abs(y) * c, v is the exact value in LSB units, D is
the slope factor of the exact nearest levels (section 3.2) and e_c is the
relative error of C * 2^-q (at most 2.1e-5). The term abs(D) + 2 covers the
neighbouring region, which the hardware may choose near a region boundary. The
testbench requires every code to lie between the rounded and saturated values
of v - delta and v + delta. Where no rounding tie lies within delta of v, that
is exactly the rounded and saturated exact value. Note that delta grows with w,
so for very large weights only the saturated codes and the sign are checked
tightly near a decision boundary.

4. Soft symbols
===============

4.1 Tables and constants
------------------------

Soft symbols are computed from the LLR codes of section 3 with the bits taken
as independent, so that E[1 - 2b] = tanh(c / 8) for code c. Two tables of 128
entries are used, both generated by ``rtl/demap/zm_demap_tanh_gen.py``:

* T(c) = min(floor(tanh(c / 8) * 2^15 + 0.5), 32767), with T(-c) = -T(c).
* U(c) = min(floor(2^15 / cosh(c / 8)^2 + 0.5), 32768), with U(-c) = U(c).

The per-modulation constants of the soft path are given in the next table. K
and k are those of section 3.1, and R * 2^-(15+m) approximates 1/c.

==========  ===  =====  ==  ==  ==
Modulation  m    R      F   z   r
==========  ===  =====  ==  ==  ==
QPSK        1    46341  15  14  16
16QAM       2    41449  14  15  16
64QAM       3    40450  13  15  16
256QAM      4    40211  12  16  15
==========  ===  =====  ==  ==  ==

4.2 Steps
---------

With the level mapping of section 3.2, B_m = 1 and B_k = 2^(m-k) - s_k B_(k+1)
give the level a = s_0 B_1. The mean of B_(m-i) is built up as E_i (F fraction
bits, unsigned), and the variance is summed without cancellation as
var(a) = sum over k of (1 - t_k^2) E[B_(k+1)]^2. For one dimension with codes
c_0 .. c_(m-1):

#. E_0 = 2^F.
#. For i = 1 .. m-1, with h = 2^i and j = m - i:
   p = (T(c_j) * E_(i-1) + 2^14) >>> 15 and E_i = h * 2^F - p.
#. For k = 0 .. m-1, with G = E_(m-1-k):
   S_k = (G^2 + 2^(15-2k)) >> (16 - 2k) and
   W_k = (U(c_k) * S_k + 2^(2k)) >> (2k + 1).
#. A = (E_(m-1) * R + 2^15) >> 16 and
   mean = (T(c_0) * A + 2^17) >>> 18, in Q4.12.

For the symbol, with the W_k of both dimensions:

#. V = the sum of all W_k of the real and imaginary dimensions.
#. Vn = min((V + 2^(z-1)) >> z, 65535).
#. variance = (Vn * K + 2^(r-1)) >> r, unsigned Q2.14.

4.3 Accuracy
------------

Against the same formula in double precision (exact tanh and 1/c, the same LLR
codes), the worst-case error analysis gives at most 0.81 LSB (2^-12) for each
part of the mean and 6.8 LSB (2^-14) for the variance, both for 256QAM, where
the rounding of the nested means dominates. The testbench requires the mean
within 1 LSB and the variance within 8 LSB, and each Delta_p record within
2^-11 plus 2^-14 of its value.

5. Block store and output
=========================

Each lane has a block store of 810 words of 512 bits, enough for two blocks of
3,240 samples at 256QAM, used as a ring. The first beat of a final-pass block
carries ``prb_count`` and ``modulation``, from which the lane forms the block's
size of ceil(N * Qm / 64) words. The lane accepts that beat only while the
block's own words are free and fewer than 32 blocks are held. Each lane takes
its input through a buffer of two beats, so the ready of the port comes from
the buffer's fill and not from this decision. The block then
reserves its words behind the previous reservation, and the rest of the block
is accepted without a stall. The packed LLR bytes are written into the
reserved words, and the block is complete when its last word is written. A
lane accepts a beat of a non-final block only while its soft FIFO (40 beats)
has room for every beat in flight.

The output reads one word per cycle from a complete block. Each lane store
takes its read address and enable from registers of its own, loaded when the
word is issued, so the word is read in the next cycle. Whole blocks are
taken from the lanes in turn at block boundaries. When both lanes hold a
complete block, the lane that did not send the previous block goes next. Each
lane sends its blocks in input order. Each word returns to the lane's free
count two cycles after it is read, and a block's descriptor is freed when its
last word is read.

At the full input rate lane 0 takes one beat in every cycle. A slot of a
270-PRB and a 3-PRB DFT-spread job at 256QAM brings, in each symbol, the
405-word blocks of the first job and then up to 16 blocks of 5 words of the
second, which arrive while the last 405-word block is still being read. The
small blocks fit beside it in the store and in the 32 descriptors, and the
words it frees while they arrive make room for the first 405-word block of the
next symbol, so the lane does not refuse a beat.

An output block has N * Qm LLRs in ceil(N * Qm / 64) beats. LLR number n of the
block is bit n mod Qm of sample floor(n / Qm), and it is byte n mod 64 of beat
floor(n / 64), in bits 8k+7:8k. ``keep`` is all ones except on the final beat,
where its low ((N * Qm - 1) mod 64) + 1 bits are set. Bytes outside ``keep`` are
zero. ``user`` is filled from the block tag as in the next table.

================  ==========================================
llr_user_t field  Value
================  ==========================================
``tag``           ``block.tag``
``symbol``        ``block.symbol``
``layer``         ``block.layer``
``pass``          ``block.pass``
``erasure``       ``block.erasure``
``error``         0
``reserved``      0
================  ==========================================

The soft stream carries the blocks of both lanes, one whole block at a time,
chosen by the same round-robin rule as the LLR output. Each lane keeps its own
block order. A soft beat holds the four samples of the matching input beat, and
``last`` marks the final beat of a block.

6. Delta_p
==========

Delta_p is kept per lane for every job tag and layer in a table of 4,096
entries, each with a valid bit (cleared by reset), a pass, a symbol, a sum and a
count. When the last beat of a non-final block has passed the soft pipeline, the
block sum B (the sum of the block's N variances) updates entry (tag, layer):

* A new record starts (sum = B, count = N) when the entry is not valid, its pass
  differs from ``block.pass`` or ``block.symbol`` is not above its symbol.
* Otherwise sum = sum + B and count = count + N.

The entry takes the block's pass and symbol, and a record goes out on
``delta_out``. Its value is the running mean sum * 2^-14 / count, as a ufloat_t
(value = mant * 2^(exp - 15)), computed bit-exactly as follows:

#. If sum = 0, the result is the clamp value below.
#. ns = lzc32(sum), num = (sum * 2^ns) >>> 16, nc = lzc16(count) and
   den = count * 2^nc.
#. qt = floor(num * 2^16 / den). If qt >= 2^16, then mant = qt >>> 1 and
   exp = 2 - ns + nc. Otherwise mant = qt and exp = 1 - ns + nc.
#. If exp < -12, the value is clamped to 2^-12 (mant = 32768, exp = -12).

Because the symbols of a job's pass ascend, the record of the job's last symbol
in the pass holds the job's Delta_p. zm_sched knows the job's symbol mask and
takes that record. A reused tag whose stale entry has the same pass and a lower
symbol would be accumulated into, so a tag must not be reused within one pass of
one context.

``delta_out`` must not be held off for long. Each lane holds four records, and
a record is lost (and a checker fires) when a fifth arrives. The records of the two lanes are merged with lane 1 first.

7. Special cases
================

A block of a final pass produces no soft symbols and no Delta_p record. A block
with ``erasure`` set is processed with all codes zero. In a final pass it gives
a full-length block of zero LLRs with ``erasure`` set in ``user``. In a
non-final pass it gives soft symbols with mean 0 and variance near 1 and is
counted in Delta_p.

Reset empties the block stores, clears the Delta_p valid bits and drops all
blocks in flight. No port accepts or offers a transfer during reset. In the
first cycle after reset both lanes accept the first beat of a block.

8. Testbench
============

The testbench (``dv/tb/demap``) drives both lanes from vector files written by
``demap_gen.py`` and checks the dumps with ``demap_check.py``, an independent
double-precision max-log model in numpy that searches every constellation point.
The output stream gets random backpressure, and a cycle watchdog ends a hung
test.

8.1 Vector and dump files
-------------------------

Every file is text, one record per line, with decimal fields separated by
spaces. The formats are given in the next table.

================  ==========================================================================
File              Fields of one line
================  ==========================================================================
``lane0.txt``     ``gap cmd tag symbol layer pass final erasure mod prb`` then four times
``lane1.txt``     ``re im exp mant``; one input beat, ``gap`` idle cycles before it, ``cmd`` 1
                  asserts reset after this beat is taken
``llr.txt``       ``epoch tag symbol layer pass erasure error last keep_count`` then 64 codes
``soft.txt``      ``epoch lane tag symbol layer pass last`` then four times ``re im var``
``delta.txt``     ``epoch tag symbol layer pass exp mant``
================  ==========================================================================

``epoch`` counts the resets applied by the testbench. ``lane`` in ``soft.txt``
is the input lane of the block, found by its tag, symbol, layer and pass, which
the generator keeps unique. ``keep_count`` is the number of bits set in
``keep``. Codes and the exponent are signed decimal numbers.

8.2 Tests
---------

The tests of ``dv/tb/demap/tests.list`` are described in the next table. They
run with ``python3 dv/scripts/run_tests.py -k demap_``.

=====================  =================================================================
Test                   Stimulus
=====================  =================================================================
demap_mods             Every modulation, noise-free and noisy points, N = 12, 1,500 and
                       3,240, both lanes with interleaving at block boundaries
demap_weights          Weights from 2^-20 to 2^40 and beyond, zero weights, points far
                       outside the constellation
demap_soft             Non-final blocks of every modulation, soft symbols and Delta_p
demap_backpressure     Output ready 40 %, erasure blocks in both kinds of pass
demap_reset            Reset in mid-block, then a block on both lanes in the first
                       cycle after reset
demap_throughput       Lane 0 with 256QAM final blocks and lane 1 with 64QAM non-final
                       blocks, N = 3,240, no gaps, no input stall allowed
demap_small            Back-to-back blocks of N = 36 (lane 0) and N = 12 (lane 1)
demap_single           Back-to-back blocks of N = 12 and 36 on lane 0 alone, QPSK and
                       256QAM, no input stall allowed
demap_behind_max       Lane 0 alone, two symbols of four 256QAM blocks of N = 3,240
                       followed by 16 blocks of N = 36, no gaps, no input stall allowed
=====================  =================================================================

Every test also checks TKEEP, the zero bytes outside it, the user fields, the
block order of each lane and, through the bound checkers, the stream protocol.
The testbench fails a test when the output stays idle for more than three cycles
while a complete block waits.

9. Measured figures
===================

The figures below were measured with ``python3 dv/scripts/run_tests.py -k demap_``
and read from the simulation logs. The pipeline depths are those of the RTL.

======================================================  =====================
Figure                                                  Value
======================================================  =====================
Input buffer, input register and LLR pipeline           12 cycles
Soft-symbol pipeline after the LLR codes                20 cycles
Input stall cycles, demap_throughput                    0
Input stall cycles, demap_mods and demap_backpressure   0
Input use with N = 36 blocks at 256QAM, demap_small     100 % (0 stalls)
Input use with N = 12 blocks at 256QAM, demap_small     100 % (0 stalls)
Input stall cycles, demap_single                        0
Input stall cycles, demap_behind_max                    0
Longest output wait with a complete block (all tests)   3 cycles
LLR codes compared, all tests                           521,328
Codes within the error bound of a rounding tie          4,641 (0.89 %)
Other codes differing from the exact max-log value      0
Largest soft mean error (all tests)                     0.79 LSB
Largest soft variance error (all tests)                 1.9 LSB
Largest Delta_p error (all tests)                       3.0e-5
======================================================  =====================

The registered read address of the lane stores adds one cycle to the longest
output wait, which now equals the limit of three cycles that the testbench
allows.

In demap_small the two lanes ask for 1.22 output words per cycle. The 40
blocks of each lane fit in its store and its 32 descriptors, so neither lane
waits in this test, but a longer run of such blocks would hold the lanes to
the output rate. A single lane with back-to-back blocks of 12 and 36 samples
runs without a stall (demap_single). In demap_behind_max the 16 small blocks
and the next symbol's first 405-word block enter while a 405-word block is
being read, 6,768 input beats in 7,326 cycles with no stall. Run the same way
on the former lane, which admitted a final-pass block only while 405 words
were free and held eight descriptors, the test failed with 816 stall cycles.

At the top level, ``top_full_load_small`` (``make test-long``) sends two
loaded small-build slots at one beat per cycle. Lane 0 refused the output of
DFT #0 in no cycle, against 408 cycles in each job symbol with the former
admission rule.
