==========================================
zm_inv matrix inverter
==========================================

1. Design
=========

zm_inv inverts the Hermitian matrix of one granule, M = S G S + beta I on the
uplink or A = G + alpha I on the downlink, and checks the result with the
residual R = I - M X. Three clients (feedback context, first-pass context,
downlink) share it through zm_inv_arb. A request is one Gram matrix G with its
layer scales s_p and its diagonal load beta. The result is X = M^-1 with one
exponent per layer, the diagonal X_pp as ufloat_t, the number of clamped
pivots, the ill-conditioned flag and the largest residual entry.

The datapath is one fixed-latency pipeline that carries one matrix row per
cycle. Every unit works on whole rows, and every matrix in flight is
independent of the others, so the pivot reciprocals and the multiplier
latency are hidden by the granules that follow. The stages are:

1. Forming. Each row of M is scaled into a per-layer equilibrated form M'
   and converted to the 32-bit slot format (section 4).
2. LDL^H array. NUM_LAYER pivot stages, each with its own zm_recip, perform
   the elimination and, in the same slots, the forward substitution
   W = L^-1 (section 5).
3. Row scaling. One zm_rsqrt per row forms Y = D^-1/2 W (section 6).
4. Inverse product. The back substitution is evaluated in product form,
   X' = Y^H Y, on a 16x16 product engine (section 7).
5. Output format. X' is turned into x_pq and e_p (section 8).
6. Residual. A second product engine of the same design computes
   M' X' from the delivered X, and the largest entry of I - M' X' is
   compared with the programmed bound (section 9).

The product engine computes C = A diag(2^-t_k) B for two 16x16 complex
operands held in registers, one row of C per cycle. Each engine holds two
sets of operand registers, one for the exact path and one for the Neumann
unit, so that either set loads while the engine runs on the other.

A request in Neumann mode runs through all of these stages and, in
parallel, through the Neumann unit, which evaluates the truncated series with
all t_k equal on the same two product engines, in the slots that the exact
path leaves free (section 10). Both results of such a request pass the output
format and the residual, and the Neumann result is delivered unless its
residual is above the bound.

The storage of the large build is listed below. The two row queues are
zm_fifo instances, which place them in RAM macros. The other stores are
read in full every cycle or shift every cycle, so they are flops. The queue
of M' rows holds the Q2.14 upper triangle and one bit per lane that marks a
rounding tie of the lower triangle (section 9).

===============================  =============  ================================
Store                            Size (bits)    Kind
===============================  =============  ================================
M' rows kept for the residual    135,168        zm_fifo, 256 x 528, RAM
Uplink result rows               140,544        zm_fifo, 256 x 549, RAM
Downlink result rows             70,272         zm_fifo, 128 x 549, RAM
Tag and layer shifts             2,384          zm_fifo, 16 x 149, flops
LDL^H row pipeline, per stage    about 22,000   Flops, 21 rows of 16 slots
Pivot banks, per stage           3,132          Flops, two matrices
Product engine operands          32,768         Flops, per engine, two sets
Neumann results waiting          65,536         zm_fifo, 128 x 512, RAM
Neumann matrix stores            32,768         Four zm_ram_1r1w, 16 x 512, RAM
Neumann row scales               2,632          zm_fifo, 8 x 329, flops
Engine slot forecast             886            Flops, two shift registers
===============================  =============  ================================

Parameters are given in the table below.

==================  =======  ==================================================
Parameter           Default  Meaning
==================  =======  ==================================================
NUM_LAYER           16       Array size, 16 (large build) or 8 (small build)
CREDITS             16       Uplink results admitted and not yet delivered
DL_CREDITS          8        Downlink results admitted and not yet delivered
==================  =======  ==================================================

2. Interfaces
=============

2.1 Ports
---------

The ports of zm_inv are listed below. All are synchronous to ``clk``.

===================  =========  ================================================
Port                 Direction  Description
===================  =========  ================================================
clk                  in         Clock
rst_n                in         Synchronous reset, active low
dl_share             in [3:0]   Downlink share N of the arbiter
feedback_burst       in         Suspends the downlink guarantee while high
pivot_min            in [15:0]  Smallest pivot, LSB 2^-16 in the M' scale
resid_bound          in         ufloat_t bound of the residual, normalized
feedback_req         sink       Requests of the feedback context (priority 0)
firstpass_req        sink       Requests of the first-pass context (priority 1)
downlink_req         sink       Requests of the downlink (guaranteed requester)
ul_result            source     Results of the feedback and first-pass contexts
dl_result            source     Results of the downlink
===================  =========  ================================================

The request and result streams are ``zm_stream_if`` with the payloads
``inv_req_t`` and ``inv_resp_t`` of ``zm_inv_pkg``.

2.2 Request
-----------

A request is exactly NUM_LAYER beats. Beat p carries row p of the upper
triangle of G, entry (p, q) in lane q of ``gram_row`` for q >= p. Lanes
q < p, lanes q >= NUM_LAYER, and entries of layers at or above
``num_layers`` must be zero, and the imaginary part of the diagonal is
ignored. ``last`` is set on beat NUM_LAYER - 1. The other fields are read
from beat 0 and must be repeated unchanged on every beat.

The request fields are given in the following table.

===============  ======  ========================================================
Field            Bits    Meaning
===============  ======  ========================================================
tag              21      client (2), job tag (8), granule index (10), slot buffer (1)
inv_mode         1       0 exact inverse, 1 Neumann series
neumann_factors  3       Number of factors P, 1 to 4. 0 is taken as 1, larger
                         values as 4. Ignored in exact mode
num_layers       5       1 to NUM_LAYER. 0 is taken as 1, larger values as NUM_LAYER
gram_exp         8       Signed shared exponent e_G, G_pq = g_pq 2^(e_G - 15)
diag_load        24      ufloat_t beta. 1.0 on the uplink, alpha on the downlink
layer_scale      16x16   s_p, unsigned Q1.15 (16'h8000 is 1.0). Values above
                         16'h8000 are taken as 16'h8000. All 16'h8000 on the
                         downlink and in pass 1
gram_row         16x32   cplx16_t g_pq, lane q
===============  ======  ========================================================

The clients form two directions. The feedback and first-pass contexts are
the uplink, whose results leave on ``ul_result``, and the downlink leaves on
``dl_result``. Each direction has its own output queue, 16 results (CREDITS)
for the uplink and 8 (DL_CREDITS) for the downlink, and a count of the
results it has in flight. An exact request counts as one result and a
Neumann request as two, because both of its results take room in the queue
of its direction. A result is in flight from the acceptance of its request
until its last beat is delivered or dropped.

A request can start when its direction has room for all of its results and,
for a request in Neumann mode, the Neumann unit is free. The Neumann unit
becomes busy when a Neumann request is accepted and free when its result has
been written to the queue of waiting Neumann results (section 10.7). Only
requests that can start are offered to the arbiter, zm_inv_arb, which grants
the feedback context first, then the first-pass context, then the downlink.
It counts the grants to the uplink while the downlink request is valid,
whether offered or not, and outside ``feedback_burst``. Once N - 1 grants
have passed, with N = ``dl_share`` (0 acts as 1), the downlink is granted at
the first grant at which it is offered. A request that cannot start therefore
never holds the grant, and a downlink request that waits for its queue or for
the Neumann unit is granted first once it can start again.

A granted request is accepted when no request is being received and the idle
cycles that follow the last beat of the previous request have passed, and
zm_inv takes all beats of that request before it grants again. An exact
request is followed by NUM_LAYER idle cycles and a Neumann request by
3 NUM_LAYER. ``advance`` of the arbiter is the acceptance of beat 0. No
``ready`` is asserted while ``rst_n`` is low, and a request offered in the
first cycle after reset is accepted in that cycle.

The result queues are checked by ``zm_inv_outq_checker``, which asserts that
no row or flags entry is pushed into a full queue, that a row leaves only
with its flags, and that a held result stays. The bound checker of zm_inv
asserts that each direction's count stays within its credits, and
``zm_inv_arb_checker`` that only offered requests are granted and that the
share holds among them.

The internal queues of tags, layer shifts, M' rows and Neumann row scales keep
the depth of 16 matrices. They empty at the output format, a fixed number of
cycles after the request, and one request takes at least 2 NUM_LAYER cycles,
so their depth does not depend on the output queues. The assertions
``a_meta_push`` and ``a_kept_push`` of the bound checker check that they never
overflow.

2.3 Result
----------

A result is exactly NUM_LAYER beats, one per row, in the order
p = NUM_LAYER - 1 down to 0, with ``last`` on row 0. Each output carries the
results of its direction in the order in which their requests were accepted,
and neither output waits for the other. The fields are given in the
following table.

===============  ======  ======================================================
Field            Bits    Meaning
===============  ======  ======================================================
tag              21      Tag of the request
row              4       p
row_exp          8       Signed e_p
diag             24      ufloat_t X_pp
singular_count   5       Pivots clamped to pivot_min (same on every beat)
ill_conditioned  1       Residual above resid_bound (same on every beat)
fallback         1       Neumann result replaced by the exact inverse (same
                         on every beat). Always 0 in exact mode
residual         24      ufloat_t largest residual entry (same on every beat),
                         of section 10.5 for a Neumann result
x_row            16x32   cplx16_t x_pq in lane q for q >= p, zero elsewhere
===============  ======  ======================================================

The value of an entry is X_pq = x_pq 2^(e_p + e_q - 15), and X_qp is its
conjugate. The exponents are computed in 8 bits without saturation, so
gram_exp and the exponent of diag_load must keep every e_p and every
2 e_p - 2 inside [-128, 127]. The tests cover gram_exp from 6 to 17
only. For an active layer x_pp lies in [2^13, 2^15), so x_pp is in
[0.25, 1). Rows, columns, e_p and X_pp of layers at or above num_layers are
zero. Because every beat p needs only e_q for q >= p, a consumer can
interpret each beat when it arrives.

3. Conventions
==============

The helpers below are used by every later section. All values are
two's-complement integers.

* bits(v) is the width of the shortest two's-complement field that holds v
  (bits(0) = bits(-1) = 1). For a complex value it is the larger of the
  widths of the two parts.
* msb(v) is the index of the highest set bit of a positive v.
* scale(v, ls, W) is v 2^ls rounded half up and saturated to W bits:
  floor(v 2^ls + 1/2) clamped to [-2^(W-1), 2^(W-1) - 1]. The variant
  scale16 saturates to the symmetric range [-32767, 32767] so that a later
  conjugate never wraps. ls is clamped to [-40, 31] before use, which does
  not change any result.
* A complex scale applies the same rule to both parts.
* conj(v) negates the imaginary part. Every 16-bit operand that is
  conjugated is already in [-32767, 32767].
* ufl(v, F) converts a positive integer v with F fraction bits to
  ufloat_t. With b = msb(v), m = scale(v, 15 - b, 32). If m = 2^16 the
  result is mantissa 16'h8000 and exponent b + 1 - F, otherwise mantissa m
  and exponent b - F. Zero gives mantissa 0 and exponent 0.
* recip(u) and rsqrt(u) are zm_recip and zm_rsqrt, bit-exact as given in
  the common blocks specification.

4. Forming
==========

Every active layer q (q < num_layers) gets the parameters below, computed
once per matrix from beat 0. Inactive layers have s_q = 0.

* s_q = min(layer_scale_q, 16'h8000).
* If s_q > 0: k_q = 15 - msb(s_q), m_q = s_q 2^k_q (in [2^15, 2^16)),
  c_q = 0 if m_q = 2^15, 1 if m_q < 46341, 2 otherwise, and
  t_q = e_G - 2 k_q + c_q. This bounds s_q^2 G_qq below 2^t_q.
  If s_q = 0: k_q = 0 and m_q = 0, and t_q does not exist.
* If beta has mantissa b_m > 0: t_beta = msb(b_m) + b_e - 14, the bound of
  beta. Otherwise t_beta does not exist.
* The layer shift is f_q = floor((T + 1) / 2) with T the larger of the
  existing t_q and t_beta, or f_q = 0 if neither exists.

The equilibrated matrix is M' = E M E with E = diag(2^-f_q), so M'_qq < 2.
Its entries are held in the slot format, 32-bit two's-complement real and
imaginary parts with 16 fraction bits (Q16.16). For row p and q >= p, both
active:

1. n_pq = floor((m_p m_q + 2^15) / 2^16), an unsigned 16-bit value formed
   from the two scales alone.
2. v = g_pq n_pq (exact), with the diagonal imaginary part taken as zero.
   g_pq is not rounded before this product.
3. M'_pq = scale(v, a, 32) with a = e_G - 13 - (k_p + f_p) - (k_q + f_q),
   where a is clamped to [-60, 40].
4. On the diagonal, M'_pp = sat32(M'_pp + L_p) with
   L_p = scale(b_m, b_e + 1 - 2 f_p, 32) (the shift clamped to [-60, 40]).

Lanes q < p are zero. A row p at or above num_layers is replaced by 2^15
(0.5) on the diagonal and zero elsewhere. An active row meets an inactive
column only through s_q = 0, which gives zero.

5. LDL^H and forward substitution
=================================

Row i travels through stages k = 0 to NUM_LAYER - 1 in slots r_i[0..N-1].
On entry r_i holds M'_ij in lanes j >= i and zero elsewhere. Stage k
leaves rows i < k unchanged and works as follows.

Pivot row (i = k). d_k = Re r_k[k]. If d_k < P, with P = pivot_min or 1
when pivot_min is zero, d_k is set to P and the pivot is counted as
singular. Lane k of the row leaving the stage holds d_k with a zero
imaginary part. With z = max(0, max over j != k of bits(r_k[j]) - 16) the
pivot mantissas are p_j = scale16(r_k[j], -z) for j != k, and p_k = 2^14
stands for 1.0. The reciprocal is rho = recip(ufl(d_k, 16)) with mantissa
rho_m and exponent rho_e.

Rows i > k, in order:

1. A = r_k[i] (the coupling a_ki from the pivot row), z_a = bits(A) - 16,
   and a = scale16(A, -z_a).
2. The multiplier is mu = conj(a) / d_k:
   Re mu_m = scale16(Re a * rho_m, -16) and
   Im mu_m = scale16(-(Im a * rho_m), -16), with the exponent
   e_mu = z_a + rho_e.
3. For every lane j with j <= k or j >= i, the complex product
   P_j = mu_m p_j (exact) gives
   r_i[j] = sat32(r_i[j] - scale(P_j, s_j, 32)) for each part, with
   s_j = e_mu + z - 15 for j != k and s_k = e_mu - 13. Lanes k < j < i are
   left unchanged (they stay zero).

Lane k of row i starts at zero, so step 3 leaves -mu there, the entry
w_ik of W = L^-1. After the last stage, row k holds w_kj in lanes j < k and
d_k in lane k. Lanes j > k are not used any further. The clamp count of a
matrix is the number of stages that clamped its pivot.

6. Row scaling
==============

For each row k leaving the array, the vector u_j = w_kj (j < k), u_k = 2^16
and u_j = 0 (j > k) gets z_y = max(0, max_j bits(u_j) - 16) and the
mantissas w_j = scale16(u_j, -z_y). With sigma = rsqrt(ufl(d_k, 16)),
mantissa sigma_m and exponent sigma_e,

  y_kj = scale16(w_j sigma_m, -16) for each part, and the row exponent is
  g_k = z_y + sigma_e,

so that Y_kj = y_kj 2^(g_k - 15) approximates (D^-1/2 W)_kj.

7. Inverse product
==================

The engine computes C_pq = sum over k of round(A_pk B_kq 2^-t_k) with
A_pk = conj(y_kp), B_kq = y_kq and t_k = 4 + 2 max(0, g_max - g_k), where
g_max is the largest g_k of the active rows, t_k = 4 for inactive rows, and
t_k is capped at 63. Each term is the exact complex product, scaled by
scale(., -t_k, 32) per part. The terms are summed in a binary tree over k
(pairs (0, 1), (2, 3) and so on at the first level), and every addition is
saturated to 32 bits. Then X'_pq = C_pq 2^(2 g_max - 26) approximates
(M'^-1)_pq. Rows are produced from p = NUM_LAYER - 1 down to 0.

8. Output format
================

For row p, with C_pp the real part of the diagonal of C:

* v_p = floor((msb(C_pp) - 24) / 2) if C_pp > 0, and v_p = 0 otherwise.
* x_pq = scale16(C_pq, -(11 + v_p + v_q)) for q >= p, using v_q of the rows
  already produced. The imaginary part of x_pp is zero, and x_pp is zero
  when C_pp <= 0.
* e_p = v_p - f_p + g_max (8-bit).
* X_pp as ufloat_t: mantissa 2 x_pp and exponent 2 e_p - 1 if bit 14 of
  x_pp is set, mantissa 4 x_pp and exponent 2 e_p - 2 otherwise, and zero
  when x_pp is zero.

Layers at or above num_layers are set to zero as in section 2.3.

9. Residual and flags
=====================

The residual is formed on the equilibrated matrices, R' = I - M' X', where
X'_pq = x_pq 2^(a_p + a_q - 15) with a_p = e_p + f_p = v_p + g_max is the
delivered X in the scale of M'. Because M' and X' are Hermitian, the
largest entry of R' equals that of I - X' M'.

1. The engine operands are A_pk = scale16(M'_pk, -2) (Q2.14) for every p
   and k, and B_kq = x_kq (filled Hermitian from the delivered rows). Below
   the diagonal M'_pk = conj(M'_kp) is rounded as it stands, so at a rounding
   tie of the imaginary part A_pk is not the conjugate of A_kp (for example
   Im M'_kp = -574 gives Im A_kp = -143 and Im A_pk = 144). The shifts are
   t_k = 4 + v_max - v_k for active k, where v_max is the largest v of the
   active layers, and t_k = 4 otherwise. The sum is formed as in section 7.
   Rows are produced from p = 0 up.
2. For lane q, R_pq = sat32(delta_pq 2^24 - scale(C_pq, v_max + v_q + 2 g_max - 1, 32))
   for each part (Q8.24, the identity only on the real part of the
   diagonal).
3. The residual is the largest max(abs(Re R_pq), abs(Im R_pq)) over active p and
   q, converted with ufl(., 24). abs(-2^31) is 2^31.
4. ill_conditioned is set when the residual is larger than resid_bound,
   compared as ufloat_t values (a zero bound flags every nonzero residual).

10. Neumann mode
================

10.1 Method
-----------

The Neumann unit approximates M'^-1 by the first 2^P terms, k = 0 to
2^P - 1, of the series sum over k of E^k D, with D = diag(1/M'_pp) and E = I - D M', in the
product form (I + E)(I + E^2)...(I + E^(2^(P-1))) D. It evaluates the series
in the symmetric form H T H, with H = diag(h_p), h_p close to
M'_pp^(-1/2), E_s = I - H M' H and T = (I + E_s)(I + E_s^2)...
(I + E_s^(2^(P-1))). Because H^2 = D and E^k D = H E_s^k H, this is the same
series, and every matrix of the evaluation is Hermitian. Each matrix is
therefore held as its upper triangle, row p in lanes q >= p, and is filled
into a product engine with its conjugate below the diagonal. The diagonal of
E_s is taken as zero, as that of E is.

A product of two held matrices A and B is formed on either product engine as
C_pq = sum over k of scale(A_pk B_kq, -4, 32), each part of the exact complex
product scaled on its own, with the sum formed in the tree of section 7.
Here A_pk is the held entry a_pk for k >= p and conj(a_kp) for k < p, and
B_kq is formed from the held b in the same way.

10.2 Diagonal scales
--------------------

The unit works on m_pq = scale16(M'_pq, -2), the Q2.14 upper triangle that
is also the residual operand of section 9. Rows at or above num_layers hold
2^13 on the diagonal and zero elsewhere (section 4). For every row p,

  h_p = rsqrt(ufl(max(Re m_pp, 1), 14)), with mantissa hm_p and exponent he_p,

so that h_p = hm_p 2^(he_p - 15) approximates (m_pp 2^-14)^(-1/2).

10.3 Matrix E and the first factor
----------------------------------

For row p and lane q > p, each part is formed in two rounded steps:

  u_pq = scale16(m_pq hm_q, he_q - 15)

  e_pq = scale16(-(u_pq hm_p), he_p - 15)

where the product u_pq hm_p is negated exactly before it is scaled. e_pp is
zero, and lanes q < p are zero. The held E, called S_0, is in Q1.14
(LSB 2^-14). The first factor T_0 = I + E holds e_pq for q > p and 2^14 on
the diagonal, also in Q1.14.

10.4 Products
-------------

For n = 1 to P - 1 the unit forms two products, in this order.

1. Square. C = S_(n-1) S_(n-1), and the held S_n is
   s_pq = scale16(C_pq, -10) for each part, in Q1.14.
2. Factor. C = T_(n-1) B, where the held B = I + S_n has b_pq = s_pq for
   q > p and b_pp = min(Re s_pp + 2^14, 32767). The held T_n is
   t_pq = scale16(C_pq, -c_n) for each part, with c_1 = 12 and c_n = 10 for
   n >= 2, so T_n is in Q3.12 (LSB 2^-12).

Every held result keeps lanes q >= p of row p. Lanes q < p are zero and the
imaginary part of the diagonal is set to zero. The result of the unit is
T = T_(P-1), in Q1.14 (F = 14) when P = 1 and in Q3.12 (F = 12) otherwise.
P = 1 uses no product, P = 4 uses six.

10.5 Result scaling and format
------------------------------

Let he_max be the largest he_p of the active layers and
d_q = max(0, he_max - he_q) for every q. For row p and lane q >= p, each
part is scaled in two rounded steps:

  w_pq = scale16(t_pq hm_q, -(16 + d_q))

  C_pq = scale(w_pq hm_p, -(d_p + F - 10), 32)

Lanes q < p are zero. The rows are passed to the output format of section 8
from p = NUM_LAYER - 1 down to 0, with g = he_max + 1 in place of g_max. The
result then has the format of the exact result, because
X'_pq = C_pq 2^(2 g - 26) approximates (H T H)_pq.

The residual of the Neumann result is formed as in section 9 from the same
M' operand, the delivered Neumann x_pq, their v_p and g, with two changes that
keep the error of a user with a small diagonal from being hidden.

1. In step 2 every lane of row p is scaled with the shift of that row,
   v_max + v_p + 2 g - 1, in place of v_q. Steps 2 and 3 then form the
   entries of K R' K^-1 with K = diag(2^a_p) and a_p = v_p + g, because the
   scaling leaves the identity unchanged. 2^a_p lies within a factor of 2 of
   sqrt(X'_pp), so entry (p, q) of R' is weighted by about
   sqrt(X'_pp / X'_qq), the form in which the residual bounds the entry error
   of section 11.
2. The largest entry of step 3 is raised to at least the rounding floor
   2^(2 a_max - 15), with a_max = v_max + g, before it is converted. In Q8.24
   the floor is 2^(2 a_max + 9), taken as 2^31 when 2 a_max + 9 is above 30
   and as zero when it is negative.

The floor stands for the rounding of M' to Q2.14 (at most 2^-15 per part).
The Neumann unit inverts the rounded matrix, and the residual is formed from
the same operand, so that rounding never shows in R'. Its effect on the entry
error is close to 2^-15 max X'_pp, which 2^(2 a_max - 15) exceeds by a factor
of 1 to 4. For four users whose powers fall evenly over 20 dB the floor is
about 2^-7, and over 30 dB about 2^-4.

An exact result, including the exact result of a Neumann request, keeps the
residual of section 9 with neither change.

10.6 Fallback and flags
-----------------------

A request in Neumann mode has two results, the exact one of sections 4 to 9
and the Neumann one. Both enter the output queue and the residual, the exact
one first. The Neumann residual alone decides which result is delivered, and
the other is dropped from the queue. The fields of the delivered result are
given in the following table.

========================  =================  ==================================
Neumann residual          Delivered rows     Flags
========================  =================  ==================================
At most resid_bound       Neumann result     residual of the Neumann result,
                                             ill_conditioned 0, fallback 0
Above resid_bound         Exact result       residual and ill_conditioned of the
                                             exact result, fallback 1
========================  =================  ==================================

In both cases singular_count is the clamp count of the LDL^H of the same
matrix (section 5). The comparison with resid_bound is that of section 9.

10.7 Schedule
-------------

The unit holds one matrix at a time. It writes the rows of m into its
matrix stores as they leave the forming stage and passes their diagonals
through zm_inv_ufloat and one zm_rsqrt. Once every h_p is known it forms the
rows of E from p = NUM_LAYER - 1 down to 0 into the stores.

The products run on the two engines of the exact path, the inverse product
of section 7 and the residual of section 9. The exact path has priority on
both. Each of its runs starts a fixed number of cycles after the last beat
of its request, as the following table gives, so zm_inv knows every exact
run of an engine several hundred cycles before it starts.

==============================  ==========================  =====  =====
Exact run                       Start after the last beat   Large  Small
==============================  ==========================  =====  =====
Inverse product                 L_X = 22 NUM_LAYER + 31     383    207
Residual of the exact result    L_X + NUM_LAYER + log2(     411    226
                                NUM_LAYER) + 8
Residual of the Neumann result  The above + 2 NUM_LAYER     443    242
==============================  ==========================  =====  =====

A Neumann product takes an engine in cycle t when no exact run starts on that
engine from t + 2 to t + 2 NUM_LAYER and the engine took no Neumann product
in the 2 NUM_LAYER cycles before. The product reads its operand rows from
the stores in cycles t + 1 to t + NUM_LAYER, writes them into the Neumann
operand set of the engine one cycle later, starts in cycle
t + NUM_LAYER + 1 and reads its last row in cycle t + 2 NUM_LAYER + 1. Its
operands therefore load while the engine runs the product before it, exact
or Neumann. An exact run may start in the cycle of the last row of a Neumann
run and the other way round, so with exact requests at the full rate each
engine takes one Neumann product every 2 NUM_LAYER cycles.

The products are issued in the order S_1, T_1, S_2, T_2 and so on, each to
the first engine that can take it, the inverse engine first. A product reads
row p of the matrix it depends on one cycle after that row is written, so it
is issued at least NUM_LAYER + log2(NUM_LAYER) + 8 cycles (28 in the large
build, 19 in the small build) after the last square before it, which both
the next square and the next factor depend on. A square and a factor thus
run on the two engines at the same time. Each of the two matrix stores has
one copy per engine, so that the loads of the two engines never share a read
port, and every write goes to both copies. The issue order keeps every read
of a row ahead of the write that replaces it.

The rows of T go to the queue of waiting Neumann results, and hm_p, d_p, F
and g to the queue of row scales, and the unit is then free.

The Neumann result is scaled as it leaves its queue and enters the output
format 2 NUM_LAYER cycles after the first exact row of the same request.
The admission rules of section 2.2 keep it 2 NUM_LAYER cycles ahead of the
exact rows of the next request, which is the spacing the residual engine
needs between two results. The result must be in its queue at that cycle.
The assertion a_series_on_time of zm_inv_checker checks this in every
test, but no bound on the product schedule under every traffic pattern has
been derived.

10.8 Cost
---------

The mode adds a Neumann operand set of 16,384 flops to each of the two
product engines and a multiplexer in front of their multipliers, 128
multipliers for E and the result scaling, one zm_rsqrt and one
zm_inv_ufloat, the stores listed in section 1, the two shift registers
that forecast the exact runs, and in the residual tail the row shift and the
rounding floor of each of its two matrix banks. The exact path computes the same values as
without the mode, so exact results are the same with or without Neumann
requests in the traffic. Exact requests keep the interval of section 12
unless a Neumann request waiting for the unit holds the grant.

11. Accuracy
============

The error measure of an entry is abs(X_pq - X_ref_pq) / sqrt(X_ref_pp X_ref_qq),
where X_ref is the inverse of M that scipy.linalg.inv computes in double
precision from the exact request values. The error of X_pp is its relative
error as ufloat_t. The recomputed residual is the largest entry of
I - M' X' formed in double precision from M' = E M E and the delivered X.
The bounds below assume pivot_min 16'h0004 (2^-14) and resid_bound 2^-3
unless the table says otherwise. A bound given for a range of condition
numbers applies to any matrix M in that range. These bounds were measured,
not derived, as described below the table.

The accuracy of the unit is given in the following table.

=========================================  ==============  ======================
Quantity                                   Bound           Condition
=========================================  ==============  ======================
Entry error and X_pp error                 2^-10           Condition number of M
                                                           up to 10
Entry error and X_pp error                 2^-7            Up to 100
Entry error and X_pp error                 2^-4            Up to 10^3
Entry error of the layers beside two       2^-9            Pass 1, 20 dB
users with identical channels
Reported against recomputed residual       2^-4 relative   Recomputed residual
                                           plus 2^-14 L    below 2^6
                                           max abs X'
Reported residual                          At least 2^6    Recomputed residual
                                                           from 2^6
Residual below resid_bound (2^-3)          Required        Condition number up
                                                           to 10^3
ill_conditioned set                        Required        Condition number from
                                                           3 10^4
Residual below resid_bound (2^-8)          Required        Condition number up
                                                           to 30, pivot_min
                                                           16'h0010
ill_conditioned set (resid_bound 2^-8)     Required        Condition number from
                                                           10^3, pivot_min
                                                           16'h0010
Singular count                             0               Condition number up
                                                           to 10^3
Singular count (pivot_min 16'h0010)        0               Condition number up
                                                           to 10^4
Singular count, ill_conditioned set        Exactly 1, set  Two identical users,
                                                           alpha = 0, pivot_min
                                                           16'h0040
=========================================  ==============  ======================

The bounds for a condition number were measured with the bit-true model
(``dv/model``) on matrices with random eigenvectors and eigenvalues spaced
evenly on a log scale, 16 matrices per condition number, by
``python3 dv/tb/inv/inv_sweep.py``. Every bound by condition number is at
least 1.8 times the worst value measured. The worst entry errors were
3.6 10^-4 at condition numbers 1.5 and 10, 4.2 10^-3 at 30 and 100 and
2.1 10^-2 at 300 and 10^3. The largest residual up to 10^3 was 0.027. The
smallest residual reported at 3 10^4 was 0.28, and at 10^4 the flag was set
for 6 of the 16 matrices. The error and the residual grow roughly as 2 to
4 10^-5 times the condition number, because every multiplier operand has
16 bits. Between 10^3 and 3 10^4 the flag depends on the matrix and follows
the reported residual.
At the register reset values, resid_bound 2^-8 and pivot_min 16'h0010
(2^-12), the same sweep
(``python3 dv/tb/inv/inv_sweep.py --resid-bound 0x0100 --pivot-min 0x0010``)
left the flag clear for every matrix up to a condition number of 30 (largest
residual 1.9 10^-3) and set it for 2 of the 16 matrices at 100 and for every
matrix from 300 (smallest residual 4.1 10^-3). The singular count stayed zero
up to 2 10^4 and was nonzero for 1 of the 16 matrices at 3 10^4 and for every
matrix from 10^5.

The entry error of a delivered Neumann result, measured as above against the
inverse of M, is at most 2 resid_bound for any number of factors. The bound
applies to the uplink and to the downlink requests alike. A Neumann result is
delivered only when its residual of section 10.5 is at most resid_bound, and
otherwise the exact result is delivered with fallback set (section 10.6).
Whether the truncated series converges does not enter the bound, because a
series that does not converge leaves a large residual. The bound was
measured, not derived, by the model test
``test_neumann_entry_error_over_power_spread`` of ``dv/model/tests/test_inv.py``
(``python3 -m pytest -q dv/model/tests/test_inv.py -k power_spread``). It
draws four users on 64 antennas at 20 dB, whose powers fall evenly in dB over
a spread of 0, 10, 20 and 30 dB, with P = 1 to 4, resid_bound 2^-3, 2^-5 and
2^-8 and four channels per setting. The worst delivered entry errors are given
below in units of resid_bound. A dash marks a setting in which every result
fell back.

==========  ===========  =====  =====  =====  =====
Bound       Spread       P = 1  P = 2  P = 3  P = 4
==========  ===========  =====  =====  =====  =====
2^-3        0 dB         0.66   0.07   0.00   0.00
2^-3        10 dB        0.66   0.08   0.01   0.01
2^-3        20 dB        0.68   0.10   0.05   0.05
2^-3        30 dB        1.07   0.65   0.61   0.61
2^-5        0 dB         \-     0.29   0.01   0.01
2^-5        10 dB        \-     0.30   0.03   0.03
2^-5        20 dB        \-     0.40   0.22   0.22
2^-5        30 dB        \-     \-     \-     \-
2^-8        0 dB         \-     0.65   0.10   0.10
2^-8        10 dB        \-     0.68   0.24   0.24
2^-8        20 dB        \-     \-     \-     \-
2^-8        30 dB        \-     \-     \-     \-
==========  ===========  =====  =====  =====  =====

The bound is 1.87 times the worst value of this sweep and 1.83 times the
worst value of the unit tests of section 14 (1.09 resid_bound). With
resid_bound 2^-8 every result with a spread of 20 dB or more falls back, and
with 2^-5 every result with 30 dB, because the rounding floor of section 10.5
is above the bound. Without the row scaling and the floor, two results of
this sweep with 30 dB and resid_bound 2^-5 were delivered with an error of
2.45 resid_bound, and ``test_small_diagonal_user_falls_back`` checks that the
results with 20 dB and resid_bound 2^-8 fall back.

The top-level case generator checks the bound on every delivered Neumann
result of its model run and fails the case otherwise. With resid_bound 2^-5
and four users over 20 dB, the uplink case of top_neumann_spread_small
delivered 14 Neumann results with a worst error of 0.77 resid_bound and fell
back in 7, and the downlink case of top_dl_neumann_spread_small delivered 7
with a worst error of 0.18 resid_bound and fell back in 2. Both tests pass bit
exact.

The residual is held in Q8.24 and saturates near 2^7. Pivots were clamped
in 10 of the 16 matrices at 10^5 and in every matrix at 10^6, and the
recomputed residual can then be far larger than the reported one. The
smallest residual reported for a recomputed residual from 2^6 was 88, and
the flag was set for every matrix from 2 10^4 on.

The pivot of the second of two identical users at 20 dB lies near 2^-14 of
its diagonal, which is the resolution of the slot format, so it may be
clamped and counted (a count of 0 or 1 is accepted there). The layers beside
such a pair keep their precision because each has its own exponent. Their
remaining error comes from the inverse product, which aligns every term to
the largest row exponent g_max and so keeps fewer bits of the rows with a
small g_k. The residual that the unit reports includes the rounding of M' to
Q2.14 for the residual product, at most 2^-15 per entry, which sets its
floor for well-conditioned matrices.

12. Throughput and latency
==========================

A matrix occupies the input for NUM_LAYER beats and the input then waits
NUM_LAYER cycles, so the initiation interval is 2 NUM_LAYER cycles (32 in the
large build) when requests and result space are always available. The
product engines set this limit, because each holds its operands for the
NUM_LAYER cycles of one product. CREDITS must cover the latency divided by
the initiation interval for this rate to hold.

The measured figures of the large build are given below. Both come from
``python3 dv/scripts/run_tests.py -k inv_rate`` (220 requests back to back,
no output backpressure), which prints them in its log.

==================================  ===========================================
Figure                              Value
==================================  ===========================================
Initiation interval                 32.00 cycles (average over 209 requests)
Latency, first beat in to first     466 cycles
result beat out
==================================  ===========================================

A Neumann request is followed by 3 NUM_LAYER idle cycles, and the next
Neumann request waits until the Neumann unit is free, while exact requests
are accepted as before. The interval from one Neumann request to the next is
therefore the larger of 4 NUM_LAYER and the time from its acceptance until
the unit is free, which the schedule of section 10.7 sets. The intervals
below were measured with full-layer requests back to back and no output
backpressure, averaged as for inv_rate, by the tests named in the table
(``python3 dv/scripts/run_tests.py -k 'inv_(small_)?(neumann|mixed)_rate'``).

=====================================  ==============  ==============  ==========================
Traffic                                Large build     Small build     Tests
=====================================  ==============  ==============  ==========================
Neumann requests, P = 1                68.00 cycles    52.00 cycles    inv_neumann_rate_p1,
                                                                       inv_small_neumann_rate_p1
Neumann requests, P = 2                140.00 cycles   98.00 cycles    inv_neumann_rate_p2,
                                                                       inv_small_neumann_rate_p2
Neumann requests, P = 3                176.34 cycles   118.00 cycles   inv_neumann_rate_p3,
                                                                       inv_small_neumann_rate_p3
Neumann requests, P = 4                204.00 cycles   148.90 cycles   inv_neumann_rate_p4,
                                                                       inv_small_neumann_rate_p4
Three exact requests and one Neumann   57.87 cycles    39.16 cycles    inv_mixed_rate,
request with P = 4, repeated                                           inv_small_mixed_rate
=====================================  ==============  ==============  ==========================

In the mixed traffic the exact requests between two Neumann requests pass
at their own interval, and the next Neumann request then waits for the unit,
so the four requests take the Neumann interval of P = 4 and not
2 NUM_LAYER per exact request. A Neumann request is offered only while the
Neumann unit is free, so exact requests of the other clients pass it while
it waits. Before this rule the mixed traffic took 56.94 and 37.39 cycles, and
the waiting Neumann request held back the requests of the other clients. The
exact requests that now pass it take engine slots that the Neumann products
would have used, which is the likely cause of the longer interval, but this
has not been traced.

The first result of a Neumann request leaves 514 cycles after its first beat
in the large build when the Neumann result is delivered (inv_neumann_rate_p1
to _p4), 3 NUM_LAYER cycles after the exact result would, because the
Neumann result enters the output format 2 NUM_LAYER cycles after the exact
one and the flags wait for its residual.

Each LDL^H stage takes 22 cycles, because the rows wait 12 cycles for the
pivot reciprocal, so the array is 352 cycles of the latency.

13. Testbench files
===================

The testbench reads ``requests.hex`` and writes ``results.hex`` and
``accepted.txt`` in its run folder. All numbers are lower-case hexadecimal
without prefix, separated by single spaces, one record per line. Signed
fields are two's complement in their own width.

A request line holds, in order: client, job tag, granule index, slot buffer,
num_layers, gram_exp (8 bits), diag_load mantissa, diag_load exponent
(8 bits), 16 layer scales, then the 136 entries g_pq of the 16-layer upper
triangle in row-major order (p <= q), each as real and imaginary part
(16 bits each). In the small build only entries with p, q < 8 are sent.

``modes.hex`` is optional. When it exists it holds one line per request line
of ``requests.hex``, with inv_mode and neumann_factors. Without it every
request is in exact mode.

A result line is one beat: client, job tag, granule index, slot buffer, row,
row_exp, diag mantissa, diag exponent, fallback, singular_count,
ill_conditioned, residual mantissa, residual exponent, then 16 entries x_pq
of lanes 0 to 15, each as real and imaginary part. A result is
NUM_LAYER consecutive lines ending with row 0.

``settings.txt`` holds two lines, ``pivot_min`` followed by its 16-bit value
and ``resid_bound`` followed by its mantissa and its 8-bit exponent. The
testbench takes pivot_min from the plusarg ``+pivot_min`` (default 16'h0004)
and always programs resid_bound to 2^-3.

``accepted.txt`` lists the index (line number from 0 in requests.hex) of
every request whose last beat was accepted, one per line, and the word
``reset`` after every reset in the middle of a test. Every request listed
after the last ``reset`` line must have a result.

14. Tests
==========

The unit tests are listed in ``dv/tb/inv/tests.list`` and run with
``python3 dv/scripts/run_tests.py -k inv_`` (the pattern also selects the
bit-exact model tests of zm_inv, which are listed elsewhere). Each test generates its requests
with ``dv/tb/inv/inv_vectors.py gen``, runs the testbench with random
initial state and assertions on, and checks the results with
``inv_vectors.py check`` against scipy.linalg in double precision. The
testbench has a cycle watchdog, checks the beat order and ``last`` of every
result, holds request ``valid`` through reset and requires a beat to be
accepted in the first cycle after every reset.

For X the tests apply limits tighter than section 11, because their
matrices are Grams of drawn channels. Every entry error must stay within
2^-9 and every X_pp error within 2^-10, in inv_cond up to a condition number
of 100 and in the other tests for every matrix. In inv_cond the residual
must stay below 2^-3 with the flag clear up to a condition number of 10^3,
and the flag must be set from 3 10^4. The residual and the flag are checked
as in section 11 in every test.

The tests are described in the following table.

=================  =====  ======================================================
Test               Build  Content
=================  =====  ======================================================
inv_cond           16     28 Gram matrices from 64x16 channels with condition
                          numbers of M from 10 to 5 10^4, pass 1
inv_snr30          16     16 weighted Grams at 30 dB, X_pp precision
inv_twins          16     12 cases with two identical users at 20 dB, pass 1
inv_singular       16     8 downlink cases with two identical users and
                          alpha = 0, pivot_min 16'h0040
inv_scales         16     12 cases with a quarter of the layers at
                          s_p = sqrt(2^-12)
inv_layers         16     12 cases with 1, 8 and 16 layers from all clients
inv_mix            16     60 random requests from all clients, 60% valid,
                          40% result ready, feedback_burst toggled, share 2
inv_reset          16     40 random requests with a reset in mid-traffic
inv_rate           16     220 requests back to back, initiation interval
inv_small_mix      8      50 random requests with backpressure
inv_small_layers   8      9 cases with 1, 4 and 8 layers
=================  =====  ======================================================

All eleven tests pass, and so do the eleven bit-exact tests that rerun
them with the checker of the bit-true model. The worst errors that the unit
tests measured are given below,
in the error measure of section 11.

=================  ====================  ===========  ====================
Test               Entry error           X_pp error   Other layers (twins)
=================  ====================  ===========  ====================
inv_cond           1.6e-3 (cond <= 100)  not checked  not applicable
inv_snr30          4.6e-4                4.6e-4       not applicable
inv_twins          not checked           not checked  8.4e-4
inv_scales         4.2e-4                4.2e-4       not applicable
inv_layers         2.2e-4                2.1e-4       not applicable
inv_mix            4.7e-4                3.8e-4       not applicable
inv_reset          3.3e-4                3.2e-4       not applicable
inv_rate           5.8e-4                5.8e-4       not applicable
inv_small_mix      2.4e-4                2.2e-4       not applicable
inv_small_layers   1.6e-4                1.6e-4       not applicable
=================  ====================  ===========  ====================

The Neumann mode has twelve more tests, described in the following table.
Most of their requests come from the Neumann case of ``inv_vectors.py``,
which mixes uplink requests with layer scales, downlink requests with a
diagonal load, channels with 16 and with 4 antennas per layer, two identical
users and one exact request in seven. The spread case draws four users on 64
antennas whose powers fall evenly in dB over a spread drawn from 0 to 30 dB,
with P = 1 to 4 in turn and every third request from the downlink. The check
compares every delivered Neumann result with the truncated series in double
precision, except in the spread case, where the rounding floor of section
10.5 keeps it off the series. It compares every delivered Neumann result with
the inverse against the bound of section 11 and every exact or fallback
result as above, except that the exact results of the spread case are held
to the bounds of section 11 by condition number. It checks the fallback rule of section 10.6 on a residual
recomputed in double precision, within a factor of 2 for the row scaling and
of 4 for the floor.

===========================  =====  ============================================
Test                         Build  Content
===========================  =====  ============================================
inv_neumann_p1 to _p4        16     24 requests with P = 1 to 4, 70% valid,
                                    50% result ready
inv_neumann_reset            16     30 requests with P = 3 and a reset in
                                    mid-traffic
inv_neumann_spread           16     24 requests of the spread case, 70% valid,
                                    50% result ready
inv_small_neumann_p1 to _p4  8      As inv_neumann_p1 to _p4
inv_small_neumann_reset      8      30 requests with P = 2 and a reset in
                                    mid-traffic
inv_small_neumann_spread     8      As inv_neumann_spread
===========================  =====  ============================================

Ten rate tests send full-layer requests on 16 antennas per layer back to
back with no output backpressure. Their results are checked as above, and
the two mixed tests are also rerun with the checker of the bit-true model
(inv_bitexact_mixed_rate and inv_bitexact_small_mixed_rate). They are
described in the following table.

================================  =====  =======================================
Test                              Build  Content
================================  =====  =======================================
inv_neumann_rate_p1 to _p4        16     40 Neumann requests with P = 1 to 4
inv_mixed_rate                    16     80 requests, every fourth in Neumann
                                         mode with P = 4, the others exact
inv_small_neumann_rate_p1 to _p4  8      As inv_neumann_rate_p1 to _p4
inv_small_mixed_rate              8      As inv_mixed_rate
================================  =====  =======================================

The twenty-two Neumann tests pass, and so do the fourteen bit-exact tests
that rerun the Neumann, spread and mixed tests with the checker of the
bit-true model. Of the 21 to 23 Neumann requests of each of inv_neumann_p1 to
_p4, inv_neumann_reset and their small-build twins, 5 to 9 fell back to the
exact result, and the worst error of a delivered Neumann result against the
truncated series was 7.9 10^-4. Against the inverse, the worst error of a
delivered Neumann result in all twenty-two tests was 0.137 (1.09
resid_bound, inv_small_neumann_rate_p1), and in the spread tests 0.100. Of the
24 requests of each spread test, 1 (large build) and 0 (small build) fell
back.

In inv_cond the residual stayed below 2^-3 and the flag stayed clear for
every matrix up to a condition number of 5.5 10^3, and the flag was set for
every matrix from 2.1 10^4 on. Between these, the matrices at 7.7 10^3 and
1.1 10^4 were flagged, and the one at 1.5 10^4 was not (reported residual
0.120, recomputed 0.119).

At every accepted request the testbench checks the arbitration against the
rules of zm_wrr_arb: the feedback context before the first pass, and the
downlink granted after at most N - 1 grants to the others while it waits and
feedback_burst is low, and never ahead of its turn. inv_mix runs these
checks with N = 2 and feedback_burst toggled.
