=====================================================
zm_dlw: downlink weights
=====================================================

1. Design
=========

zm_dlw computes the regularized zero-forcing precoder of every PRB of a
downlink job and writes it into zm_prec's weight store. With H the layers x
antennas channel of the PRB, alpha the regularization and P the per-layer
powers of the job, the unit forms ::

    A = H H^H + alpha I,   X = A^-1,   W = H^H X,
    F = W P^(1/2) / ||W P^(1/2)||_F

as in the Zlarin-MIMO Algorithm Specification, section 7. The Frobenius norm
is taken over one PRB (section 5).

The work of one PRB passes through six parts in order.

1. The reader issues one read of the PRB's channel table, passes the rows on
   to zm_gram's downlink row port and keeps a copy in the H store.
2. zm_gram forms the plain Gram H H^H of the PRB from the rows (zm_gram
   specification, sections 4.3 to 4.5).
3. The inverter feed collects the Gram beats in one of two Gram banks and
   sends the upper triangle to zm_inv's downlink client with ``diag_load``
   alpha, so that zm_inv inverts A in the job's inversion mode.
4. The X writer takes zm_inv's result rows into the X store and adds the
   singular, residual and fallback flags to the job's counts.
5. The W array loads X into one of two operand registers and reads the H
   rows back from the H store. It forms one row of W^H per antenna, four
   layers per cycle with L complex multipliers each, and writes the rows
   into one half of the W store.
6. The output stage reads the W rows of a PRB once. This norm pass rounds
   every row to the column scale of section 4.3, sums the column energies
   and writes the rounded rows into one half of the scaled W store. The norm
   and the layer gains are then formed through a zm_rsqrt, and the row pass
   reads the rounded rows back, scales them by the layer gains and sends
   them to zm_prec. The square roots of the layer powers are formed once per
   job through a second zm_rsqrt in the job table.

Every part runs concurrently on different PRBs. Within the output stage,
the norm pass of one PRB, the norm steps of the PRB before it and the row
pass of the PRB before that run at the same time. Work enters the unit only
when every store that it will need is reserved (section 6.1), so zm_dlw never
holds back the shared zm_gram output or zm_inv result stream.

The channel rows are read once per PRB. The copy in the H store is what W =
H^H X reads, which halves the downlink table traffic and keeps the order of
the one row stream simple. The H store is sized for the PRBs in flight
between the read and the W array.

The storage of the large build is listed below. The H, X, W and scaled W
stores are ``zm_ram_1r1w`` wrappers. The Gram banks and the operand registers are flops,
because they are written at fixed positions or read in full every cycle.

======================  ======================================  =============
Store                   Organization                            Size (bits)
======================  ======================================  =============
H store                 8 PRBs x 64 rows, 512 bits              262,144
X store                 8 PRBs x 16 rows, 520 bits              66,560
W store                 2 PRBs x 64 rows, 1,024 bits            131,072
Scaled W store          2 PRBs x 64 rows, 512 bits              65,536
Gram banks              Flops, 2 x 136 entries of 32 bits       8,704
X operand registers     Flops, 2 x 16 x 16 entries of 32 bits   16,384
Job table               Flops, 4 job records with powers        about 5,000
Output queue            zm_fifo, 8 x 576, RAM                   4,608
======================  ======================================  =============

In the small build the H store holds 8 x 32 rows of 256 bits, the X store 8
x 8 rows of 264 bits, the W store 2 x 32 rows of 512 bits and the scaled W
store 2 x 32 rows of 256 bits.

The parameters are given in the table below.

===========  =======  =========================================================
Parameter    Default  Meaning
===========  =======  =========================================================
NUM_ANT      64       Antennas, 64 (large build) or 32 (small build)
NUM_LAYER    16       Layers L, 16 (large build) or 8 (small build)
===========  =======  =========================================================

2. Interfaces
=============

2.1 Ports
---------

The ports are listed below. Every stream is a ``zm_stream_if``. Types without
a package name are in ``zm_dlw_pkg``.

================  =========  ==============================  =======================================================
Port              Direction  Payload                         Use
================  =========  ==============================  =======================================================
``clk``           input      ``logic``                       Clock
``rst_n``         input      ``logic``                       Synchronous active-low reset
``job_in``        sink       ``dlw_job_t``                   Downlink job records from zm_sched_dl
``chan_req``      source     ``zm_pkg::rd_req_t``            Channel table reads, to ``dl_chan_req`` of zm_dma_regs
``chan_data``     sink       ``zm_pkg::rd_data_t``           Their rows, from ``dl_chan_data``
``gram_req``      source     ``zm_gram_pkg::gram_req_t``     Requests to zm_gram's ``dl_req``
``gram_rows``     source     ``zm_pkg::rd_data_t``           Rows to zm_gram's ``dl_rows``
``gram_in``       sink       ``zm_gram_pkg::gram_beat_t``    Downlink beats of zm_gram's ``gram_out``
``inv_req``       source     ``zm_inv_pkg::inv_req_t``       Requests to zm_inv's ``downlink_req``
``inv_in``        sink       ``zm_inv_pkg::inv_resp_t``      Downlink results of zm_inv's ``result``
``weight_out``    source     ``zm_prec_pkg::weight_beat_t``  Job records and weight rows to zm_prec
``done_out``      source     ``dlw_done_t``                  One record per job after its last weight row
``free_buffers``  input      2 bits                          ``free_buffers`` of zm_prec
``abort_valid``   input      ``logic``                       Abort the job named by ``abort_tag``
``abort_tag``     input      8 bits                          Tag of the job to abort
``flush``         input      ``logic``                       Flush in progress (``flush_req``)
``slot_open``     output     ``logic``                       The last job taken on ``job_in`` lacked ``last_in_slot``
================  =========  ==============================  =======================================================

``gram_in`` and ``inv_in`` are always ready outside reset. A beat of another
client is taken at once and dropped, and only a beat whose ``tag.client`` is
``CLIENT_DOWNLINK`` is used. ``last`` is set on the final beat of every
request and result, on every job record of ``done_out`` and on the final
weight beat of a downlink slot. The unit ignores ``last`` on ``job_in``,
``gram_in`` and ``inv_in`` and counts beats instead.

In zm_top, ``gram_out`` of zm_gram and ``result`` of zm_inv are routed by
``tag.client`` through plain multiplexers. A ``CLIENT_DOWNLINK`` beat is
offered to ``gram_in`` or ``inv_in`` alone and taken on its ready, and every
other beat goes to zm_dfe alone and is taken on zm_dfe's ready, so the
multiplexer never holds a beat on the readiness of the other client. zm_gram
and zm_inv each send their beats in one order, however, so a downlink beat
queued behind an uplink beat that zm_dfe holds still waits until that beat is
taken. ``abort_valid`` and ``abort_tag`` come from zm_sched_dl,
and ``done_out`` and ``slot_open`` go to it.

``slot_open`` is low after reset and in every cycle after a flush has begun.
It is set to the inverse of ``last_in_slot`` of every job record taken on
``job_in``, and a flush clears it. The job taken next is the first job of a
slot exactly when ``slot_open`` is low. zm_sched_dl reads it instead of
keeping a copy.

2.2 Job record
--------------

A ``dlw_job_t`` record is one downlink job as the scheduler took it from the
downlink ring (Interface Specification, section 9.4). Its fields are listed
below, most significant first.

===================  ======  ============================================================
Field                Bits    Use
===================  ======  ============================================================
``tag``              8       Job tag
``slot_num``         8       Downlink slot number
``last_in_slot``     1       Last job of the downlink slot
``aborted``          1       The job was aborted before its record was offered. It takes
                             no PRB and sends only its job record (section 6.5)
``inv_mode``         1       0 exact inverse, 1 Neumann series, copied to the requests
``neumann_factors``  3       Neumann factors, copied to the requests
``prb_start``        9       First PRB of the job
``prb_count``        9       PRBs of the job, 1 to 273
``num_layers``       5       Layers, 0 taken as 1 and above L taken as L
``alpha``            24      ``ufloat_t`` alpha, mantissa ``alpha_mant`` and exponent
                             ``alpha_exp`` of the descriptor, not normalized
``chan_exp``         8       Signed exponent of the channel table
``layer_power``      16x16   Power P_l of layer l, unsigned Q2.14, layer l in bits
                             16l+15 to 16l
``chan_addr``        64      Channel table address, 64-byte aligned
===================  ======  ============================================================

The record of a job must be offered in slot order, all jobs of one slot
before the jobs of the next, with ``last_in_slot`` set on the slot's final
job. The job table holds four jobs from the record until the job's done
record has been taken.

2.3 Channel reads
-----------------

PRB n of a job (n from 0) is read with one request of NUM_ANT beats at
``chan_addr + 64 NUM_ANT n``, with the job tag as ``tag``. The beats are the
antenna rows of the PRB, antenna 0 first, in the row layout of the zm_gram
specification, section 3.2 (layer l in bits 32l+31 to 32l, real part in the
low half). Requests are issued in PRB order, one PRB after the other, and
each one only when the PRB has its stores reserved (section 6.1).

Every row is passed on unchanged on ``gram_rows`` and written into the H
store in the same cycle. ``chan_data.ready`` is ``gram_rows.ready``, so the
unit adds no storage and no cycle to the row stream. The ``error`` bit of any
row of a job marks the job's done record.

2.4 Gram beats and inverter requests
------------------------------------

With every channel read, the unit sends one request on ``gram_req`` with the
fields below, so that zm_gram forms the Gram of one PRB per request.

=================  ==============================================================
Field              Value
=================  ==============================================================
``granule``        0
``num_granules``   1
``first_granule``  PRB number, ``prb_start + n``
``chan_exp``       ``chan_exp`` of the job
``num_layers``     ``num_layers`` of the job
``buffer``         0
``job_tag``        ``tag`` of the job
=================  ==============================================================

Beats of ``gram_in`` whose ``tag.client`` is CLIENT_DOWNLINK belong to the
PRBs in request order, NG beats per PRB (NG = 17 in the large build and 9 in
the small one), entry n = E b + i of the row-major upper triangle in
``entry[i]`` of beat b (zm_gram specification, section 3.3). ``tag.error``
marks the job's done record.

Once the last beat of a PRB is in its Gram bank, the unit sends L request
beats, row p in beat p, with the fields below.

===================  ==============================================================
Field                Value
===================  ==============================================================
``tag``              client CLIENT_DOWNLINK, job ``tag.job_tag``, granule
                     ``tag.granule`` of the Gram beats, slot buffer 0
``inv_mode``         ``inv_mode`` of the job
``neumann_factors``  ``neumann_factors`` of the job
``num_layers``       ``tag.num_layers`` of the Gram beats
``gram_exp``         ``exp`` of the Gram beats
``diag_load``        ``alpha`` of the job
``layer_scale``      16'h8000 in every lane
``gram_row``         g_pq in lane q for q >= p and zero for q < p. The imaginary
                     part of g_pp is sent as zero
===================  ==============================================================

2.5 Inverter results
--------------------

Results whose ``tag.client`` is CLIENT_DOWNLINK belong to the PRBs in request
order, L beats per PRB, rows p = L - 1 down to 0. Row p carries ``row_exp``
e_p and x_pq in lane q for q >= p (zm_inv specification, section 2.3), and
both are written into the X store. ``singular_count``, ``ill_conditioned`` and
``fallback`` are read from row 0 and added to the job's counts (section 2.7).

2.6 Weight stream
-----------------

The weight beats follow the zm_prec specification, section 3.1. Every job
sends one job record followed by its weight rows, except a job that came
aborted, which sends its job record alone (section 6.5). The record carries the
job's ``tag``, ``slot_num``, ``prb_start``, ``prb_count``, ``num_layers``
(after the limits of section 2.2) and ``aborted`` (section 6.5). The rows of
a job cover its PRBs in ascending order and, within a PRB, antennas 0 to
NUM_ANT - 1, each row with ``prb``, ``antenna``, the PRB's weight exponent
``exponent`` and the weights f_al of layer l in lane l. Lanes at or above
``num_layers`` are zero. ``last`` is set on the final row of a job with
``last_in_slot``, or on the job record of a job that came aborted with
``last_in_slot``.

The final row of a job carries ``aborted`` set when a channel row or a Gram
beat of the job carried ``error``, and every other row carries it clear. The
final row depends on the Gram of the job's last PRB, so every error of the
job is known when it is sent, and zm_prec learns of the failure before the
last beat of the slot (zm_prec specification, section 3.1).

2.7 Done record
---------------

A ``dlw_done_t`` record is sent for every job once its last weight row has
been taken by zm_prec, for a job that came aborted once its job record has
been taken, and in a flush as section 6.6 gives. Its fields, most significant first, are listed below.
The scheduler copies the counts into the job's completion record (Interface
Specification, section 9.5).

===================  ======  ============================================================
Field                Bits    Meaning
===================  ======  ============================================================
``tag``              8       Job tag
``slot_num``         8       Downlink slot number
``error``            1       A channel row or a Gram beat of the job carried ``error``
``singular_count``   16      Sum of ``singular_count`` over the job's PRBs
``residual_count``   16      PRBs whose result had ``ill_conditioned`` set
``fallback_count``   16      PRBs whose result had ``fallback`` set
===================  ======  ============================================================

The counts saturate at 16'hffff. They cannot reach it, since a job has at
most 273 PRBs and at most 16 clamped pivots per PRB.

3. Conventions
==============

All values are integers in two's complement unless marked unsigned. ``>>`` is
an arithmetic shift right, which is floor division by a power of two.
Exponents are integers without a range limit unless a step clamps them.

* rnd(v, s) is v 2^-s rounded half up, floor(v 2^-s + 1/2), for s > 0, and
  v 2^-s (exact) for s <= 0. For a complex v it applies to each part.
* sat16(v) clamps v to [-32768, 32767], and sat16s(v) to [-32767, 32767].
* bits(v) is the width of the shortest two's-complement field that holds v
  (bits(0) = bits(-1) = 1). For a complex value it is the larger of the widths
  of the two parts.
* msb(v) is the index of the highest set bit of a positive v.
* A ufloat_t (m, e) has the value m 2^(e - 15), with an unsigned 16-bit m.
* ufl(v, F) converts a non-negative integer v with F fraction bits. Zero gives
  (0, 0). Otherwise, with b = msb(v), m = rnd(v, b - 15). If m = 2^16 the
  result is (16'h8000, b + 1 - F), otherwise (m, b - F).
* fmulx(a, b) multiplies two ufloat values. If either mantissa is zero the
  result is (0, 0). Otherwise P = a_m b_m. If P >= 2^31 then m = rnd(P, 16)
  and e = a_e + b_e + 1, otherwise m = rnd(P, 15) and e = a_e + b_e. If
  m = 2^16 then m = 2^15 and e = e + 1. The exponent is not limited.
* fmul(a, b) is fmulx(a, b) followed by the limits of ufloat_t: an e above
  127 gives (16'hffff, 127) and an e below -128 gives (0, 0). This is the
  fmul of the zm_dfe specification, section 3.
* rsqrt(u) is zm_rsqrt, bit-exact as given in the common blocks
  specification. A zero mantissa gives (16'hffff, 127).

Layer l is active when l < L_j, the job's ``num_layers`` after the limits of
section 2.2. Antenna a runs from 0 to NUM_ANT - 1.

4. Arithmetic
=============

4.1 Inputs of one PRB
---------------------

The channel row of antenna a gives h_ak, the int16 pair of lane k, for
k < L. zm_inv's result gives, for the active layers, the exponents e_k and
the entries x_kq (q >= k) of row k. The Hermitian operand of layer rows l and
columns k is ::

    x_lk = x_lk (from row l, lane k)          for k >= l
    x_lk = conj(x_kl) (from row k, lane l)    for k < l

and x_lk = 0 when l or k is inactive. zm_inv keeps every part within
[-32767, 32767], so the conjugate does not wrap. The true inverse entry is
X_lk = x_lk 2^(e_l + e_k - 15). With e_max the largest e_k of the active
layers, every column k gets the shift ::

    s_k = min(5 + e_max - e_k, 33)

The cap at 33 changes no result, because every product below is smaller
than 2^31 in magnitude.

4.2 W product
-------------

For every active layer l and every antenna a, the unit forms the complex
sum ::

    P_lak = x_lk h_ak                     (exact complex product)
    S_la  = sum over active k of rnd(P_lak, s_k)

with each rounded term taken separately for the real and imaginary parts.
Each part of P_lak lies within 2^31, each rounded term within 2^26 and S_la
within 2^30, so the sum is exact in 32 bits and its order does not matter.
S_la = 0 for an inactive l. S_la is the conjugate of W_al up to a factor that
is common to the whole PRB::

    W_al = conj(S_la) 2^(e_l - e_max) 2^(2 e_max + chan_exp - 10)

4.3 Column exponents
--------------------

For every active layer l, with b_l the largest bits(S_la) over all
antennas, ::

    k_l = max(0, b_l - 16)
    w_la = sat16s(rnd(S_la, k_l))           for each part
    c_l = e_l - e_max + k_l

so that W_al is conj(w_la) 2^(c_l) up to the common factor. The largest part
of a non-zero column lies in [16384, 32767]. Because a column exponent is
kept per layer, a layer with a small e_l (a well-conditioned user beside two
users with identical channels) keeps 15 bits in w.

4.4 Column energies and maxima
------------------------------

For every active layer l, ::

    E_l = sum over a of rnd(Re(w_la)^2 + Im(w_la)^2, 8)
    m_l = max over a of max(|Re w_la|, |Im w_la|)

Each rounded square is below 2^23, so E_l is below 2^29 and m_l is at most
32767.

4.5 Norm
--------

The powers of the job give, once per job and for every active layer, ::

    pw_l = ufl(P_l, 14)                    P_l as ufloat_t
    sq_l = fmul(pw_l, rsqrt(pw_l))         P_l^(1/2)

A zero power gives pw_l = sq_l = (0, 0). For every active layer of a PRB, ::

    (u_m, u_e) = fmulx(pw_l, ufl(E_l, 0))
    y_l = u_e + 2 c_l

and u_l = (u_m, y_l) stands for P_l 2^(2 c_l) E_l. Let T be the set of active
layers with u_m > 0. If T is empty, N = (0, 0). Otherwise, with e_N the
largest y_l over T, ::

    A = sum over l in T of floor(u_m,l 2^(11 + y_l - e_N))
    (m_A, x_A) = ufl(A, 11)
    N = (m_A, x_A + e_N - 15)

with the exponent of N clamped to [-128, 127]. Each term is below 2^27, so A
is below 2^31, and a term with e_N - y_l >= 27 is zero. N stands for
sum_l P_l 2^(2 c_l) E_l, so the squared Frobenius norm of W P^(1/2) is
2^8 N times the square of the common factor of section 4.2. That factor
cancels in F. The reciprocal norm is r = rsqrt(N).

4.6 Layer gains
---------------

For every active layer, ::

    (g_m,l, g_e) = fmulx(sq_l, r)
    gamma_l = g_e + c_l - 4

and the gain of layer l is G_l = g_m,l 2^(gamma_l - 15), so that
F_al = conj(w_la) G_l. The term -4 is the square root of the 2^8 of
section 4.4. A layer with a zero power has g_m,l = 0.

4.7 Weight exponent
-------------------

For every active layer l with m_l > 0 and g_m,l > 0, let
q_l = msb(m_l g_m,l) + gamma_l. The largest part of f in column l then lies
in [2^(q_l + e), 2^(q_l + e + 1)). With Q the largest q_l, the PRB's weight
exponent is ::

    e = min(max(14 - Q, 0), 15)

and e = 0 when no layer has both m_l > 0 and g_m,l > 0. The largest weight
of the PRB is then at least 16384 unless the exponent is clamped.

4.8 Weight rows
---------------

For antenna a and active layer l, with s_l = -(gamma_l + e) clamped to
[-16, 47] (a clamp that changes no result), the weight parts are ::

    Re f_al = sat16(rnd( Re(w_la) g_m,l, s_l))
    Im f_al = sat16(rnd(-Im(w_la) g_m,l, s_l))

and the row of antenna a carries f_al in lane l, zero in lanes l >= L_j, and
the exponent e. zm_prec reads the weight as F_al = f_al 2^-(15 + e).

4.9 Accuracy
------------

The arithmetic above has no derived error bound. The unit testbench compares
the delivered F with the double-precision F formed from the same H, the
delivered X (as X_lk = x_lk 2^(e_l + e_k - 15)) and P, and requires the
Frobenius norm of the difference, relative to the norm of F (which is 1), to
stay within 2^-10. The figures measured are in section 9.3.

5. Scope of the norm
====================

The norm is taken per PRB. Each PRB of a job then sends every RE with the
same total power, sum_l P_l times the mean symbol power, whatever its
channel, which is what the per-layer powers of the descriptor express, and
the weights of a PRB can leave as soon as that PRB is done. A norm over the
whole job would make the power of each PRB depend on the channels of the
others, and it would need the W of every PRB of the job (up to 273) to be
held until the last one is known. The per-layer powers P_l set the ratios
between the layers only, because the norm removes any common factor of P.

6. Flow control
===============

6.1 Reservations
----------------

A PRB is started by its channel read. The read and its Gram request are
issued together, and only when all of the following hold:

* a PRB slot is free. There are eight, each with its region of the H and X
  stores, taken in turn and freed once the W array has read the slot's last
  H row,
* one of the two Gram banks is free, counting the PRBs whose Gram request was
  issued and whose last inverter request row has not yet been accepted,
* the job of the PRB is in the job table, and for the first PRB of a slot's
  first job the rule of section 6.2 allows it.

The PRBs are issued job by job in table order. A table entry stays valid
until its job's done record has left, so short jobs can bring the issue round
the table to an entry whose job is already issued. The issue then waits at
that entry until the job is released and the entry holds a new job record.

A Gram bank is freed when zm_inv has accepted the last request row of its
PRB. Every downlink beat on ``gram_in`` therefore finds a bank and every
downlink result on ``inv_in`` finds its PRB slot, and neither port ever
waits. Both requests of a PRB must be accepted before the next PRB is
issued. The request to zm_inv is sent one row per cycle while
``inv_req.ready`` is high.

6.2 Slots and buffers
---------------------

zm_prec takes the first job record of a slot only into a FREE buffer. The
first PRB of a slot is therefore not started until ``free_buffers`` is
non-zero, and no earlier slot of zm_dlw is waiting for its first job record
to be taken. Later jobs of the slot start without this condition. If
zm_prec does not take a beat, the output queue fills, the output stage and
the W array stop, and the reservations of section 6.1 stop new reads, so
the back-pressure reaches the channel reads and never zm_gram or zm_inv.

6.3 Rate
--------

The W array takes one antenna row every L/4 cycles and forms 4 L complex
products per cycle (64 in the large build and 32 in the small one), so it
needs NUM_ANT L / 4 cycles per PRB: 256 in the large build and 64 in the small
one. The operand register of the next PRB is loaded in L cycles while the
array works on the current one, and the next PRB starts in the cycle after
the last row group of the current one.

The output stage has three steps, each of which holds one PRB. The norm pass
reads the PRB's W half in NUM_ANT cycles and frees it when the norm steps
take the column energies, which leave its pipeline six cycles after the last
read. The norm steps take about 26 + log2 L cycles, of which 13 wait for the
zm_rsqrt and its latency of 14 cycles. The row pass reads the scaled W half in NUM_ANT
cycles and frees it with its last read. It takes the gains of the next PRB
only once the last row of the current one has left its five-stage pipeline,
and a job record adds one cycle before the first PRB of a job. Each step
holds a PRB for less than the NUM_ANT L / 4 cycles of the W array in both
builds, so the W array sets the rate (section 9.3).

6.4 Reset
---------

Reset returns every control register to idle, empties the job table, the
output queue and every reservation, and frees every PRB slot, Gram bank,
W store half and scaled W store half. The stores keep their contents but are written again before
use. No port accepts or offers a transfer while ``rst_n`` is low, and
``job_in`` accepts in the first cycle after reset. The unit is reset together
with zm_gram, zm_inv and zm_dma_regs, whose work for zm_dlw is then dropped
as well. A downlink beat on ``gram_in`` or ``inv_in`` that arrives with no
reservation, and a row on ``chan_data`` with no read outstanding, is taken and
dropped.

6.5 Abort
---------

A job record that comes with ``aborted`` set is a job that zm_sched_dl has
aborted before it offered the record. No channel read, Gram request or
inverter request is issued for it. The issue waits at its table entry until
it is the oldest job of the table, which is when every earlier job has sent
its done record, and the first PRB rule of section 6.2 allows it. Its job
record is then pushed into the empty output queue as the job's only beat,
with ``aborted`` set and ``last`` equal to ``last_in_slot``. zm_prec fails
the job's slot, and closes it when the flag is set. The done record follows
with ``error`` clear and zero counts.

``abort_valid`` is registered and compared with the tags of the jobs in the
job table. A job that is hit before its job record has been offered on
``weight_out`` sends the record with ``aborted`` set. Its weights are
computed and sent as usual, and zm_prec completes it as ``ABORTED``. A hit
on a job whose record has already been offered has no effect in zm_dlw,
because zm_prec compares the tag itself.

6.6 Flush
---------

``flush`` is high from the first cycle of a flush to its end. While it is
high, no PRB is started, and the reads, Gram requests and inverter requests
of the PRBs already started are completed as follows.

* A row that a started PRB still owes to zm_gram is sent as a zero row, and
  written as zero into the H store, in every cycle in which no row of that
  read is at ``chan_data``. A read that zm_dma_regs holds back until the end
  of the flush therefore never stops zm_gram. Each zero row sent adds one to
  a count of late rows, and the next rows that arrive on ``chan_data``, during
  or after the flush, are taken and dropped until the count is zero.
* The PRBs in flight pass through zm_gram, zm_inv, the W array and the
  output stage as usual, and their job records and weight rows are dropped at
  the output queue instead of being offered on ``weight_out``. A beat that was
  offered before the flush stays offered until it is taken.
* Once no PRB is in flight, the output queue is empty and no beat or done
  record is offered, every job left in the table gets its done record, oldest
  first, with the ``error`` flag and the counts that the job has reached.

A flush also ends the slot that zm_dlw was loading, because zm_prec closes
its load, so the first job taken after the flush is the first job of a slot
and waits for a free buffer (section 6.2). The channel read of a PRB that was
offered before the flush stays offered, and no PRB is started until it has
been taken. The late rows of that read
then come before the rows of any later read. The unit holds no job when its
last done record has been taken, and the flush takes at most the time of the
PRBs in flight, eight at most, through zm_gram, zm_inv and the unit.

7. Special cases
================

Two users with identical channels and alpha = 0 give a singular A. zm_inv
clamps the pivot and counts it, its result has large entries in the two
layers, and the norm of section 4.5 scales the weights of every layer by the
same factor, so the other layers keep their share of the power. The singular
count reaches the done record and nothing in the unit waits for a condition
that a singular matrix could prevent. An all-zero channel gives W = 0, N = 0,
zero weights and e = 0. A layer with zero power gets zero weights, and the
norm is formed from the others.

8. Checkers
===========

``zm_dlw_checker`` is bound to every ``zm_dlw``. The stream rules of the
ports are checked by ``zm_stream_checker`` on the interfaces. The properties
are listed below.

========================  ==============================================================
Property                  Rule
========================  ==============================================================
``a_ready_in_reset``      No sink is ready during reset
``a_valid_in_reset``      No source is valid during reset
``a_gram_always_ready``   ``gram_in`` and ``inv_in`` are ready outside reset
``a_gram_bank``           A downlink Gram beat is never written into a bank in use
``a_slot_count``          At most eight PRB slots are taken
``a_x_reserved``          A downlink result row is written only into a taken PRB slot
``a_record_first``        A weight row is sent only after its job's record
``a_skip_alone``          The record of a job that came aborted enters an empty output
                          queue while no PRB is in the output stage
``a_skip_no_prb``         No PRB is started for a job that came aborted
``a_queue_room``          The output queue has room for every row read for it
``a_gain_free``           The norm pass hands a PRB to the norm steps only when they
                          are free
``a_scaled_halves``       The norm pass never writes the scaled W half that the row
                          pass reads
========================  ==============================================================

9. Verification
===============

9.1 Testbench
-------------

The unit testbench (``dv/tb/dlw``) places zm_dlw with zm_gram and zm_inv in
the loop, with ``gram_out`` and ``result`` offered to zm_dlw alone. A channel
memory answers ``chan_req`` with random latency and gaps, and a weight sink
stands in for zm_prec with random back-pressure and a ``free_buffers``
counter, which a flush returns to two. The generator ``dlw_gen.py`` draws the channels and job records, and
the checker ``dlw_check.py`` reads the dumps. The dump formats are given
below, with payloads as packed structs in hexadecimal, most significant digit
first.

===============  ===========================================================
File             Line format
===============  ===========================================================
``jobs.hex``     One ``dlw_job_t`` per line, as offered on ``job_in``
``rows.hex``     The table rows, PRB by PRB of each job in job order, one
                 per line as the ``error`` bit followed by the 512-bit row
``inv.txt``      ``X cycle beat``, every ``inv_resp_t`` that zm_dlw took
``weights.txt``  ``W cycle last beat``, every ``weight_beat_t`` on
                 ``weight_out``
``done.txt``     ``D cycle record``, every ``dlw_done_t``
``events.txt``   ``R cycle`` when reset is asserted, ``P prbs cycles``
                 between the first and the last weight row
``jobs.txt``     ``J cycle tag slot_open`` for every job taken on ``job_in``,
                 ``C cycle tag`` for every channel read taken
===============  ===========================================================

The checker requires every job record and every row of every job exactly
once, in the order of section 2.6, with ``last`` on the final row of each
slot, the done records in job order with the counts of the dumped inverter
results, the largest weight of each PRB in [16384, 32767] unless its
exponent is 0 or 15, and the accuracy of section 4.9. For a job that came
aborted it requires the job record alone, with ``aborted`` set, no channel
read of its tag and a done record with zero counts. Outside a reset it
requires ``slot_open`` to be the inverse of ``last_in_slot`` of the job
taken before. It also compares every
weight beat and done record bit for bit with the bit-true model
``dv/model/zm_model/dlw.py``, which is written from sections 2 and 4 and is
given the same rows and the dumped inverter results. The testbench has a
cycle watchdog, runs with random initial state, and carries the stream
checkers of every interface and the bound checkers of the three units. It
also fails when ``gram_out`` or ``result`` is ever held by zm_dlw. A reset in
mid-traffic resets all three units and restarts the job records at the
first job of a later slot, and only the outputs after it are checked.

9.2 Tests
---------

The tests are listed in ``dv/tb/dlw/tests.list`` and run with
``python3 dv/scripts/run_tests.py -k dlw_``. The generator draws Rayleigh
channels with parts of about 2^12 (``chan_exp`` -12) and puts random values in
the lanes at or above the layer count, which the unit must ignore. Unless a
test says otherwise, alpha is 0.01 times the layer count, the layer powers are
drawn from 0.25 to 2.0, and the inputs have 10% to 20% gaps and the outputs
30% back-pressure.

=========================  =====  ==============================================================
Test                       Build  Contents
=========================  =====  ==============================================================
dlw_random_small           32/8   Three slots of one or two jobs with 1 to L layers, 1 to 3
dlw_random_large           64/16  PRBs, exact and Neumann modes with 1 to 4 factors, a row
                                  with ``error``, an abort of the first job before its record
dlw_exact_large            64/16  Jobs of 16, 8 and 1 layers in exact mode
dlw_neumann_small          32/8   Neumann mode with 1 to 4 factors at L/4 layers, then L layers
dlw_neumann_large          64/16  with 3 factors
dlw_twins_small            32/8   Two users with identical channels and alpha = 0, exact mode,
dlw_twins_large            64/16  then Neumann mode with 2 factors, ``pivot_min`` 16'h0040
dlw_powers_small           32/8   Powers of 0.25 and 3.75 in turn, a layer of zero power,
dlw_powers_large           64/16  powers of 3.99, two layers with alpha = 0
dlw_backpressure_small     32/8   As dlw_random with 40% gaps and 70% back-pressure on
dlw_backpressure_large     64/16  ``weight_out`` and ``done_out``
dlw_reset_small            32/8   Reset of all three units in mid-traffic, then the jobs of the
dlw_reset_large            64/16  last two slots, offered from the first cycle after the reset
dlw_many_jobs_small        32/8   Six jobs of one PRB, then jobs of 2 and 1 PRBs in a second
dlw_many_jobs_large        64/16  slot, no input gaps and 60% back-pressure on ``weight_out``,
                                  so that the issue reaches table entries still in use
dlw_rate_small             32/8   One job of 40 PRBs with L layers, no gaps or back-pressure,
dlw_rate_large             64/16  the cycles per PRB against the rate of the W array
dlw_fail_small             32/8   A channel row with ``error`` in the second of three PRBs of a
                                  job: ``aborted`` on the job's last row only, done record with
                                  ``error``
dlw_aborted_small          32/8   A job that came aborted as the last of a slot of two jobs, and
dlw_aborted_large          64/16  one as the first job of the next slot: each sends only its job
                                  record, reads no channel row, and the job behind it runs as
                                  usual
dlw_flush_small            32/8   Flush in the middle of a job of 24 PRBs while the channel
                                  memory holds back its answers: no PRB started during the
                                  flush, the zero rows, the late rows dropped, one done record
                                  per job, then a job after the flush checked as usual
dlw_flush_open_small       32/8   As dlw_flush_small with the flushed job lacking
dlw_flush_open_large       64/16  ``last_in_slot``, and ``free_buffers`` zero for 400 cycles after
                                  the flush: the next job reads no channel row before a buffer
                                  is free
=========================  =====  ==============================================================

9.3 Measured figures
--------------------

The figures below were measured by the tests named, run with
``python3 dv/scripts/run_tests.py -k dlw_``, which prints them in each
test's check log. Every test passed.

==========================================  =====  ======  ====================================
Figure                                      Build  Target  Measured
==========================================  =====  ======  ====================================
Cycles per PRB, 40 PRBs of 16 layers        64/16  256     251.18 (``-k dlw_rate_large``)
Cycles per PRB, 40 PRBs of 8 layers         32/8   64      63.17 (``-k dlw_rate_small``)
Largest relative Frobenius error of F       both   2^-10   1.9e-4 (``-k dlw_twins_small``),
                                                           1.3e-4 (``-k dlw_twins_large``),
                                                           1.1e-4 (``-k dlw_many_jobs_large``),
                                                           at most 7.9e-5 in the other tests
Weight beats and done records that differ   both   0       0 in every test
from the bit-true model
==========================================  =====  ======  ====================================

The cycles per PRB are counted from the first to the last weight row of the
job, so they include no start-up latency. In both builds the W array sets the
rate. It starts a PRB every NUM_ANT L / 4 cycles, and the 40 PRBs take 39
such periods and the rows of the last PRB, which gives 251.18 and 63.17
cycles per PRB. The output stage and the reservations keep up with it.

In the tests with identical users, zm_inv clamped one pivot and flagged the
residual in every PRB, so the done records carried a singular count and a
residual count of one per PRB, and every test ended without a watchdog.

9.4 Coverage limits
-------------------

The tests drive zm_dlw with zm_gram and zm_inv but without zm_dma_regs,
zm_sched_dl and zm_prec, whose places are taken by the testbench. No uplink
traffic shares zm_gram or zm_inv in these tests, so the arbitration against
the uplink is covered here only by the zm_gram and zm_inv tests. The
connection in zm_top, the routing of the shared results by client and the
``free_buffers`` of the real zm_prec are exercised by the top-level downlink
cases (Verification Plan, section 4.8), which compare the antenna samples and
the completion records but not the ports of zm_dlw. An abort is tested only before the job's record is offered, and a
``tag.error`` of a Gram beat only through a channel row with ``error``. The
bit-true model and the RTL are both written from this specification, so a
misreading shared by both would not be found, and the double-precision check
of section 4.9 bounds only the size of such a difference.
