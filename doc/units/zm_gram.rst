=====================================================
zm_gram: noise weighting and Gram matrices
=====================================================

1. Design
=========

zm_gram turns channel tables into the matrices that the inverter and the
matched filter need. For every granule of an uplink job it forms the weighted
channel C = D^-1 H, writes it to the channel store, and computes the weighted
Gram G = H^H D^-1 H. For every PRB of a downlink job it computes the plain Gram
sum_a h_a h_a^H. Only the upper triangle leaves the unit, with one shared
exponent per matrix.

A granule is one channel estimate per antenna, so its table holds NUM_ANT rows
of 16 layers. Rows are taken one per cycle. Each row of an uplink job is scaled
by its antenna weight d_a = 1/sigma_a^2 and rounded back to 16 bits, then both
the weighted row and the plain row are placed in a slot register of eight
antennas. There are three slots, so the loader can fill one while the array
works on two. The array multiplies eight antennas by E entries per cycle
(E = NUM_ANT/8), sums over the eight antennas in an adder tree and adds the
result into an accumulator bank. A granule takes NG x NUM_ANT/8 cycles, with NG
= NE/E entry groups and NE = L(L+1)/2 entries for L = NUM_LAYER layers.

The table below gives the shape of the two builds.

=========================  ===========  ===========
Quantity                   Large build  Small build
=========================  ===========  ===========
``NUM_ANT``                64           32
``NUM_LAYER`` (L)          16           8
Complex multipliers        64           32
Entries per matrix (NE)    136          36
Entries per beat (E)       8            4
Beats per matrix (NG)      17           9
Cycles per granule         136          36
Slot registers             3            3
Noise table beats          4            2
Store words per granule    16           8
=========================  ===========  ===========

Two accumulator banks alternate between granules. When the last antenna
group of a granule has been added, the bank is read out one entry group per
cycle, each entry is rounded to 16 bits with the matrix exponent and the beat
is queued for the output. Read-out takes NG + 2 cycles, so a bank is free again
long before the next granule but one needs it. The beats then enter the
output queue of their direction, uplink or downlink, each of which holds three
matrices.

The noise table is read once per uplink job. Uplink noise beats and rows are
taken from ``ul_rows`` one per cycle ahead of the loader, the noise beats into
a queue of NUM_ANT/16 beats and the rows into a queue of 32 rows. The
NUM_ANT variances pass four per cycle from the noise queue through four
zm_recip instances into one of two weight tables. Two uplink jobs are held at
once, each with its own weight table, so the weights of the next job are
computed while the rows of the current one are still weighted. The loader
takes an uplink row from the row queue only when the weights of its job are
complete. The downlink path bypasses the weighting and writes no
channel store words.

2. Ports
========

The ports are listed in the table below. Streams are ``zm_stream_if`` and the
store port is a ``zm_mem_if`` with ``ADDR_WIDTH`` = 15 and ``DATA_WIDTH`` =
2,048 in both builds. Types ending in ``_t`` without a package name are in
``zm_gram_pkg``.

==============  =========  =====================  =================================================
Port            Direction  Type                   Use
==============  =========  =====================  =================================================
``clk``         input      ``logic``              Clock
``rst_n``       input      ``logic``              Synchronous active-low reset
``dl_share``    input      ``logic [3:0]``        Downlink share N of the arbiter (0 acts as 1)
``ul_req``      sink       ``gram_req_t``         First-pass context jobs
``ul_rows``     sink       ``zm_pkg::rd_data_t``  Noise table, then channel rows of ``ul_req`` jobs
``dl_req``      sink       ``gram_req_t``         Downlink jobs
``dl_rows``     sink       ``zm_pkg::rd_data_t``  Channel rows of ``dl_req`` jobs
``ul_out``      source     ``gram_beat_t``        Uplink Gram beats, ``last`` on the final beat
``spill_out``   source     ``gram_beat_t``        Copy of uplink Gram beats to the spill writer
``dl_out``      source     ``gram_beat_t``        Downlink Gram beats, ``last`` on the final beat
``chan_store``  requester  ``zm_mem_if``          Channel store writes of C
``store_done``  source     ``gram_done_t``        One beat per complete uplink job after its last
                                                  C write
==============  =========  =====================  =================================================

Parameters ``NUM_ANT`` and ``NUM_LAYER`` select the build. Only 64/16 and
32/8 are supported.

3. Formats
==========

3.1 Requests
------------

A request describes one job. Its fields are listed below, most significant
first.

=================  ======  ================================================================
Field              Bits    Meaning
=================  ======  ================================================================
``granule``        4       Granule size of an uplink job, 4 or 12. Ignored for the downlink
``num_granules``   10      Granules (uplink) or PRBs (downlink) in the job, 1 to 819
``first_granule``  10      Slot granule index of the job's first granule (uplink) or its
                           first PRB (downlink), used for tags and store
``chan_exp``       8       Signed exponent of the table, value = h * 2^chan_exp
``num_layers``     5       Layers, 1 to ``NUM_LAYER``; higher layers of each row are zeroed
``buffer``         1       Slot buffer (uplink) or DL weight buffer (downlink)
``job_tag``        8       Job tag
=================  ======  ================================================================

3.2 Table rows
--------------

The row streams carry ``zm_pkg::rd_data_t``. ``dl_rows`` uses only ``data``
and ``error``. On ``ul_rows`` a beat with ``last`` set before the final row of
its job ends the request early (section 5.5), and ``last`` on the final row
has no effect. For every accepted uplink job, ``ul_rows`` first
carries NUM_ANT/16 noise beats (variance of antenna a in bits 32(a mod 16)+23
to 32(a mod 16) of beat a/16, as ``ufloat_t``), then the channel rows of every
granule in order, antenna 0 first. ``dl_rows`` carries only channel rows. A
row holds layer l in bits 32l+31 to 32l, real part in the low half. Layers at
or above ``num_layers`` or ``NUM_LAYER`` are replaced by zero on entry.

Rows are consumed strictly in the order of the client's accepted requests, so
a source can present rows before, with or after its request. A downlink
request is accepted when the client has no job in progress, or in the cycle
that takes the last row of its current job. An uplink request is accepted
when no uplink beat of an earlier job remains to be taken from ``ul_rows``, or
in the cycle that takes the last row of the job before it, and when at most
one earlier uplink job is still being loaded.

3.3 Gram beats
--------------

A Gram beat holds E entries of the upper triangle in row-major order. Beat b
holds entries n = E*b + i in ``entry[i]``, for i = 0 to E-1, with entry n
being the pair (p, q), p <= q, in the order (0,0), (0,1), ..., (0,L-1), (1,1),
... The fields of the beat are listed below, most significant first.

===================  ======  ==============================================================
Field                Bits    Meaning
===================  ======  ==============================================================
``tag.error``        1       A row or noise beat of this granule carried ``error``
``tag.num_layers``   5       Copied from the request
``tag.buffer``       1       Copied from the request
``tag.granule``      10      Slot granule index of the granule, section 3.4
``tag.job_tag``      8       Copied from the request
``tag.client``       2       ``CLIENT_FIRSTPASS`` or ``CLIENT_DOWNLINK``
``exp``              8       Shared exponent exp_G, signed
``beat``             5       Beat index b, 0 to NG-1
``entry[7:0]``       256     Entries g_pq as ``cplx16_t``, entry i in bits 32i+31 to 32i
===================  ======  ==============================================================

The matrix value is G_pq = g_pq * 2^(exp_G - 15). In the small build
``entry[7:4]`` are zero. Diagonal entries have a zero imaginary part, and
entries of layers at or above ``num_layers`` are zero. ``spill_out`` carries
the same beats as ``ul_out`` for every uplink matrix, and ``dl_out`` carries
every downlink matrix. ``ul_out`` and ``spill_out`` are independent, and an
uplink beat leaves its queue once both have taken it. ``dl_out`` has its own
queue, so neither direction waits for the consumer of the other.

3.4 Channel store
-----------------

The channel store holds the weighted rows c_a of uplink jobs. One store word is
2,048 bits and holds four antenna rows, antenna 4j + r in bits 512r+511 to
512r of word j. Each row has the table row layout, with layers at or above
``num_layers`` or ``NUM_LAYER`` set to zero.

The granule index of the store counts units of four subcarriers from
subcarrier 0 of the slot, so jobs of one slot with different granule sizes
never share an index. An uplink job starting at PRB ``prb_start`` is requested
with ``first_granule`` = 3 * ``prb_start``, and granule n of the job (n from 0)
has the slot granule index ::

    granule = first_granule + n          (granule size 4)
    granule = first_granule + 3 n        (granule size 12)

For a downlink job the index is ``first_granule`` + n. The word address is ::

    addr = buffer * 819 * W + granule * W + j,    W = NUM_ANT / 4

so a granule occupies W consecutive words (16 in the large build, 8 in the
small one) and zm_mf can read a granule at one word per cycle. The store words
of a job are written in address order, and C carries one exponent per job::

    C_al = c_al * 2^(exp_C - 15),   exp_C = sat8(e_max + chan_exp + 16)

with e_max from section 4.1 and sat8 clamping to [-128, 127].

3.5 Store completion
--------------------

After the store has granted the last word of an uplink job, one
``gram_done_t`` beat is sent. Its fields, most significant first, are
``chan_store_exp`` (8 bits, exp_C), ``buffer`` (1 bit) and ``job_tag`` (8
bits). No beat is sent for downlink jobs.

4. Arithmetic
=============

All rounding is round half up, floor(x + 1/2), and sat16 clamps to
[-32768, 32767]. Integer division by 2^k is exact before the floor.

4.1 Antenna weights
-------------------

The variance of antenna a goes through zm_recip, which returns d_a with
mantissa m_a and exponent e_a (d_a = m_a * 2^(e_a - 15)) and a zero flag z_a
for a zero mantissa. Antennas with z_a set get weight zero. With ::

    e_max = max over antennas with z_a = 0 of e_a,  or -128 if there is none
    s_a   = 1 + e_max - e_a

the 15-bit weight is ::

    u_a = 0                                     if z_a = 1 or s_a >= 17
    u_a = min(32767, floor(m_a / 2^s_a + 1/2))  otherwise

so u_a = d_a * 2^(14 - e_max) to within one unit.

4.2 Weighted rows
-----------------

For an uplink row h_a (after the layer mask), each part of each layer is ::

    c_al = floor(u_a * h_al / 2^15 + 1/2)

taken separately for the real and imaginary parts. The result always lies in
[-32767, 32766], so no saturation is needed. For a downlink row c_al = h_al.

4.3 Gram sums
-------------

For every entry (p, q) and antenna a, the exact product P = conj(c_ap) * h_aq
(at most 2^31 in each part) is rounded by 7 bits, and the terms are summed
exactly over all antennas::

    r_a = floor(P / 128 + 1/2)            (real and imaginary parts separately)
    R_pq = sum over a of r_a

Each r_a lies within 2^24 and each R_pq within 2^30 in magnitude, so the
32-bit accumulator never wraps. The
order of the sum does not matter because it is exact. Every term of a diagonal
sum is non-negative, so Re(R_pp) >= 0.

4.4 Shared exponent
-------------------

Let n be the bit length of max over p of Re(R_pp) (0 when the maximum is 0) and
k = n - 15, which lies in [-15, 16]. The exponent is ::

    exp_G = sat8(k + e_max + 2*chan_exp + 23)   uplink
    exp_G = sat8(k + 2*chan_exp + 22)           downlink

4.5 Quantization
----------------

For the uplink, v = R_pq. For the downlink the output is the conjugate, so v
has the real part of R_pq and the negated imaginary part of R_pq, negated
before rounding. Each part becomes ::

    g = sat16(floor(v / 2^k + 1/2))   for k > 0
    g = sat16(v * 2^-k)               for k <= 0

and the imaginary part of every diagonal entry is then set to zero. The
largest diagonal entry of a non-zero matrix therefore lies in [16384, 32767].
Off-diagonal entries of an uplink matrix can exceed the largest diagonal by
the rounding of section 4.2, and are saturated.

4.6 Accuracy
------------

Against the exact matrix G computed in double precision from the table and
1/sigma_a^2, each part of each uplink entry satisfies ::

    |g_pq - G_pq / 2^(exp_G - 15)| <= 1/2 + 2^-k * sum over a of
                                     ( 3/256 * (|Re h_aq| + |Im h_aq|) + 1/2 )

where 3/256 = 1.5/128 follows from an error of at most 3/2 in each part of
c_al (1/2 from the rounding of 4.2 and 1 from u_a). The 1/2 before the sum is absent for k <= 0.
For the downlink the sum term is NUM_ANT/2 * 2^-k. Each part of each store row
c_al differs from C_al / 2^(exp_C - 15) by at most 3/2. A value beyond the
int16 range is compared after clamping.

5. Flow control
===============

5.1 Arbitration
---------------

Arbitration is per granule, and a grant starts one matrix. Each direction has
an output queue of three matrices, 3 NG beats, and a credit count of the beats
of that queue that are neither filled nor reserved. The downlink can start
when it holds a job, its row stream is valid and its credit count is at least
NG. The first-pass context can start when it holds a job, that job has a row
in the row queue or a beat offered on ``ul_rows``, and its credit count is at
least NG. Only requests that can start are offered to ``zm_wrr_arb``, which
grants the first-pass context (index 0) ahead of the downlink (index 1) and
gives the downlink one of every N grants while it is offered, with
N = ``dl_share``. Its ``suspend`` input is tied low. The grant is taken when
the loader is idle, and reserves NG beats of the granted direction's queue
before the loader takes that client's rows for one whole granule. An uplink
granule waits for the weights of its job before its first row.

A reserved beat returns to its credit count when it leaves its queue, for the
uplink once both ``ul_out`` and ``spill_out`` have taken it. The credit count
of a direction falls only at its own grant, so an offered request stays
offered until it is granted or its rows stop. A held ``dl_out`` therefore
never delays an uplink granule, and a held ``ul_out`` or ``spill_out`` never
delays a downlink granule. The queues and their credits are checked by
``zm_gram_outq_checker``, which asserts that every credit, queued beat and
reserved beat adds up to the queue depth, that a grant finds room and that a
beat is never refused by its queue.

The table below gives the output queues of the two builds.

====================  ===========  ===========
Quantity              Large build  Small build
====================  ===========  ===========
Matrices per queue    3            3
Beats per queue       51           27
Reserved per grant    17           9
====================  ===========  ===========

With two matrices per queue the small build took 36.5 cycles per granule in
``gram_perf_small``, because the time from a grant to the last beat of its
matrix spans about three granules there. Three matrices keep both builds at
the array's rate.

5.2 Back-pressure
-----------------

Uplink beats are not taken from ``ul_rows`` while the queue they go to is
full. Row input to the loader stalls when the next slot register is still in use by the array, or
when the store queue (four words) has no room for the word that a row would
complete. The array stalls at the start of a granule until its accumulator
bank is free. Read-out stops when its four-beat queue has no room, and that
queue drains into the output queue of each beat's direction, which always has
room for a granted matrix. The ``store_done`` beat is held in a register, and
the last store word of the next job is not requested until it has been taken.

5.3 Timing
----------

A row reaches its slot 6 cycles after it is taken (5 weighting stages and the
slot write). Slot issue to accumulator write takes 8 stages: operand select,
two multiplier stages, product rounding, three adder tree levels and the
accumulator add. Read-out then spends one cycle on the exponent, NG cycles on
the reads and two on quantization before a beat enters the output queue.

The weights of a job are complete NUM_ANT/4 + 11 cycles after its first noise
beat is taken (four variances per cycle, the reciprocal's latency of 10 cycles
and the count). Taking a job from ``ul_rows`` costs NUM_ANT/16 cycles for the
noise beats and NUM_ANT cycles per granule for the rows, 34 cycles for a job of
one granule in the small build and 68 in the large one, which is within the
36 and 136 cycles that the array spends on a granule. The weights of the next
job are computed while the loader still weights the rows of the current job
from the row queue, so back-to-back uplink jobs of one granule run at the
array's rate in both builds (``gram_perf_short_large``,
``gram_perf_short_small``). Before the two weight tables, the noise beats and
the reciprocal's latency stalled the loader for 20 cycles per job, and jobs of
one granule took 52 cycles per granule in the small build.

5.4 Reset
---------

Reset returns every control register to idle, empties all three job entries,
the slot registers, the accumulator banks and all queues, and clears the zero
flags of both weight tables. The request and row streams are not ready while ``rst_n`` is low.
A request can be accepted in the first cycle after reset. Nothing of a job in
progress at reset is sent afterwards.

5.5 Ended requests
------------------

An uplink request ends early when ``last`` comes on its last noise beat or on
the last row of a granule before its final one. A ``last`` on any other beat
before the final row is not allowed, which ``zm_gram_checker`` asserts. The
next uplink request can be accepted in the cycle that takes the ``last``
beat.

The granules whose rows were taken are computed as usual. Every later granule
of the request is granted like a granule with rows but takes no row, and it is
sent as a zero matrix of NG beats with ``tag.error`` set, without array work,
so that the inverter feed still receives every granule of the job. Its beats
wait until every uplink matrix that the array has taken has entered the
output queue, and a beat from the read-out goes first in any cycle, so the
order of the uplink matrices is kept. With room in the output queue a granule
without rows takes NG + 1 cycles. The job writes no store word for these
granules and sends no ``store_done`` beat.

6. Special cases
================

A silent antenna (all-zero rows) adds nothing to any sum. A saturated antenna
with every part at -32768 or 32767 stays within the bounds of section 4.3, so
nothing wraps. The 7 bits dropped from each product and the 32-bit accumulator
are the guard bits for the sum over 64 antennas: the worst case is 64 * 2^24 =
2^30. A zero variance marks its antenna as unusable and its weight is zero,
so one bad table entry cannot shift every other weight to zero. Two layers
with identical channels give a singular G, which the unit passes on unchanged.
An AXI error on a noise beat marks every matrix of that job, and an error on a
row marks that granule's matrix, through ``tag.error``.

7. Verification
===============

7.1 Testbench
-------------

The testbench (``dv/tb/gram``) instantiates the unit with its interfaces. A
Python generator writes the requests, the noise tables and the channel rows,
the testbench drives them with random gaps and random back-pressure on both
Gram outputs, on the store and on ``store_done``, and a numpy script checks
the dumps in double precision against the bounds of section 4.6. The
testbench has a cycle watchdog, and the unit's bound checkers run in every
test. The dump formats are given below. Payloads are printed as the packed
struct in hexadecimal, most significant digit first.

===============  ===========================================================
File             Line format
===============  ===========================================================
``gram.txt``     ``G cycle port last beat``, port 0 for ``ul_out`` and ``dl_out``, 1
                 for ``spill_out``, ``beat`` the ``gram_beat_t`` in hex
``store.txt``    ``C cycle addr data``, ``data`` 512 hex digits
``done.txt``     ``D cycle done``, ``done`` the ``gram_done_t`` in hex
``events.txt``   ``R cycle`` when reset is asserted, ``P granules cycles``
                 between the first and the last matrix on ``ul_out`` and ``dl_out``
===============  ===========================================================

Beyond the bounds, the check requires every expected matrix exactly once on
each port that must carry it and in request order per client, beats in order
with ``last`` on the final one, one exponent per matrix, the largest diagonal
of each non-zero matrix in [16384, 32767], zero diagonal imaginary parts, zero
entries above ``num_layers``, the expected ``tag.error``, every store word of
every uplink granule with rows exactly once, and ``store_done`` beats of the
complete jobs in job order with
exp_C equal to the value of section 3.4. The testbench records every grant
with the requests offered in its cycle. In the share tests the check requires
that only offered requests are granted, that the first-pass context is granted
when both are offered and fewer than N-1 uplink grants have passed while the
downlink was offered, and that the downlink is granted otherwise. The
testbench asserts that ``ul_out`` carries only first-pass matrices and
``dl_out`` only downlink matrices, and can hold either output for a window of
cycles (``ul_hold_from``, ``dl_hold_from``).

7.2 Tests
---------

The tests below are in ``dv/tb/gram/tests.list`` and were run with
``python3 dv/scripts/run_tests.py -k gram_``.

=======================  =======  ==============================================================
Test                     Build    Contents
=======================  =======  ==============================================================
gram_random_large        64/16    Four uplink jobs (16, 8 and 1 layers, granules 4 and 12), three
                                  downlink jobs, random gaps (10%) and back-pressure (20%)
gram_random_small        32/8     As above with 8, 8 and 1 layers
gram_special_large       64/16    Silent antennas, saturated antennas (random and constant full
                                  scale), a zero variance, a weight below the 15-bit range, two
                                  layers with one channel, row and noise errors
gram_special_small       32/8     As above
gram_identical_large     64/16    Two users with identical channels, uplink and downlink
gram_downlink_large      64/16    Downlink only, 16, 8 and 1 layers
gram_mix_share_large     64/16    Four uplink and four downlink jobs ready at once, N = 3
gram_mix_share_small     32/8     As above, N = 1
gram_backpressure        64/16    Random jobs, 70% back-pressure on every output, 30% gaps
gram_reset_large         64/16    Reset in mid-granule, then a request in the first cycle after
gram_reset_small         32/8     As above
gram_perf_large          64/16    One uplink job of 120 granules, no gaps or back-pressure
gram_perf_small          32/8     As above
gram_perf_short_large    64/16    Thirty uplink jobs of one granule each, no gaps
gram_perf_short_small    32/8     As above
gram_slot_large          64/16    Two uplink jobs in one buffer, granule 4 on PRBs 0 to 9 and
                                  granule 12 on PRBs 10 to 19, and two in the other buffer
gram_slot_small          32/8     As above
gram_hold_dl_large       64/16    Three uplink and three downlink jobs of six granules, N = 3,
                                  ``dl_out`` held for 40 granule times, at least six uplink
                                  matrices required while it is held
gram_hold_ul_small       32/8     As above with ``ul_out`` held and downlink matrices required
gram_cancel_large        64/16    Uplink requests ended after 4 of 9 granules, after the noise
                                  beats of 2 granules and after 1 of 3 granules, a complete one
                                  between them, two downlink jobs. Every granule without rows a
                                  zero matrix with ``tag.error`` on both uplink ports, no store
                                  word or ``store_done`` beat of an ended job
gram_cancel_small        32/8     As above
gram_cancel_perf_large   64/16    One uplink job of 120 granules ended after its noise beats, no
                                  gaps or back-pressure
gram_cancel_perf_small   32/8     As above
=======================  =======  ==============================================================

The double-precision check alone cannot detect a rounding change that stays
within the bounds of section 4.6. The same post command therefore also
compares every matrix, exponent and store word bit for bit with a model of
section 4, which takes d_a from the reciprocal algorithm specified for
zm_recip, and every test matched it exactly. Replacing the round half up of
section 4.2 by truncation passes the bounds and fails this comparison.

7.3 Measured figures
--------------------

The figures below were measured by the perf tests, between the first and the
last matrix on ``ul_out``: 120 granules of one uplink job, or 30 uplink jobs
of one granule each.

==============================  =====  ======  =========================================
Figure                          Build  Target  Measured
==============================  =====  ======  =========================================
Cycles per granule, long job    64/16  136     136.00 (``-k gram_perf_large``)
Cycles per granule, long job    32/8   36      36.00 (``-k gram_perf_small``)
Cycles per granule, short jobs  64/16  136     136.00 (``-k gram_perf_short_large``)
Cycles per granule, short jobs  32/8   36      36.00 (``-k gram_perf_short_small``)
==============================  =====  ======  =========================================

Across all tests, the largest Gram error was 0.99 of its bound and the
largest store row error 0.92 of a unit, against the bound of 1.5.
