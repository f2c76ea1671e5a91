=====================================================
zm_dfe: uplink weights, equalizer and corner turn
=====================================================

1. Design
=========

zm_dfe is the uplink equalizer of the first-pass context. It prepares the
inverter requests of every granule of a job, keeps the inverses in the UL
weight store, derives the per-job normalization and SINR figures, equalizes
the matched-filter output of every resource element (RE) and turns the result
from RE order into per-layer blocks for zm_dft and the demapper.

The unit is built from five parts that work concurrently.

1. The inverter feed collects the Gram beats of one granule in a register
   bank and sends the upper triangle to zm_inv as NUM_LAYER request rows with
   the layer scales of the job and a diagonal load of 1.0, so that zm_inv
   inverts M = S G S + I.
2. The weight writer takes zm_inv's result rows, packs X into the X store in
   pairs of rows, and sends the diagonal X_pp of every row through a scalar
   pipeline that forms 1 - X_pp, the per-granule gain and weight and the
   job sums.
3. The job pipeline turns the job sums into g_p, kappa_p, nu_p, gamma and
   the SINR, sends one weight_stats_t record per job and, for a DFT-spread
   job, stores the job's gain and weight in the scalar store.
4. The equalizer reads the mf rows of one command from the slot store, loads
   X and the scalars of each granule into operand registers and computes
   S~_p = kappa_p (X mf)_p for every layer of one RE per cycle.
5. The corner turn writes RE rows into a ring of rows in the turn buffer
   and reads them back as blocks of one layer, four samples per beat.
   DFT-spread blocks pass through zm_dft #0 (IDFT) and every block leaves on
   the demapper lane 0 with its weights, in command order.

The first-pass algorithm is that of the Zlarin-MIMO Algorithm Specification,
sections 2 to 4, with S = I. In that pass S~_p = (X mf)_p / g_p, where g_p is
the mean over the job's granules of 1 - X_pp for a DFT-spread layer and
1 - X_pp of the RE's granule for an OFDM layer.

The storage of the large build is listed below. Every store above 4,096
bits that is read one word at a time is a zm_ram_1r1w (placed as
register-file macros) or a zm_fifo. The Gram bank, the operand registers and
the pipeline registers of the array are flops, because they are written at
fixed positions or read in full every cycle.

======================  ====================================  =============
Store                   Organization                          Size (bits)
======================  ====================================  =============
X store                 4 banks x 3,276 words x 560           7,338,240
Scalar store            1,638 words x 768                     1,257,984
Turn buffer, samples    4 banks x 1,638 words x 512           3,354,624
Turn buffer, weights    1,638 words x 384                     628,992
mf return queue         zm_fifo, 8 x 520                      4,160
Gram bank               Flops, upper triangle                 4,096
X operand registers     Flops, 2 entries of X and scalars     about 11,000
======================  ====================================  =============

The feedback context of section 8 is built beside the first-pass context.

The parameters are given in the table below.

===========  =======  =========================================================
Parameter    Default  Meaning
===========  =======  =========================================================
NUM_ANT      64       Antennas, 64 (large build) or 32 (small build), kept for
                      the common parameter list and not used by the arithmetic
NUM_LAYER    16       Layers L, 16 (large build) or 8 (small build)
===========  =======  =========================================================

2. Interfaces
=============

2.1 Ports
---------

The ports are listed below. Streams are ``zm_stream_if`` and the mf port is a
``zm_mem_if`` requester with ADDR_WIDTH = SlotRowAddrWidth (17) and
DATA_WIDTH = MfWordWidth (520). Types without a package name are in
``zm_pkg``.

================  =========  ============================  =============================================
Port              Direction  Payload                       Use
================  =========  ============================  =============================================
``clk``           input      ``logic``                     Clock
``rst_n``         input      ``logic``                     Synchronous active-low reset
``weight_job``    sink       ``weight_job_t``              One record per job and pass, before its Grams
``gram_in``       sink       ``zm_gram_pkg::gram_beat_t``  Gram beats of the job's granules
``inv_req``       source     ``zm_inv_pkg::inv_req_t``     Requests to zm_inv's ``firstpass_req``
``inv_resp``      sink       ``zm_inv_pkg::inv_resp_t``    Results of zm_inv
``weight_stats``  source     ``weight_stats_t``            One record per job, after its last result
``eq_cmd``        sink       ``eq_cmd_t``                  One job on one symbol in one pass
``eq_done``       source     ``eq_done_t``                 One record per command, in command order
``mf_rd``         requester  ``slot_row_addr_t``           mf rows (``mf_word_t``) from the slot store
``dft_in``        source     ``dft_beat_t``                DFT-spread blocks to zm_dft #0
``dft_out``       sink       ``dft_beat_t``                The same blocks back from zm_dft #0
``demap_out``     source     ``sym_beat_t``                Blocks with weights to demapper lane 0
================  =========  ============================  =============================================

``last`` is set on the final beat of every request, result and block and
always on the single-beat records (``weight_stats`` and ``eq_done``). The
unit ignores ``last`` on ``weight_job``, ``eq_cmd`` and ``gram_in`` and
counts beats instead.

2.2 Weight job record
---------------------

A ``weight_job_t`` record announces the inverses of one job. zm_dfe keeps up
to four records ahead of the Grams and four ahead of the results. The fields
are used as follows.

===================  ======  ============================================================
Field                Bits    Use
===================  ======  ============================================================
``tag``              8       Job tag, copied into the request tag and the stats record
``buffer``           1       Slot buffer, selects the half of the X and scalar stores
``pass``             2       Copied into the stats record
``waveform``         1       WAVE_DFTS or WAVE_OFDM, selects the normalization
``num_layers``       5       Layers of the job, 0 taken as 1 and above L taken as L
``granule``          4       12 for granules of 12 subcarriers, any other value means 4
``prb_start``        9       First PRB of the job
``prb_count``        9       PRBs of the job, 1 to 273
``layer_scale``      16x16   s_p as unsigned Q1.15, 16'h8000 is 1.0, copied to the request
``inv_mode``         1       0 exact, 1 Neumann, copied to the request
``neumann_factors``  3       Number of Neumann factors, copied to the request
===================  ======  ============================================================

The number of granules of the job is K = 3 prb_count for granule 4 and
K = prb_count for granule 12. The granule unit u counts groups of four
subcarriers from subcarrier 0 of the slot. The g-th granule of a job has
u = 3 prb_start + g for granule 4 and u = 3 (prb_start + g) for granule 12,
and every store address below is formed from u.

2.3 Gram beats and inverter requests
------------------------------------

Gram beats follow the zm_gram specification, section 3.3. NG = L + 1 beats
(17 in the large build, 9 in the small one) of E = L / 2 entries form one
granule's matrix, entry n = E b + i of the row-major upper triangle in
``entry[i]`` of beat b. Beats whose ``tag.client`` is not CLIENT_FIRSTPASS are
taken and dropped. The granules of a job arrive in the order of its
``weight_job`` record, and the unit takes K granules for every record.
``tag.error`` is not used by the unit, because zm_sched sets the status of
such a job.

Once the last beat of a granule is in, the unit sends NUM_LAYER request beats,
row p in beat p, with these fields.

===================  ==============================================================
Field                Value
===================  ==============================================================
``tag``              client CLIENT_FIRSTPASS, job ``tag.job_tag``, granule
                     ``tag.granule``, slot buffer ``tag.buffer`` of the Gram beats
``inv_mode``         ``inv_mode`` of the job record
``neumann_factors``  ``neumann_factors`` of the job record
``num_layers``       ``tag.num_layers`` of the Gram beats
``gram_exp``         ``exp`` of the Gram beats
``diag_load``        1.0 (mantissa 16'h8000, exponent 0)
``layer_scale``      ``layer_scale`` of the job record
``gram_row``         g_pq in lane q for q >= p and zero for q < p. The imaginary
                     part of g_pp is sent as zero
===================  ==============================================================

``tag.granule`` is copied and not interpreted. The results are stored at the
granule unit u of section 2.2, counted from the job record, so either way of
counting the index in the tag works.

2.4 Inverter results
--------------------

zm_inv's results are taken one row per cycle. A result of a client other than
CLIENT_FIRSTPASS is taken and dropped. First-pass results are attributed to
the jobs in the order of the ``weight_job`` records, K results per job, and
must carry the job's tag and buffer. Row p carries ``row_exp`` e_p, ``diag``
X_pp as ``ufloat_t`` and x_pq in lane q for q >= p, and rows arrive from
p = L - 1 down to 0. ``singular_count`` and ``ill_conditioned`` are read from
row 0.

2.5 Weight stats record
-----------------------

After the last result of a job, one ``weight_stats_t`` record is sent. Its
fields are given below. The per-layer fields are in element p for layer p, and
elements of layers at or above the job's layer count are zero. Section 4.4
gives the values.

==================  =======  ==========================================================
Field               Bits     Value
==================  =======  ==========================================================
``tag``             8        Job tag
``buffer``          1        Slot buffer
``pass``            2        Pass of the job record
``singular_count``  16       Sum of ``singular_count`` over the job's results,
                             saturated at 65,535
``residual_count``  16       Number of the job's results with ``ill_conditioned`` set,
                             saturated at 65,535
``fallback_count``  16       Number of the job's results with ``fallback`` set,
                             saturated at 65,535
``kappa``           16x16    kappa_p as a 16-bit floating value kf(kj), section 4.4
``gamma``           16x16    gamma_p, unsigned Q2.14, at most 32,767
``sinr_log2``       16x16    256 log2(1 / nu_p), signed
==================  =======  ==========================================================

2.6 Equalizer commands
----------------------

An ``eq_cmd_t`` command covers the REs of one job on one symbol, subcarriers
k = 12 prb_start to 12 (prb_start + prb_count) - 1, N = 12 prb_count REs. A
command that is not an erasure may be sent only after the ``weight_stats``
record of its job and buffer has left the unit, and the stores of that job
must not be overwritten (by a later job of the same buffer) until its last
block has left. ``num_layers`` and ``granule`` are read as in section 2.2, and
a DFT-spread command must have one of the 53 DFT sizes of zm_dft.

For each RE the unit reads one slot-store row at address {buffer, symbol, k}
(``slot_row_addr_t``), in ascending k. The returned ``mf_word_t`` holds
mf_q = m_q 2^(exp_mf - 15) in ``layer[q]``, as written by zm_mf.

One ``eq_done_t`` record (tag, buffer, symbol, pass of the command) leaves
when the read data of the command's last RE has returned. An erasure command
makes no read, and its record leaves as soon as every earlier command has sent
its own. The records keep the command order.

2.7 Blocks
----------

Every command produces one block per layer p = 0 to num_layers - 1, in
ascending p, and the blocks of successive commands leave in command order. A
block has N / 4 beats, and lane i of beat t holds sample 4 t + i, which is the
RE at subcarrier 12 prb_start + 4 t + i. The block tag holds these fields.

================  ===============================================================
Field             Value
================  ===============================================================
``tag``           Command tag
``symbol``        Command symbol
``layer``         p
``pass``          Command pass
``final_pass``    Command final_pass
``erasure``       Command erasure
``modulation``    Bits 4p + 3 to 4p of the command's ``modulation``
``prb_count``     Command prb_count
================  ===============================================================

A DFT-spread block of a command that is not an erasure is sent on ``dft_in``
with ``inverse`` set, taken back from ``dft_out`` and sent on ``demap_out``
with the samples of the transform and the job weight w_p in all four weight
lanes. Every other block goes straight to ``demap_out``. For an OFDM block,
the four weight lanes of beat t all hold the RE weight w_p of the granule of
the beat's REs (the four REs of a beat always share one granule). An erasure
block has zero samples and zero weights (mantissa and exponent zero).

3. Conventions
==============

All values are integers in two's complement unless marked unsigned. ``>>`` is
an arithmetic shift right, which is floor division by a power of two.

* rnd(v, s) is v 2^-s rounded half up, floor(v 2^-s + 1/2), for s > 0, and
  v 2^-s (exact) for s <= 0.
* sat16(v) clamps v to [-32768, 32767].
* bits(v) is the width of the shortest two's-complement field that holds v
  (bits(0) = bits(-1) = 1). For a complex value it is the larger of the widths
  of the two parts.
* msb(v) is the index of the highest set bit of a positive v.
* A ufloat_t (m, e) has the value m 2^(e - 15), with an unsigned 16-bit m and
  a signed 8-bit e.
* ufl(v, F) converts a non-negative integer v with F fraction bits to
  ufloat_t, as in the zm_inv specification. Zero gives (0, 0). Otherwise, with
  b = msb(v), m = rnd(v, b - 15). If m = 2^16 the result is (16'h8000,
  b + 1 - F), otherwise (m, b - F).
* recip(u) is zm_recip, bit-exact as given in the common blocks
  specification. A zero mantissa gives (16'hffff, 127).
* fmul(a, b) multiplies two ufloat_t values. If either mantissa is zero the
  result is (0, 0). Otherwise P = a_m b_m. If P >= 2^31 then m = rnd(P, 16)
  and e = a_e + b_e + 1, otherwise m = rnd(P, 15) and e = a_e + b_e. If
  m = 2^16 then m = 2^15 and e = e + 1. Finally an e above 127 gives
  (16'hffff, 127) and an e below -128 gives (0, 0).
* fix(u, F) converts a ufloat_t to an unsigned fixed-point field with F
  fraction bits, min(rnd(u_m, -(u_e - 15 + F)), 32767).
* kf(u) converts a ufloat_t whose mantissa has bit 15 set to the 16-bit
  floating field of ``kappa``, with a 5-bit exponent E in bits 15 to 11 and an
  11-bit mantissa M in bits 10 to 0, value (2048 + M) 2^(E - 11). With
  r = rnd(u_m, 4) and e = u_e, an r of 2^12 gives r = 2^11 and e = u_e + 1.
  Then e < 0 gives 16'h0000, e > 31 gives 16'hffff, and otherwise E = e and
  M = r - 2048.
* sat48(v) clamps v to [-2^47, 2^47 - 1]. A value is said to be clamped when
  the clamp changes it.

4. Arithmetic
=============

4.1 Gain and weight of one row
------------------------------

Every first-pass result row p with X_pp = (m_x, e_x) gives the following
values.

::

    xq    = min(floor(m_x 2^(e_x + 16)), 2^31)       X_pp in Q0.31
    d     = 2^31 - xq                                 1 - X_pp in Q0.31
    du    = ufl(d, 31)
    kr    = recip(du)                                 per-RE gain 1 / (1 - X_pp)
    rx    = recip(X_pp)
    nu    = fmul(X_pp, kr)                            X_pp / (1 - X_pp)
    wr    = fmul(du, rx)                              per-RE weight (1 - X_pp) / X_pp
    vnu   = min(floor(nu_m 2^(nu_e + 25)), 2^54 - 1)  nu in Q14.40

The floor in xq and vnu truncates when the exponent is negative. kr and wr
are the scalars of layer p in the granule's scalar word for an OFDM job.

4.2 Job sums
------------

For every layer p below the job's layer count, the unit forms the exact sums
over the job's K results

::

    Gsum_p = sum of d      (below 2^41)
    Nsum_p = sum of vnu    (below 2^64)

together with the singular and residual counts of section 2.5.

4.3 Job figures
---------------

When the last result of a job is in, each layer p below the layer count gets

::

    rK      = recip(ufl(K, 0))
    gm      = fmul(ufl(Gsum_p, 31), rK)        g_p, mean of 1 - X_pp
    nm      = fmul(ufl(Nsum_p, 40), rK)        nu_p, mean of X_pp / (1 - X_pp)
    kj      = recip(gm)                        kappa_p
    wj      = recip(nm)                        w_p = 1 / nu_p
    gj      = fmul(kj, gm)                     gamma_p

For a DFT-spread job, kj and wj of every layer are written into the scalar
word of granule unit 3 prb_start of the job's buffer, and the equalizer uses
them for every RE of the job. Layers at or above the layer count are computed
as well but never sent. For an OFDM job the job figures are only reported.

4.4 Stats fields
----------------

For each layer p below the layer count,

::

    kappa_p     = kf(kj)
    gamma_p     = fix(gj, 14)
    sinr_log2_p = 256 wj_e + LOG[bits 14 to 9 of wj_m]

with the 64-entry table LOG[i] = floor(256 log2(1 + (2 i + 1) / 128) + 1/2),
so that sinr_log2 is 256 log2(1 / nu_p) to within 3 units. The table is
generated by ``rtl/dfe/gen_log_table.py``. wj_m always has bit 15 set, and the
field stays within [-32768, 32767]. kj_m has bit 15 set as well, so kf(kj)
keeps 12 significant bits of kappa_p from 1.0 to 2^32 - 2^20. kappa_p is at
least 1.0 whenever gm is at most 1.0, and the exponent field holds any kappa
that the feedback passes produce for Delta_p down to 2^-12. The reported SINR is 1 / nu_p, the inverse
of the job's mean error variance, for both waveforms. For an OFDM job it is a
summary only, because the demapper weights of such a job are set per RE.

4.5 Equalizer
-------------

For one RE of a command, with mf_q = (m_q, exp_mf) from the slot store and the
granule's X (x_pq, e_p), the unit first takes the largest exponent of the
active layers, emax = max over q < num_layers of e_q, with num_layers read as
in section 2.2. The mf lanes at or above num_layers are taken as zero. For every layer p (both
p and q run over 0 to L - 1) the operand of entry (p, q) is x_pq for q >= p and
conj(x_qp) for q < p, and

::

    P_pq = operand(p, q) m_q                   exact complex product
    t_pq = rnd(P_pq, emax - e_q + 5)           per part, zero when q >= num_layers
    R_p  = sum over q of t_pq                  exact, within 2^30
    z_p  = max(0, bits(R_p) - 16)
    r_p  = sat16(rnd(R_p, z_p))                per part

The result is scaled by the layer's gain (kappa_m, kappa_e) and placed in
Q4.12.

::

    sh_p = z_p + emax + e_p + exp_mf + kappa_e - 28
    s_p  = sat16(r_p kappa_m 2^sh_p)           if sh_p >= 0, per part
    s_p  = sat16(rnd(r_p kappa_m, -sh_p))      if sh_p < 0, per part

The gain is kr of layer p in the RE's granule for an OFDM command and kj of
layer p for a DFT-spread command. The same scalar word also gives the
weight, wr or wj. The rounding shift of t_pq is at least 5 bits, so every
term lies within 2^26 and no sum can wrap.

The equalized value is S~_p = s_p 2^-12 with unit mean constellation power,
because (X G)_pp = 1 - X_pp in the first pass. Layers at or above
num_layers give samples that are not sent.

4.6 Accuracy
------------

The arithmetic above is exact except for the listed roundings, so a model of
sections 3 and 4 predicts every output bit, and the unit tests compare
bit for bit. r_p keeps at least 15 magnitude bits of the sum and every gain
has a 16-bit mantissa, so the equalizer adds little to the error of X and mf.
gamma_p is the product of gm and its own reciprocal, so it lies within 2^-10
of 1 whenever gm is not zero, and the unit tests check this for every job.

5. Stores
=========

5.1 X store
-----------

The X store holds each granule's X as L/2 pair words. Word k (k = 0 to L/2 - 1)
joins row k and its partner row k' = L - 1 - k, which together hold L + 1
upper-triangle entries. The word is 32 L + 48 bits wide (560 in the large
build) and its layout is given below.

==================================  =====================================
Bits                                Contents
==================================  =====================================
32 j + 31 to 32 j, j < k            x_{k', k' + 1 + j}
32 j + 31 to 32 j, k <= j < L       x_{k, j}
32 L + 31 to 32 L                   x_{k', k'}
32 L + 39 to 32 L + 32              e_k
32 L + 47 to 32 L + 40              e_k'
==================================  =====================================

Word k is in bank k mod 4 at address (b 819 + u) L / 8 + floor(k / 4), with b
the slot buffer and u the granule unit, so a granule is read in L / 8 cycles
(2 in the large build, 1 in the small one) from the four banks. Row k' is held
in a register when it arrives, and word k is written when row k arrives.

5.2 Scalar store
----------------

The scalar store holds one word per buffer and granule unit at address
b 819 + u. Layer p takes bits 48 p + 47 to 48 p, the gain (kr or kj) in the
low 24 bits and the weight (wr or wj) in the high 24 bits, each as
``ufloat_t``. An OFDM job writes the word of every granule when its row 0 has
passed the scalar pipeline. A DFT-spread job writes only the word of unit
3 prb_start, once its figures are known.

5.3 Turn buffer
---------------

The turn buffer holds 1,638 rows in each of four sample banks, used as one
ring. A command of N REs takes the N / 4 rows that follow the previous
command's rows, wrapping from row 1,637 to row 0. With b the first row of the
command, RE n (n = 0 to N - 1) is written to bank n mod 4, row
(b + floor(n / 4)) mod 1,638, with layer p in bits 32 p + 31 to 32 p. The
weights of RE n with n mod 4 = 0 go to the same row of the weight bank, layer
p in bits 24 p + 23 to 24 p. A block beat t of layer p reads row
(b + t) mod 1,638 of all five banks.

6. Flow control
===============

6.1 Inverter side
-----------------

The Gram bank takes one beat per cycle. After the last beat of a granule the
unit sends the NUM_LAYER request rows, one per cycle while ``inv_req.ready``
is high, and takes no further Gram beat until the last row has gone. A
granule therefore occupies the feed for NG + L cycles (33 in the large
build), well below the 136 cycles of zm_gram. A Gram beat is taken only when
the job record of its granule is present.

Results are taken one row per cycle. The first row of a job's last result
is taken only while the stats queue (two records) has room for the job's record,
counting the records still in the job pipeline. Neither store ever refuses a
write, because both have their own write port.

6.2 Equalizer
-------------

The mf reader issues one read per cycle while the slot store grants and the
mf return queue (8 words) has room for every read in flight. The queue is
sized for one RE per cycle at a slot-store read latency of up to six cycles. The
X loader reads the L/2 pair words and the scalar word of the next granule into
the second of two operand registers while the array uses the first. Granules
of 4 REs keep one RE per cycle in both builds.

The array starts an RE when its mf word and its granule's operands are
present. The first RE of a command also waits until the turn buffer has as
many free rows as the command needs, and then claims them. The rows of a
command are freed after its last layer has been read. Since the two jobs of a
full symbol take 819 rows together, the next symbol is equalized while the
blocks of this one are read. The array is a fixed pipeline and never stalls
once an RE has started.

6.3 Blocks
----------

The block reader starts a command once all its rows have been written, or at
once for an erasure command. It reads one beat per cycle while the output queue
(four beats) has room. The first beat of a DFT-spread block enters
``dft_in`` only while the weight queue (32 blocks) has room, and its weight
waits there for the transformed block. A block of 3,240 samples spends about
7,400 cycles between its first input and its last output beat at zm_dft, so
about nine such blocks and the short blocks behind them are in flight at full
rate, and the queue is sized with room to spare. While any DFT-spread block is between
``dft_in`` and ``demap_out``, the direct path waits, so ``demap_out`` carries
the blocks exactly in command order.

The command throughput is therefore set by the block output, L N / 4 cycles
for a command of L layers, while the equalizer takes N cycles. Backpressure on
``demap_out`` or ``dft_in`` holds the block reader and, once the ring has no
room for the next command, the equalizer and the mf reads.

6.4 Reset
---------

Reset returns every control register to idle, empties all queues, drops the
Gram bank, the pending rows and the job sums, and frees every row of the turn
buffer. The contents of the X, scalar and turn stores are kept but must be
written again before use. No port accepts or offers a transfer while
``rst_n`` is low. ``weight_job`` and ``eq_cmd`` accept in the first cycle after
reset. ``gram_in`` and ``inv_resp`` take a beat of another client at once and
a first-pass beat as soon as its job record is present, and ``dft_out`` only
takes blocks that the unit has sent since the reset.

7. Special cases
================

A layer with X_pp = 1 (a layer with no signal) gives d = 0, so its gain kr is
(16'hffff, 127) and its samples may saturate, while its weight wr is zero and
the demapper gives it zero LLRs. A DFT-spread job whose layer has Gsum_p = 0 gets
the same saturated kj and a zero gamma. An X_pp of zero (only for layers above
num_layers) gives xq = 0 and is never used. Two users with identical channels
give X_pp near 0.5 for both layers, which the per-layer exponents of X keep
at full precision. An mf word of zero gives zero samples with z_p = 0.

In the feedback context a layer with rho near 1 takes its gain from the gap
of section 8.4, so an X_pp that rounds to 1.0 gives a finite gain and a
non-zero weight as long as gap_p is positive. Only a row whose V_p is not
positive or has a clamped term falls back to d, with the behaviour above.

8. Feedback context
===================

8.1 Design
----------

The feedback context runs passes 1 to 3 of one slot at a time, beside the
first-pass context of the next slot, with the algorithm of the Zlarin-MIMO
Algorithm Specification, section 5. It adds the parts below to the unit. The
array is shared with the first pass, and the stats path is a second instance
of the first-pass one.

1. The feedback feed writes the reloaded Gram of every granule into the
   feedback G bank and sends the inverter requests of each feedback pass from
   that bank, with the pass's layer scales, to zm_inv's ``feedback_req``.
2. The feedback weight writer packs the ``CLIENT_FEEDBACK`` results into the
   feedback X bank and forms the gains and weights of section 8.4.
3. The feedback equalizer reads the mf and soft-symbol rows of each feedback
   command and equalizes one RE in two array cycles (section 8.5).
4. The feedback turn buffer, a copy of the first-pass one, turns the RE rows
   into layer blocks for zm_dft #2 and the demapper lane 1.
5. The soft return takes the soft-symbol blocks of non-final passes of both
   contexts, sends the DFT-spread ones through zm_dft #1 and writes them into
   the slot store as RE rows (section 8.6).

The added storage of the large build is listed below.

======================  ====================================  =============
Store                   Organization                          Size (bits)
======================  ====================================  =============
Feedback X bank         4 banks x 1,638 words x 560           3,669,120
Feedback G bank         4 banks x 1,638 words x 560           3,669,120
Feedback scalar store   819 words x 768                       628,992
Feedback scale store    819 words x 256                       209,664
Feedback operands       Flops, 2 G entries and 2 X entries    about 20,000
Gap words and sums      Flops, G of one granule, L sums       about 9,000
Feedback turn buffer    As the first-pass turn buffer         3,983,616
Soft turn buffer        2 rings x 16 banks x 1,638 x 128      6,709,248
======================  ====================================  =============

8.2 Ports
---------

The ports below are added. ``weight_job``, ``gram_in``, ``inv_req`` and
``weight_stats`` keep their first-pass use, and ``inv_resp`` now also takes
``CLIENT_FEEDBACK`` results.

===================  =========  ===============================  ================================================
Port                 Direction  Payload                          Use
===================  =========  ===============================  ================================================
``fb_weight_job``    sink       ``weight_job_t``                 One record per job and feedback pass
``fb_gram_in``       sink       ``zm_gram_pkg::gram_beat_t``     Reloaded Gram beats, first feedback pass only
``fb_inv_req``       source     ``zm_inv_pkg::inv_req_t``        Requests to zm_inv's ``feedback_req``
``fb_weight_stats``  source     ``weight_stats_t``               One record per feedback job record
``fb_cmd``           sink       ``eq_cmd_t``                     One job on one symbol in one feedback pass
``fb_done``          source     ``eq_done_t``                    One record per ``fb_cmd``, in order
``fb_mf_rd``         requester  ``slot_row_addr_t``              mf rows of the feedback context
``soft_rd``          requester  ``slot_row_addr_t``              Soft-symbol rows of the feedback context
``fb_dft_in``        source     ``dft_beat_t``                   DFT-spread blocks to zm_dft #2 (IDFT)
``fb_dft_out``       sink       ``dft_beat_t``                   The same blocks back from zm_dft #2
``fb_demap_out``     source     ``sym_beat_t``                   Blocks with weights to demapper lane 1
``soft_in``          sink       ``zm_demap_pkg::soft_beat_t``    Soft blocks of both demapper lanes
``soft_dft_in``      source     ``dft_beat_t``                   DFT-spread soft blocks to zm_dft #1 (DFT)
``soft_dft_out``     sink       ``dft_beat_t``                   The same blocks back from zm_dft #1
``soft_wr``          requester  ``slot_row_addr_t``              Soft-symbol rows to the slot store
``soft_done``        source     ``eq_done_t``                    One record per non-final command, rows written
===================  =========  ===============================  ================================================

The feedback context reads mf rows through its own port, because the
first-pass reads wait whenever zm_mf writes the same region. ``inv_resp``
takes the results of both contexts, and a ``CLIENT_FEEDBACK`` result goes to
the feedback weight writer. A ``fb_weight_job``
record has ``pass`` 1 to 3 and ``layer_scale`` s_p of the pass. A record of
pass 1 is followed by the NG beats of each of the job's K granules on
``fb_gram_in``, with ``tag.client`` = ``CLIENT_FEEDBACK``. A record of pass 2 or 3 has no Gram
beats, and its requests are read from the G bank. A ``fb_cmd`` has ``pass``
1 to 3. One that is not an erasure may be sent only after the
``fb_weight_stats`` record of its job and pass has left, and only after the
``soft_done`` record of the same job and symbol in the previous pass. The feedback context holds one slot at a time, so
the records of one feedback run all name the same buffer.

8.3 Feedback G and X banks
--------------------------

The G bank holds the Gram of granule unit u as L/2 pair words at address
u L / 8 + floor(k / 4) of bank k mod 4, in the layout of section 5.1 with
g_pq in place of x_pq, the shared exponent e_G in bits 32 L + 39 to 32 L + 32
and zero in bits 32 L + 47 to 32 L + 40. The imaginary part of g_pp is stored
as zero. The feedback X bank has the same addresses and exactly the layout of
section 5.1. Neither bank has a slot-buffer bit, because the feedback context
holds one slot.

The inverter request of a feedback granule is that of section 2.3 with client
``CLIENT_FEEDBACK``, ``gram_exp`` e_G and ``layer_scale`` from the
``fb_weight_job`` record. In pass 1 the request is formed from the Gram beats
while their words are written into the G bank, one word per bank and cycle
during the first L / 8 request rows, so ``gram_row``, ``tag`` and
``num_layers`` are those of section 2.3. In passes 2 and 3 the unit reads the
granule's L / 2 words from the G bank in L / 8 cycles and takes ``gram_row``
and e_G from them. The tag of such a request has job ``tag``, buffer
``buffer`` and ``num_layers`` of the job record and granule index u, the
granule unit of section 2.2, since there are no beats to copy them from. The
results are attributed in job order as in section 2.4.

The first ``fb_weight_job`` of a pass may arrive only after every ``fb_cmd`` of
the context's previous pass has its ``fb_done``, because the results overwrite
the X bank in place and a pass-1 reload overwrites the G bank. The equalizer
may still be loading the last granules of that pass when their ``fb_done``
leaves, because the reads run ahead of the loads. The feed therefore starts a
granule only while the equalizer has no load pending, and the equalizer's
loads take the G bank read port before the feed's.

8.4 Gains and weights
---------------------

A feedback result does not form its gain from 1 - X_pp, because for a layer
with Delta_p near 2^-12 that difference keeps only a few bits of the 16-bit
X_pp. The weight writer forms the gap gap_p = (S X S G)_pp instead, which
equals 1 - X_pp for the exact inverse, from the result rows and the
granule's G, and uses it in every place where section 4.1 uses 1 - X_pp.

Before it takes the first row of a feedback result, the weight writer reads
the L / 2 words of the granule's G from the G bank (address of section 8.3,
granule unit u of section 2.2) in L / 8 cycles. It reads in cycles in which
the equalizer's G loader does not read, and the feed reads only in cycles in
which neither of them does. The reads start once the result's first row is
offered, because in pass 1 the feed writes the words only while it sends the
request. The words are held until the result's row 0 has been taken.

With n the job's layer count (``num_layers`` of the job record, 0 taken as 1
and above L taken as L), s_p of the job record as an unsigned 16-bit integer,
e_p the ``row_exp`` of row p, and g_pq and e_G from the G words, every pair
p <= q < n gives

::

    c_pq  = Re(x_pq) Re(g_pq) + Im(x_pq) Im(g_pq)     exact
    zc_pq = max(0, bits(c_pq) - 16)
    m_pq  = sat16(rnd(c_pq, zc_pq))
    h_pq  = zc_pq + e_p + e_q + e_G - 13
    A_pq  = al(m_pq s_q, h_pq)                        a term of layer p
    B_pq  = al(m_pq s_p, h_pq)                        a term of layer q, only for q > p

with al(v, h) = sat48(v 2^h) for h >= 0 and sat48(rnd(v, -h)) for h < 0.
Im(g_pp) is the zero of the G bank, and Im(x_pp) is taken as delivered. Each
layer p < n then has the exact sum of its n terms

::

    V_p   = sum over q >= p of A_pq + sum over q < p of B_qp

which is gap_p / s_p in units of 2^-32, because the real part of
x_pq conj(g_pq) is the entry of both X G and G X that gap_p and gap_q need. The
gap of row p is

::

    gz    = fmul(ufl(V_p, 32), su)        if V_p > 0 and no term of V_p was clamped
    gz    = du                            otherwise, and for every row p >= n
    gq    = min(floor(gz_m 2^(gz_e + 16)), 2^31)   if gz is formed from V_p
    gq    = d                             otherwise

with d and du of section 4.1. A term is clamped only when the magnitude of
s_q Re(X_pq conj(G_pq)) reaches 2^15, and V_p is zero or negative only when gap_p is below
the rounding of the terms, for example for a layer with no signal.

Every feedback row p then gives the values below in place of those of
section 4.1.

::

    su    = ufl(s_p, 15)                      s_p
    dl    = ufl(s_p^2, 30)                    Delta_p
    rdl   = recip(dl)
    kr    = recip(gz)                         1 / gap_p
    rx    = recip(X_pp)
    wr    = fmul(gz, rx)                      gap_p / X_pp
    xd    = fmul(X_pp, dl)                    Delta_p X_pp
    en    = fmul(xd, kr)                      error variance Delta_p X_pp / gap_p
    ven   = min(floor(en_m 2^(en_e + 25)), 2^54 - 1)      en in Q14.40
    cr    = fmul(kr, su)                      per-RE gain s_p / gap_p
    vr    = fmul(wr, rdl)                     per-RE weight gap_p / (Delta_p X_pp)

The job sums of section 4.2 take gq in place of d and ven in place of vnu,
Gsum_p = sum of gq and Nsum_p = sum of ven, so that Nsum_p / K is
Delta_p nu_p and does not reach the Q14.40 limit for any Delta_p. The job
figures are

::

    rK    = recip(ufl(K, 0))
    gm    = fmul(ufl(Gsum_p, 31), rK)        g_p, mean of gap_p
    nm    = fmul(ufl(Nsum_p, 40), rK)        Delta_p nu_p
    kj    = recip(gm)                        kappa_p
    vj    = recip(nm)                        1 / (Delta_p nu_p)
    gj    = fmul(kj, gm)                     gamma_p
    cj    = fmul(kj, su)                     s_p / g_p

The scalar word of the feedback scalar store (address u, layout of section
5.2) holds cr and vr for an OFDM job, written per granule, and cj and vj for a
DFT-spread job, written at unit 3 prb_start. The word of the feedback scale
store at the same address and time holds s_p of the job record, layer p in
bits 16 p + 15 to 16 p, which the equalizer needs for Y_q of section 8.5. The
two stores are separate because the layer scales are read with G for the
first array operation and the gains and weights with X for the second. The
``fb_weight_stats`` record carries ``kappa`` = kf(kj), ``gamma`` = fix(gj, 14)
and ``sinr_log2`` = 256 vj_e + LOG[bits 14 to 9 of vj_m] as in section 4.4.
The counts are formed as in the first pass.

The rows of a result enter the scalar pipeline in the order L - 1 down to 0,
as in the first pass, but only once row 0 has been taken and every V_p is
complete. The gap product takes one row per cycle. The first row of a result
waits L / 8 + 2 cycles for the G words when the G loader leaves the port free,
so a result takes L + L / 8 + 2 cycles at the intake, below the 2 L cycles of
zm_inv's initiation interval. The first pass keeps the values of section 4.1,
where Delta_p = 1.

The gap is the gain of the delivered X on the layer's own symbol, so
gamma_p = 1 holds for the equalizer as built even where X differs from the
exact inverse, as a Neumann result does. The Zlarin-MIMO Algorithm
Specification, section 9, gives its error bound.

8.5 Feedback equalizer
----------------------

For one RE of a feedback command, with mf_q = (m_q, exp_mf) from the mf field,
b_q the soft-symbol mean of layer q (Q4.12) from the soft field, the
granule's G (g_pq, e_G) and X (x_pq, e_p), the unit computes the two products
below. Lanes q at or above num_layers of b, m and y are taken as zero, and
"max over active q" runs over q < num_layers.

The first array cycle forms the feedback product G S_bar. The operand of entry
(p, q) is g_pq for q >= p and conj(g_qp) for q < p.

::

    Q_pq = operand(p, q) b_q                    exact complex product
    U_p  = sum over q of rnd(Q_pq, 5)           per part, exact, within 2^30
    zu   = max(0, max over active q of bits(U_q) - 16)
    v_p  = sat16(rnd(U_p, zu))                  value v_p 2^(e_G - 22 + zu)

The residual and the layer scale follow in two stages outside the array.

::

    em   = exp_mf - 15
    ev   = e_G - 22 + zu
    ec   = max(em, ev) + 1
    r_p  = sat16(rnd(m_p, ec - em) - rnd(v_p, ec - ev))   value r_p 2^ec
    Y_q  = s_q r_q                                 exact, per part
    zy   = max(0, max over active q of bits(Y_q) - 16)
    y_q  = sat16(rnd(Y_q, zy))                     value y_q 2^(ec - 15 + zy)

The second array cycle is the equalizer of section 4.5 with m_q replaced by
y_q, exp_mf by ec + zy (not limited to 8 bits) and the gain by cr of the RE's
granule (OFDM) or cj (DFT-spread). Its result c_p is in Q4.12, and the sample is

::

    S~_p = sat16(b_p + c_p)                        per part, Q4.12

The weight lanes carry vr (OFDM, per granule) or vj (DFT-spread). The
exponents em and ev can differ by any amount. For a shift s above 16,
rnd(v, s) of a 16-bit v is zero.

The array takes one operation per cycle: a first-pass RE, or the first or
second product of a feedback RE. The first product leaves the array after the
adder tree with U_p and the widths of section 4.5, and the residual and layer
scale take eight stages outside it. The second product of an RE therefore
enters the array log2(L) + 13 cycles after its first product (17 in the large
build, 16 in the small one), in the cycle that the first product reserved for
it. A first-pass RE or another first product may enter in any cycle that no
second product holds. When both contexts have an RE ready, whole REs alternate
between them, so a feedback RE costs two cycles and a first-pass RE one. While
the feedback context is idle, no cycle is reserved and the first-pass rate is
that of section 6.2.

The feedback mf reads and soft reads of one RE use the same address
{buffer, symbol, k}, in ascending k. Each port issues its reads on its own
grants, at most one every two cycles, and the RE waits until both words are
in its return queues (8 words each). A stricter rule that both reads are made
in the same cycle would need each request to depend on the other port's
combinational grant, and ``soft_rd`` waits for ``soft_wr`` on its own region.

G and the layer scales of a granule are needed until the first product of its
last RE, X, the gains and the weights until the second one. Each set has two
operand entries and its own loader, which fills the free entry of the next
granule in L / 8 cycles. The X loader follows the granules that the G loader
has taken, in the same entry order, so the X entry of the next granule is
ready before its first second product even at one first product per cycle.
The mf word, e_G and the layer scales of each first product wait in a queue
of 16 entries for the residual, and the soft means wait in a queue of 32
entries for the sum S~_p.

8.6 Soft return
---------------

The demapper sends the soft-symbol blocks of non-final passes of both lanes on
one stream, whole blocks at a time, each lane in its command order. The soft
return matches every block to its command by lane (``block.pass`` 0 for lane
0, 1 to 3 for lane 1) and order, and takes ``buffer`` and ``prb_start`` from
that command. The mean of sample n of a DFT-spread block goes to
``soft_dft_in`` with ``inverse`` clear and comes back from ``soft_dft_out``.
An OFDM block is taken as it is, but only while no DFT-spread block of its lane
is in zm_dft #1, so every lane's blocks reach the soft turn ring in command
order.

The slot store's soft field has no write mask, so a layer block cannot be
written into the RE rows alone. Each lane therefore has a soft turn ring of 16
layer banks of 1,638 words of 128 bits, word t of bank p holding samples 4 t to
4 t + 3 of layer p. A command of N REs claims N / 4 words of the ring. When the
last layer block of the command is in, word t is read from all banks at once
for t = 0 to N / 4 - 1 and written as four slot-store rows, one per cycle, RE
4 t + i to row {buffer, symbol, 12 prb_start + 4 t + i} with layer p in bits
32 p + 31 to 32 p. Lanes at or above num_layers are written as zero. A word
is freed once its four rows are loaded for writing. A ``soft_done`` record
(tag, buffer, symbol and pass of the command) leaves after the last row of its
command, in command order per lane. The blocks of an erasure command write
nothing, and their ``soft_done`` leaves after the last of them is in and after
the records of the lane's earlier commands. A ring holds 6,552 REs, two full
symbols, so one command is written while the next arrives.

The soft return writes one row per cycle while ``soft_wr`` grants, and accepts
one soft beat per cycle. A lane is never held by it for more than the rows of
one command. A beat of the lane that is offered on ``soft_in`` waits at most R
consecutive cycles, R being the row count (12 ``prb_count``) of the largest of
the lane's commands that still hold ring words, or of the beat's own command
if that is larger. The bound applies while ``soft_wr`` grants and
``soft_done`` is ready in every cycle, every command is sent before its
blocks, and no DFT-spread block is inside zm_dft #1. Each erasure command of
the lane in flight can add one cycle to it.

The soft return is built as the module ``zm_dfe_soft`` with its checker
``zm_dfe_soft_checker``, tested on its own (section 9.4) and placed in zm_dfe.
Its ports are listed below, with ``soft_in``, ``soft_dft_in``,
``soft_dft_out``, ``soft_wr`` and ``soft_done`` as in section 8.2.

================  =========  ===============================  ==============================================
Port              Direction  Payload                          Use
================  =========  ===============================  ==============================================
``cmd_lane0``     sink       ``eq_cmd_t``                     Every non-final command of lane 0, in order
``cmd_lane1``     sink       ``eq_cmd_t``                     Every non-final command of lane 1, in order
================  =========  ===============================  ==============================================

zm_dfe forwards every non-final command of a lane, erasures included, to its
``cmd_lane`` port, where a queue holds four. A command is taken from
``eq_cmd`` or ``fb_cmd`` only in a cycle in which its equalizer queues and,
for a non-final command, that port can take it. A soft beat waits on ``soft_in``
until the command of its lane is present, so a lane's command must be sent
before its blocks, or the blocks of the other lane behind it wait as well.

The first beat of a command claims its N / 4 ring words, or none for an
erasure, and an entry in a queue of eight commands per lane. Because the
words are claimed before a block enters zm_dft #1, ``soft_dft_out`` is never
held, and the blocks of one lane never stop those of the other inside the
shared transform. A beat of layer p is written into bank p of the ring in the cycle
after it is taken from ``soft_in`` (OFDM and erasure blocks) or in the cycle
it returns from zm_dft, and the command becomes ready for the writer with its
last block. An erasure block is taken and counted but not written.

Each lane has a row writer, which takes the lane's ready commands in order.
It reads word t from all banks of the lane and loads its four rows, one per
cycle, into a queue of two rows shared by both writers, from which
``soft_wr`` is requested, so the grant does not reach the ring read enables.
A writer reads the first word of its next command in the cycle that loads the
last row of the current one, so its rows follow each other without a gap.
An erasure command loads a single queue entry that carries its record and
writes nothing.

The two writers load one entry per cycle between them. When both have one,
the writer of the lane of the beat at the head of the two-beat intake queue
behind ``soft_in`` loads, and when no beat is there they take turns entry by
entry. A lane whose intake waits for ring words therefore has the queue to
itself and gets one word back every four cycles. The rows of one command are
written in order, and rows of the two lanes can interleave. Their order
between lanes is free.

``soft_done`` is offered in the cycle in which the last row of a command is
granted on ``soft_wr``, or an erasure entry reaches the head of the queue.
When it is not ready in that cycle, the record is held and offered until
taken. Meanwhile the last row or erasure entry at the head of the queue waits,
and other rows are still written. No record therefore leaves before the last
row of its command. When ``soft_done`` is ready in every cycle, the record of
a command with rows is taken in the cycle in which its last row is granted.

8.7 Flow control and reset
--------------------------

The feedback turn buffer, zm_dft #2 path and ``fb_demap_out`` follow sections
6.2 and 6.3 with the feedback command stream in place of ``eq_cmd``. The two
contexts have separate command queues, operand registers and turn buffers, so
neither waits for the other except for the array cycles of section 8.5. Reset
acts as in section 6.4 on every part of the feedback context, drops the soft
turn rings and frees their words. ``fb_weight_job``, ``fb_cmd`` and
``soft_in`` accept in the first cycle after reset.

9. Verification
===============

9.1 Testbench
-------------

The unit testbench (``dv/tb/dfe``) drives the ports from files written by
``dv/tb/dfe/dfe_gen.py``, with random gaps on every input, random
backpressure on every output and random grant stalls on ``mf_rd``, whose
read data returns in order after a fixed latency. An echo of ``dft_in`` to
``dft_out`` stands in for zm_dft, so a DFT-spread block reaches the demapper
with the samples it had before the transform. The generator draws a channel
per granule, forms the Gram beats from it, puts the double-precision inverse
of G + I into zm_inv's result format and forms mf = H^H y of the same
channel, so the equalized samples lie near the transmitted QPSK points. It
also inserts Gram beats and results of the downlink client, which the unit
must drop. Equalizer commands are sent once every stats record has left, as
section 2.6 requires.

The expected requests, stats records, completion records, transform blocks
and demapper blocks of the first pass come from the bit-true reference
``dv/tb/dfe/dfe_ref.py``, which follows sections 3 to 5, and
``dv/tb/dfe/dfe_check.py`` compares every beat bit for bit, including
``last``. It also requires every reported gamma of an active layer to lie
within 2^-10 of 1 (16,384 plus or minus 16). The testbench has a cycle
watchdog, runs with random initial state, and carries the stream and RAM
port checkers and ``zm_dfe_checker``. A reset in mid-traffic restarts every
input, and only the outputs after it are compared.

The feedback tests add ``dv/tb/dfe/dfe_fb_gen.py``. It draws the jobs of one
slot on one buffer, sends the Gram beats of pass 1 with some downlink beats
among them, and for each pass draws the layer scales (512, 1.0 or between),
puts the double-precision inverse of S G S + I into zm_inv's result format
and draws soft means near the QPSK points for every RE, with random values in
the lanes at or above the layer count. The testbench orders the inputs as
zm_sched would. The records of a pass wait for every ``fb_done`` of the
passes before it, the commands of a pass for every ``fb_weight_stats`` record
up to that pass, and a feedback result only after its request row, while
the results of both contexts share ``inv_resp`` a whole granule at a time.
``fb_mf_rd`` and ``soft_rd`` grant and stall on their own. The soft means of
a pass are read from a separate image per pass. An echo stands in for zm_dft
#2 and zm_dft #1, and every demapper block of a non-final pass comes back on
``soft_in`` with its samples as means. The expected requests follow section
8.3, and the expected feedback stats records and blocks come from the
feedback functions of the bit-true model ``dv/model/zm_model/dfe.py``
(``feedback_statistics`` and ``feedback_equalize``), which was written from
sections 8.4 and 8.5 apart from this unit. The check compares the five
feedback streams and the ``soft_done`` records bit for bit and applies the
gamma bound to the feedback stats as well.

The tests are listed in ``dv/tb/dfe/tests.list`` and run with
``python3 dv/scripts/run_tests.py -k "^dfe_(?!soft)"``. The results of the
last run are given after the table.

=======================  =====  ==============================================================
Test                     Build  Contents
=======================  =====  ==============================================================
dfe_random_large         64/16  Four jobs on both buffers, OFDM and DFT-spread, granules 4
                                and 12, 1 to 16 layers, two users with one channel in some
                                granules, 15% erasure commands, 20% gaps, 30% output and
                                grant stalls
dfe_random_small         32/8   As above with up to 8 layers
dfe_backpressure_large   64/16  40% gaps, 70% output stalls, 60% grant stalls, read latency 5
dfe_backpressure_small   32/8   As above
dfe_erasure_small        32/8   Six jobs, 60% erasure commands
dfe_long_small           32/8   Eight jobs of up to 20 PRBs at 30 dB
dfe_reset_large          64/16  Reset in mid-traffic, then the whole sequence again
dfe_reset_small          32/8   As above
dfe_rate_large           64/16  One OFDM job of 50 PRBs with granule 4, no stalls
dfe_rate_small           32/8   As above
dfe_full_ofdm_large      64/16  One OFDM job of 273 PRBs with granule 4 (3,276 REs)
dfe_full_ofdm_small      32/8   As above
dfe_full_dfts_large      64/16  One DFT-spread job of 270 PRBs with granule 12 (3,240
                                samples), two symbols
dfe_full_dfts_small      32/8   As above
dfe_dfts_offset_small    32/8   As above on PRBs 2 to 271, with the tag index counted in
                                granules of 12 subcarriers
dfe_with_dft_small       32/8   Six jobs of up to 12 PRBs with zm_dft in place of the echo,
                                the demapper blocks of DFT-spread jobs checked against the
                                bit-true model of zm_dft
dfe_fb_ofdm_small        32/8   Three OFDM jobs in two feedback passes, no first-pass traffic
dfe_fb_dfts_small        32/8   Three DFT-spread jobs in two feedback passes
dfe_fb_low_scale_small   32/8   Two jobs in three feedback passes with every active s_p = 512
                                (rho near 1)
dfe_fb_both_small        32/8   Four first-pass jobs and three jobs in two feedback passes at
                                the same time
dfe_fb_reset_small       32/8   Two first-pass jobs and two feedback jobs, reset at cycle 900
                                during the feedback passes, then the whole sequence again
dfe_fb_rate_small        32/8   One OFDM feedback job of 50 PRBs with granule 4, no stalls
dfe_fb_both_rate_small   32/8   The same job beside a first-pass OFDM job of 50 PRBs
dfe_fb_random_large      64/16  Three first-pass jobs and two jobs in two feedback passes
=======================  =====  ==============================================================

In the last run, ``python3 dv/scripts/run_tests.py -k "^dfe_(?!soft).*_small$" -j 3``,
all seventeen small-build tests of this testbench passed with the gap of
section 8.4 and the ``kappa`` field of section 4.4. The seven large-build tests,
``dfe_fb_random_large`` among them, passed in the same version in two runs that
selected them by name with ``-j 2``.

Every generated mf word carries random values in the lanes at or above the
job's layer count, which the unit must ignore.

The model itself is checked against double precision by
``dv/model/tests/test_dfe.py`` (part of ``make test-model``): fmul and ufl
within their rounding, the per-RE gain and weight of section 4.1 within 2^-13
for X_pp from 2^-24 to 0.97, gamma within 2^-10 of 1 and the SINR field within
4 units for random jobs, and the equalizer on a diagonal X with different
per-layer exponents.

9.2 Measured figures
--------------------

The rate tests count the RE rows written into the turn buffer and the cycles
between the first and the last of them.

==========================  =====  ======  ======================================
Figure                      Build  Target  Measured
==========================  =====  ======  ======================================
Equalizer REs per cycle     64/16  1       1.000, 600 REs in 600 cycles
                                           (``-k dfe_rate_large``)
Equalizer REs per cycle     32/8   1       1.000, 600 REs in 600 cycles
                                           (``-k dfe_rate_small``)
Feedback REs per cycle      32/8   0.5     0.500, 600 REs in 1,199 cycles
                                           (``-k dfe_fb_rate_small``)
==========================  =====  ======  ======================================

With both contexts busy (``-k dfe_fb_both_rate_small``, one first-pass and
one feedback OFDM job of 50 PRBs, no stalls), the first-pass rows took 1,195
cycles for 600 REs (0.502 per cycle) and the feedback rows 1,489 cycles
(0.403 per cycle). Each window includes cycles in which the other context had
finished, so neither figure is the shared rate of section 8.5. The first-pass
rate tests run with the feedback context idle. The large-build rate test gave
the figure of the table again with the feedback context and the gap in place.

At the top level, the small-build full-load test (``top_full_load_small``,
two slots of a 270-PRB and a 3-PRB DFT-spread job, seed 141) was run with the
turn buffer as a ring of rows and a weight queue of 8 blocks. The LLRs of
slot 1 left 183,484 cycles after those of slot 0, twice the input period of
91,732 cycles. Over the 413,603 measured cycles the first RE of a command
waited 234,347 cycles for free turn buffer rows, while ``dft_in`` was idle
with zm_dft ready for 230,147 cycles and never refused a beat. The block
reader thus offered blocks only about half of the time. With the weight
queue of 32 blocks the same test gave 114,660 cycles between the last LLRs of
the two slots, last-LLR latencies of 70,140 and 93,068 cycles, and no cycle
in which the first RE of a command waited for turn buffer rows. The
large-build figure was not measured with the 32-block queue. Both figures
predate the deeper channel queue of zm_mf, and the figures after it are in the
Verification Plan, section 7.1.

9.3 Coverage limits
-------------------

Apart from dfe_with_dft_small, the unit tests use the echo in place of
zm_dft, and all of them use inverter results formed in double precision, so
the joint behaviour with zm_inv is left to the top-level tests. The feedback tests use echoes for zm_dft #1 and #2, soft means
drawn at random rather than from the demapper, and inverses formed in double
precision, and they check the ``soft_done`` records but not the soft rows
written. The expected values come from the bit-true model of this
specification, so a misreading shared by the model and the RTL would not be
found by these tests.

9.4 Soft return tests
---------------------

The soft return testbench (``dv/tb/dfe_soft``) drives ``zm_dfe_soft`` with the
real zm_dft in place of zm_dft #1, random gaps on ``soft_in`` and both command
ports, random stalls on both sides of zm_dft and on ``soft_done``, and random
grant stalls on ``soft_wr``. ``dv/tb/dfe_soft/soft_gen.py`` draws the commands
of both lanes, with OFDM and DFT-spread commands, erasures and layer counts
from 0 to above NUM_LAYER, and random means for every block, and interleaves
whole blocks of the two lanes. The expected rows apply the layout of section
8.6 to those means, with each DFT-spread block first transformed by the
bit-true model of zm_dft (``dv/model/zm_model/dft.py``).
``dv/tb/dfe_soft/soft_check.py`` requires every row written to be the next
expected row of exactly one lane in address and data, every ``soft_done``
record to be the next record of its lane, and every record to leave after the
last row of its command. The stream and
RAM port checkers and ``zm_dfe_soft_checker`` are bound, and a reset in
mid-traffic restarts every input, after which only the later outputs are
compared.

The tests are listed in ``dv/tb/dfe_soft/tests.list`` and run with
``python3 dv/scripts/run_tests.py -k dfe_soft_``. All passed.

===========================  =====  ==============================================================
Test                         Build  Contents
===========================  =====  ==============================================================
dfe_soft_random_large        16     Twelve commands per lane of 1 to 12 PRBs, half DFT-spread, 15%
                                    erasures, 20% gaps, 30% stalls and grant stalls
dfe_soft_random_small        8      As above
dfe_soft_backpressure_large  16     40% gaps, 70% stalls, 60% grant stalls
dfe_soft_backpressure_small  8      As above
dfe_soft_erasure_small       8      Sixteen commands per lane, 60% erasures
dfe_soft_full_dfts_large     16     A 270-PRB DFT-spread command (3,240 samples) on lane 1 among
                                    commands of up to 30 PRBs
dfe_soft_full_dfts_small     8      As above
dfe_soft_reset_large         16     Reset in mid-traffic, then the whole sequence again
dfe_soft_reset_small         8      As above
dfe_soft_rate_large          16     Four OFDM commands per lane of 20 to 50 PRBs and 16 layers, no
                                    gaps or stalls, intake rate and record timing
dfe_soft_rate_small          8      As above with 8 layers
dfe_soft_hold_lane_small     8      Ten OFDM commands of 100 to 273 PRBs and 1 or 2 layers on
                                    lane 0 only, no stalls, longest hold of a lane
dfe_soft_hold_small          8      As above on both lanes
===========================  =====  ==============================================================

The figures below were measured by the named tests. The intake rate counts the
soft beats taken and the cycles from the first to the last of them. The hold
is the longest run of cycles in which a beat of the lane is offered on
``soft_in`` and not taken, against the rows of the largest command of the
test.

==============================  =====  ===========================  ==================================
Figure                          Build  Target                       Measured
==============================  =====  ===========================  ==================================
Soft beats per cycle            16     1                            1.000, 12,576 beats
                                                                    (``-k dfe_soft_rate_large``)
Soft beats per cycle            8      1                            1.000, 6,792 beats
                                                                    (``-k dfe_soft_rate_small``)
Longest hold, one lane          8      Rows of one command (3,204)  2,529 cycles
                                                                    (``-k dfe_soft_hold_lane_small``)
Longest hold, two lanes         8      Rows of one command (3,264)  2,625 cycles
                                                                    (``-k dfe_soft_hold_small``)
==============================  =====  ===========================  ==================================

In the rate tests every ``soft_done`` record left in the cycle of its last row
write. Inside zm_dfe, the feedback tests of section 9.1 return every block of
a non-final pass to ``soft_in`` and compare the ``soft_done`` records, but not
the rows written. The soft return has not been run at the top level.
