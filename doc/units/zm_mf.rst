=====================================================
zm_mf: matched filter
=====================================================

1. Design
=========

zm_mf computes the matched filter mf = C^H y for every resource element (RE)
of a job on one symbol, with C = D^-1 H from the channel store and y from the
slot store, and writes mf back into the slot-store row of that RE.

The unit works on groups of four consecutive subcarriers. A group lies in one
PRB, so its four REs share the antenna exponents, and it lies in one granule
of 4 or 12 subcarriers, so they share C. In every cycle the array takes one
channel store word (four antennas, 16 layers) and multiplies it with the
samples of the same four antennas for all four REs. That is 4 x 4 x 16 = 256
complex products per cycle in the large build and 128 in the small one (8
layers). A group takes NUM_ANT/4 cycles, which is 4 cycles per RE in the large
build and 2 in the small one.

Each product is shifted by the difference between its antenna's exponent and
the largest exponent of the PRB, rounded, and summed over four antennas in a
two-level adder tree. Four accumulators per layer collect the sum over the
group's words. A finished group is copied into one of two result banks (three
in the small build, whose groups end every 8 cycles), and every RE is then
normalized to 16 bits with its own exponent and written to the slot store.

Reads run ahead of the array. The channel store, slot store and exponent
store each have an address queue and a data queue, and every read is issued
against a credit for its data, so read data is never refused.

2. Ports
========

The ports are listed in the table below. Streams are ``zm_stream_if`` and
memory ports are ``zm_mem_if`` requesters. Types without a package name are in
``zm_mf_pkg``.

===========  ==========  =====================  ======================================================
Port         Direction   Type                   Use
===========  ==========  =====================  ======================================================
``clk``      input       ``logic``              Clock
``rst_n``    input       ``logic``              Synchronous active-low reset
``req``      sink        ``mf_req_t``           One job on one symbol
``slot_rd``  requester   19-bit address, 512    Sample beats from the slot store
``exp_rd``   requester   14-bit address, 256    Antenna exponents per PRB and symbol
``chan_rd``  requester   15-bit address, 2,048  Channel store words of C
``mf_wr``    requester   17-bit address, 520    mf words into slot-store rows
``done``     source      ``mf_done_t``          One beat per request, in request order
===========  ==========  =====================  ======================================================

Parameters ``NUM_ANT`` and ``NUM_LAYER`` select the build (64/16 or 32/8).

3. Formats
==========

3.1 Requests and completion
---------------------------

A request covers all REs of one job on one symbol. Its fields are listed
below, most significant first.

==================  ======  ================================================================
Field               Bits    Meaning
==================  ======  ================================================================
``chan_store_exp``  8       exp_C of the job, from zm_gram's ``store_done`` beat
``granule``         4       Granule size, 4 or 12
``prb_count``       9       PRBs of the job
``prb_start``       9       First PRB of the job
``symbol_mask``     14      Symbol mask of the job
``symbol``          4       Symbol to process, 0 to 13
``buffer``          1       Slot buffer, for the slot store and the channel store
``job_tag``         8       Job tag
==================  ======  ================================================================

When bit ``symbol`` of ``symbol_mask`` is clear, the request makes no access
and only produces its completion beat. A ``mf_done_t`` beat holds, most
significant first, ``skipped`` (1 bit, set for a masked symbol), ``symbol``
(4), ``buffer`` (1) and ``job_tag`` (8). It is sent after the store has
granted the request's last write. Requests complete in order.

3.2 Store views
---------------

The unit addresses the stores as given in the next table, with b the buffer,
s the symbol, k the subcarrier (0 to 3,275), g the sample beat (0 to A-1 with
A = NUM_ANT/16) and W = NUM_ANT/4 channel store words per granule. The slot
store addresses are the slot store views of ``zm_pkg``, written as their
fields, most significant first.

=============  ===========================================  ==================================================
Store          Address                                      Word
=============  ===========================================  ==================================================
Slot store     ``slot_beat_addr_t`` {b, s, k, g}            Antennas 16g to 16g+15 of the RE, antenna 16g+i in
(read)                                                      bits 32i+31 to 32i as ``cplx16_t``
Exponents      ``slot_exp_addr_t`` {b, s, floor(k / 12)}    Antenna a's 4-bit exponent in bits 4a+3 to 4a
Channel store  (b * 819 + n) * W + j                        zm_gram's layout, antennas 4j to 4j+3
Slot store     ``slot_row_addr_t`` {b, s, k}                ``mf_word_t``, section 3.3
(write)
=============  ===========================================  ==================================================

The slot granule index n counts units of four subcarriers from subcarrier 0
of the slot. It is floor(k / 4) for granule 4 and 3 * floor(k / 12) for
granule 12, so jobs of one slot with different granule sizes never share a
store granule. zm_gram stores a job with ``first_granule`` = 3 * ``prb_start``
under the same rule.

3.3 mf word
-----------

The mf word is 520 bits. Layer p is in bits 32p+31 to 32p as ``cplx16_t``
(real part low), and bits 519 to 512 hold the signed exponent exp_mf of the
RE, so that mf_p = m_p * 2^(exp_mf - 15). This is ``zm_pkg::mf_word_t``.
Layers at or above ``NUM_LAYER`` are zero, and layers at or above the job's
layer count are zero because their C is zero. The slot store keeps the word in
the mf field of the RE's row, beside the samples.

3.4 Channel store
-----------------

The channel store itself is ``zm_mf_chan_store``. It has a write port for
zm_gram and a read port for zm_mf, both ``zm_mem_if`` responders with a 15-bit
address and 2,048-bit data, and it holds one single-port bank per slot buffer
(819 * W words each, built from ``zm_ram_sp``). A read is always granted and
its data returns in the next cycle. A write is granted unless a read of the
same bank is requested in that cycle, so zm_gram only waits when it writes the
buffer that zm_mf is reading, which happens only when tables arrive late. The
port use is summarized below.

==============  ==========  ===============================================
Port            Direction   Use
==============  ==========  ===============================================
``clk``         input       Clock
``rst_n``       input       Synchronous active-low reset, no grant while low
``write_port``  responder   Writes from zm_gram's ``chan_store``
``read_port``   responder   Reads from zm_mf's ``chan_rd``
==============  ==========  ===============================================

The parameter ``NUM_GRANULES`` (default 819) sets the bank depth and exists so
that the store can be tested at a small size. The buffer is always decoded at
819 * W, and granules at or above ``NUM_GRANULES`` must not be used.

4. Arithmetic
=============

Rounding is round half up, floor(x + 1/2), and sat16 clamps to [-32768, 32767].

For the PRB of an RE, let e_a be the exponent of antenna a, e_max the largest
of them and d_a = e_max - e_a. With c_ap the channel store entry and y_a the
sample, each antenna contributes, for the real and imaginary part separately, ::

    P     = conj(c_ap) * y_a                 exact, at most 2^31 per part
    t_a   = floor(P / 2^(d_a + 7) + 1/2)

and the sum R_p = sum over a of t_a is exact in 32 bits, because each t_a lies
within 2^24 in magnitude and there are at most 64 antennas. For each RE, let n be the largest bit
length of R ^ (R >> 31) over the real and imaginary parts of all layers (the
magnitude bits of a two's complement value, 0 for an all-zero RE) and k = n -
15, which lies in [-15, 16]. Then ::

    m_p    = sat16(floor(R_p / 2^k + 1/2))   for k > 0
    m_p    = sat16(R_p * 2^-k)               for k <= 0
    exp_mf = sat8(k + 7 + exp_C + e_max)

with sat8 clamping to [-128, 127]. The largest part of a non-zero RE lies in
[16384, 32767] in magnitude.

Against the exact sum of conj(C_ap) * Y_a in double precision, with C_ap =
c_ap * 2^(exp_C - 15) and Y_a = y_a * 2^e_a, each part satisfies ::

    |m_p - mf_p / 2^(exp_mf - 15)| <= 1/2 + 2^-k * NUM_ANT / 2

where the 1/2 is absent for k <= 0 and a value beyond the int16 range is
compared after clamping.

5. Flow control
===============

The read sequencer issues one channel store word and one sample beat per
cycle, and one exponent word at the start of each PRB. It waits for a credit
of the data queue that the read will fill: sixteen channel store words, four
sample beats for each of the four REs of a group, and two exponent words.
These depths keep the array at full rate for a store read latency of up to
four cycles. Sample beats are read in the order (g, RE 0), (g, RE 1), (g, RE
2), (g, RE 3) for g = 0 to A-1, which is the order in which the array needs
them.

A channel store word is used only when the sample beats of its four REs have
arrived, so its credit returns L + 6 cycles after its read is issued, where L
is the slot store read latency. The slot store of zm_ingest answers in 4
cycles, so the channel queue needs 10 credits for one word per cycle. With 8
credits the array ran at 8 words in every 10 cycles, which is 5 cycles per RE
in the large build and 2.5 in the small one.

The array starts a group only when a result bank is free, and it takes a new
exponent word at the first group of each PRB. Writes pass through a four-entry
queue, and a bank is drained one RE per cycle while the queue has room. The
last write of a request is held until its completion beat can be sent.

Reset returns all control state to idle and empties every queue. No port is
active while ``rst_n`` is low, and a request can be accepted in the first
cycle after reset. Read data that returns after reset has been asserted is
dropped, so the reset pulse must be longer than the store read latency.

6. Special cases
================

An antenna with all-zero samples or all-zero C contributes nothing. Samples
and C at full scale (including -32768 in both parts) stay within the bounds
of section 4, which are the guard bits: 7 bits are dropped from each product
and the 32-bit sum of 64 terms reaches at most 2^30. An antenna whose exponent
is 15 below the largest is shifted by 15 more bits and contributes only its
rounded top bits. An all-zero RE is written as zeros with k = -15.

7. Verification
===============

7.1 Testbench
-------------

The testbench (``dv/tb/mf``) drives requests from a file and models the three
stores as in-order read ports with random grant stalls. Their read latencies
are the plusargs ``+slot_latency``, ``+exp_latency`` and ``+chan_latency``, from
1 to 8 cycles, two cycles unless a test sets them, so one model serves every
latency. The rate tests set them to the latencies of
the stores at the top level, 4 cycles for the slot store and the exponent
store and 1 cycle for the channel store. A Python generator writes the requests, the store images and the
expected inputs, and a numpy script checks every written row against the
bound of section 4, the normalization, zero layers above the build, one write
per expected row and no other, and the completion beats in request order. The
same script compares every written word bit for bit with a model of section 4,
and every test matched it exactly. The testbench has a cycle watchdog and fails on a read of a word that the
generator did not load. Its dumps are given below.

==============  ================================================================
File            Line format
==============  ================================================================
``mf.txt``      ``M cycle addr word``, the mf word in 130 hex digits
``done.txt``    ``D cycle done``, the ``mf_done_t`` in hex
``events.txt``  ``R cycle`` at reset, ``P writes cycles`` between the first and
                the last write
==============  ================================================================

7.2 Tests
---------

The tests below are in ``dv/tb/mf/tests.list`` and all of them passed with
``python3 dv/scripts/run_tests.py -k mf_``.

=========================  =======  ============================================================
Test                       Build    Contents
=========================  =======  ============================================================
mf_random_large            64/16    Four jobs on both buffers, granules 4 and 12, 16 and 8
                                    layers, masked symbols, 20% grant and done stalls
mf_random_small            32/8     As above with 8 and 4 layers
mf_special_large           64/16    Silent and saturated antennas, exponents 0 and 15 in one
                                    PRB, all-zero REs, a symbol with all exponents zero, PRB 272
mf_special_small           32/8     As above
mf_backpressure            64/16    Random jobs with 60% grant and done stalls
mf_grant_stall             64/16    Random jobs with 75% grant stalls on every port
mf_write_hold              64/16    Random jobs with the write grant held low for 200 cycles
                                    in every 400, so that the output queue fills
mf_reset_large             64/16    Reset during a job, then a request in the first cycle after
mf_reset_small             32/8     As above
mf_perf_large              64/16    One job of 40 PRBs, no stalls
mf_perf_small              32/8     As above
mf_rate_g4_large           64/16    Two jobs of 270 and 3 PRBs with granule 4 on symbols 0 and
                                    1, back to back with no stalls, store latencies of the top
                                    level
mf_rate_g12_large          64/16    As above with granule 12
mf_rate_g4_small           32/8     As mf_rate_g4_large
mf_rate_g12_small          32/8     As mf_rate_g12_large
mf_chan_store_large        64/16    Channel store at 8 granules per bank, 20,000 cycles of
                                    random reads and writes on both banks against a model
mf_chan_store_small        32/8     As above
mf_from_gram_large         64/16    zm_gram writes two uplink jobs (granules 4 and 12) into
                                    the channel store, and zm_mf filters three job symbols with
                                    the exponent from ``store_done``, checked against
                                    (D^-1 H)^H y in double precision within the C bound of the
                                    zm_gram specification plus the bound of section 4
mf_from_gram_small         32/8     As above
mf_from_gram_slot_large    64/16    As mf_from_gram_large with two jobs in one slot buffer,
                                    granule 4 on PRBs 0 to 9 and granule 12 on PRBs 10 to 19
mf_from_gram_slot_small    32/8     As above
=========================  =======  ============================================================

7.3 Measured figures
--------------------

The throughput was measured between the first and the last write, over 480
writes in the perf tests and 6,552 in the rate tests. The target is one
sample beat of 16 antennas per cycle, the input rate of the build, which is 4
cycles per RE in the large build and 2 in the small one.

=========================  =====  ======  ==================================
Figure                     Build  Target  Measured
=========================  =====  ======  ==================================
Cycles per RE              64/16  4       3.98 (``-k mf_perf_large``)
Cycles per RE              32/8   2       1.99 (``-k mf_perf_small``)
Cycles per RE, granule 4   64/16  4       4.00 (``-k mf_rate_g4_large``)
Cycles per RE, granule 12  64/16  4       4.00 (``-k mf_rate_g12_large``)
Cycles per RE, granule 4   32/8   2       2.00 (``-k mf_rate_g4_small``)
Cycles per RE, granule 12  32/8   2       2.00 (``-k mf_rate_g12_small``)
=========================  =====  ======  ==================================

With a channel queue of 8 words, the rate tests of the small build measured
2.50 cycles per RE for both granules.

The largest error across the unit tests was 0.95 of the bound. The slot store
and the exponent store are zm_ingest's, and the unit tests check the views of
section 3.2 against the testbench's models of them. No test yet runs zm_mf
against zm_ingest.
