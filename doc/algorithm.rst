===================================
Zlarin-MIMO Algorithm Specification
===================================

1. Design
=========

The uplink is an iterative block decision-feedback (IB-DFE) detector in the form of the uplink
reference paper (Ribeiro, Guerreiro, Dinis, Cercas and Silva, "Reduced Complexity Detection in
MIMO Systems with SC-FDE Modulations and Iterative DFE Receivers", Journal of Sensor and Actuator
Networks, 2018). Its MMSE feedforward and feedback matrices are normalized so that gamma_p = 1 for
every layer, the per-antenna noise-plus-distortion matrix D is diagonal (the Bussgang model of a
mid-rise quantizer), and the matrix that is inverted has the size of the layer count, not of the
antenna count. The downlink is a regularized zero-forcing precoder whose inverse is exact or a
Neumann series in the product form of the precoding reference paper (Prabhu, Rodrigues, Edfors
and Rusek, "Approximative Matrix Inverse Computations for Very-large MIMO and Applications to
Linear Pre-coding Systems", IEEE, 2013), with the diagonal preconditioner D = diag(1/a_ii).

This document gives the quantities that cross units and the rules that join them. The bit-exact
arithmetic of each unit (every shift, rounding and saturation) is in that unit's section of the
unit specifications (``doc/units``), and the interfaces are in the Zlarin-MIMO Interface
Specification.

2. Notation
===========

For one weight granule k (4 or 12 subcarriers, per job) the quantities below are used. H is the
channel (antennas x layers), D the diagonal noise-plus-distortion matrix, y the antenna samples of
one RE and S_bar the soft decisions of the previous pass in the frequency domain.

.. table:: Uplink quantities

   ===================  ====================================================  ===========
   Quantity             Definition                                            Unit
   ===================  ====================================================  ===========
   Weighted channel     C = D^-1 H                                            zm_gram
   Gram                 G = H^H D^-1 H, upper triangle                        zm_gram
   Layer scale          Delta_p = 1 - rho_p^2, clamped to at least 2^-12,     zm_demap,
                        s_p = sqrt(Delta_p), S = diag(s_p)                    zm_sched
   Inverted matrix      M = S G S + I                                         zm_inv
   Inverse              X = M^-1, per-layer exponents, diagonal X_pp          zm_inv
   Normalization        g_p (section 4), kappa_p = 1/g_p                      zm_dfe
   Matched filter       mf = C^H y                                            zm_mf
   Equalizer            S~_p = S_bar_p + (s_p / g_p) (X S (mf - G S_bar))_p   zm_dfe
   ===================  ====================================================  ===========

In the first pass rho = 0, so S = I and S_bar = 0, and the equalizer reduces to
S~_p = (X mf)_p / g_p. Section 5 gives the later passes.

3. Inverting at layer size
==========================

The paper's normalized solution is S~ = S_bar + K (G Delta + I)^-1 (mf - G S_bar) with K chosen so
that gamma_p = 1. Because (Delta G + I)^-1 Delta = S M^-1 S differs from (G Delta + I)^-1 only by
a per-layer factor, which K absorbs, the engine inverts the Hermitian matrix M, whose eigenvalues
are at least 1. From X (S G S + I) = I follows (S X S G)_pp = 1 - X_pp, so the unbiased gain of
layer p is 1 - X_pp and no extra matrix product is needed.

When rho_p approaches 1, both (X S r)_p and 1 - X_pp scale with Delta_p. zm_dfe therefore carries a
per-layer exponent derived from s_p through the product instead of letting either underflow, and in
the feedback passes it forms 1 - X_pp as the product (S X S G)_pp with its own exponent (section 5).

4. Normalization and SINR
=========================

The normalization depends on the waveform of the layer.

* A DFT-spread layer is normalized by the mean over the job's subcarriers,
  g_p = mean(1 - X_pp), because the IDFT spreads every subcarrier's gain over all the symbols of
  the block.
* An OFDM layer is normalized per RE, g_p = 1 - X_pp of the RE's granule, because each OFDM
  subcarrier is decided on its own. With a job mean, a layer whose X_pp varies across the
  allocation would get a gain error on every RE, and at 256QAM that moves the outer levels into
  the next decision region while the reported SINR stays high.

In both cases gamma_p = 1 holds. The post-equalization SINR is derived from X_pp with its own
exponent, never from 1 - X_pp, which loses all precision at high SNR. In the first pass the unbiased
SINR of a subcarrier is (1 - X_pp) / X_pp. OFDM layers use it per RE. DFT-spread layers use the
block mean of the error variance, nu_p = mean(X_pp / (1 - X_pp)) over the block, so SINR = 1 / nu_p
for every symbol of the block. The demapper receives the weight w = 1/nu per sample.

5. Feedback passes
==================

A job runs ``passes`` passes (1 to 4), numbered j = 0 to passes - 1 in the ``pass`` fields of the
engine, so pass 0 is the first pass and pass passes - 1 the final pass. Every pass except the final
one produces soft symbols and Delta_p and no LLRs. The final pass produces the LLRs and nothing
else. A pass j >= 1 uses the matched-filter output and the Gram of the first pass and what pass
j - 1 produced, as listed below.

.. table:: Quantities carried into pass j >= 1

   ===================  ==========================================================================
   Quantity             Definition
   ===================  ==========================================================================
   S_bar_p(k)           Soft-symbol mean of layer p at subcarrier k from the demapper of pass j - 1,
                        in the frequency domain. For an OFDM layer it is the mean of subcarrier k
                        itself, and for a DFT-spread layer the unitary forward DFT of the block of
                        means. Q4.12, one value per RE and layer, kept in the slot store
   Delta_p              Mean soft-symbol variance of layer p over every sample of the job's masked
                        symbols in pass j - 1, clamped to [2^-12, 1]
   s_p                  sqrt(Delta_p), unsigned Q1.15, at least 2^-6 and at most 1.0
   G                    The first-pass Gram of the granule, bit for bit as zm_gram produced it
   ===================  ==========================================================================

Each granule is then inverted again with the pass's layer scales, M = S G S + I and X = M^-1, in
the job's inversion mode, and every RE is equalized as

::

    r    = mf - G S_bar
    S~_p = S_bar_p + (s_p / g_p) (X S r)_p

with g_p the mean over the job's granules of the gap z_p = (S X S G)_pp for a DFT-spread layer
and z_p of the RE's granule for an OFDM layer, and kappa_p = 1 / g_p. The gain of S~_p on the
error s_p - S_bar_p is exactly z_p / g_p for the X that the engine applies, so gamma_p = 1 holds in
every pass, and the identity (S X S G)_pp = 1 - X_pp of section 3 makes z_p the first-pass figure
1 - X_pp for the exact inverse.

The gap is not taken from 1 - X_pp in these passes. For a layer with rho_p near 1, X_pp lies
within about Delta_p of 1, so 1 - X_pp keeps only a few bits of a 16-bit X_pp, and an X_pp that
rounds to 1.0 would saturate the gain and zero the layer's weight. zm_dfe instead evaluates

::

    z_p = s_p sum over q of s_q Re(X_pq conj(G_pq))

from the delivered rows of X and the granule's G, with each term aligned to a fixed point of
2^-32 and the sum carried with its own exponent, so z_p keeps its relative accuracy for every
Delta_p from 1 down to 2^-12 (section 9). s_p, (X S r)_p and z_p all become small together, and
the quotient s_p (X S r)_p / z_p stays near r_p / G_pp. The engine therefore carries s_p / g_p,
kappa_p and the demapper weight in floating point, so that none of them underflows or
saturates.

The error of S~_p is the estimation error of s_p - S_bar_p, whose prior variance is Delta_p. Its
variance is Delta_p X_pp / z_p, and the post-equalization SINR of a feedback pass is therefore

::

    SINR_p = z_p / (Delta_p X_pp)

per RE for an OFDM layer, and 1 / (Delta_p nu_p) with Delta_p nu_p = mean(Delta_p X_pp / z_p) over
the job's granules for a DFT-spread layer. With Delta_p = 1 both reduce to the first-pass figures of section
4, and the demapper weight is w = SINR_p in the same way. Delta_p in these formulas is s_p^2 of the
Q1.15 value, so that the model and the engine use the same number.

A DFT-spread layer's S~ goes through the IDFT before the demapper, as in the first pass. The soft
means of a non-final pass of a DFT-spread layer go back through the forward DFT before they are
stored, so the next pass needs no transform on its input.

6. Formats between units
========================

The formats that cross unit boundaries are listed below. ufloat is an unsigned mantissa m of 16
bits and a signed 8-bit exponent e with the value m x 2^(e - 15).

.. table:: Formats between units

   =======================  ===================================================================
   Quantity                 Format
   =======================  ===================================================================
   Antenna sample y         int16 I and Q, value y x 2^e with the 4-bit block exponent e
   Channel table entry h    int16 I and Q, value h x 2^chan_exp
   Noise variance           ufloat per antenna
   Gram G                   136 upper-triangle entries (row-major, p <= q), int16 I and Q,
                            value g x 2^(e_G - 15) with one shared exponent per matrix
   Inverse X                136 upper-triangle entries x_pq, int16 I and Q (Q1.15), value
                            x_pq x 2^(e_p + e_q - 15) with per-layer exponents e_p; x_pp lies in
                            [0.25, 1) unless X_pp is zero; X_pp also as ufloat
   Equalized symbol         int16 I and Q in Q4.12, unit mean constellation power
   DFT input and output     The same format as the equalized symbol; the transform is unitary
   Demapper weight          ufloat w = 1/nu per sample
   Feedback gap z_p         Formed inside zm_dfe as a sum of terms of 48 bits with the fixed
                            point at 2^-32, then carried as ufloat. It never crosses a unit
   kappa_p in the records   16 bits, a 5-bit exponent E in bits 15 to 11 and an 11-bit mantissa
                            M, value (2048 + M) 2^(E - 11), from 1.0 to 2^32 - 2^20
   LLR                      int8, saturated to -127 to 127
   =======================  ===================================================================

Per-layer exponents on X are needed because one layer with a nearly singular channel (for example
two users with identical channels, which gives X_pp near 0.5) would otherwise force a shared
exponent that leaves the other layers' entries (X_pp near 2 x 10^-4 at 20 dB) with a few LSBs.
Because ``|X_pq|^2 <= X_pp X_qq`` for a positive definite X, every entry fits when
2^(2 e_p) >= X_pp, and the Hermitian packing is kept.

7. Downlink
===========

The downlink uses the layers x antennas channel H of each PRB. The engine computes
A = H H^H + alpha I, X = A^-1, W = H^H X and F = W P^(1/2) / ||W P^(1/2)||_F with the per-layer
powers P of the descriptor, and precodes x = F s per RE with output saturation.

8. Neumann mode
===============

In Neumann mode the inverse of A (or of M on the uplink) is approximated as
(prod_{n<P} (I + E^(2^n))) D with D = diag(1/a_ii), E = I - D A and P = 1 to 4 factors, which
costs 2(P - 1) matrix products and gives the series up to E^(2^P - 1), its first 2^P terms.
A residual R = I - A X is computed after every inversion. When its largest entry exceeds ``RESID_BOUND``, a
Neumann result falls back to the exact inverse and the fallback is counted, and an exact result is
counted as ill-conditioned. For a Neumann result the entries of R are weighted by
sqrt(X_pp / X_qq), and the largest is raised to a floor set by the rounding of A, so that a
delivered Neumann result keeps an entry error of at most 2 ``RESID_BOUND`` against the inverse
(zm_inv Specification, sections 10.5 and 11). A pivot below ``PIVOT_MIN`` is clamped to it and
counted as singular. The inversion of two users with identical channels can be counted in
``singular_count`` or ``residual_count``. A counted inversion carries no accuracy bound for the
inverse entries or the LLRs of the two layers concerned, and the other layers keep the bounds of
the zm_inv Specification, section 11.

9. Rounding and saturation
==========================

Unless a unit's section says otherwise, rounding is round-half-up (add 2^(k-1), then shift right
arithmetically by k) and saturation clamps to the two's complement range of the result width.
No pipeline stage holds more than one 16x16 multiply or one 32-bit add, so every multiplier
operand is at most 16 bits and wider values are renormalized first.

The feedback gap of section 5 is bounded against Z_p, the value of (S X S G)_pp evaluated exactly
on the delivered X (completed from its upper triangle) and the delivered G. With n the layer
count and the cancellation ratio

::

    c_p = s_p (sum over q of s_q |Re(X_pq conj(G_pq))|) / Z_p

a gap that zm_dfe forms from its sum (the sum is positive and no term reached the clamp of the
zm_dfe specification, section 8.4) satisfies

::

    |z_p - Z_p| <= 2^-15 (c_p + 1.01) Z_p + n s_p 2^-33

because each term keeps 16 significant bits of its product before the layer scale, each
alignment to 2^-32 rounds by at most 2^-33, and the conversion to ufloat and the product by s_p
round by at most 2^-16 each. The per-RE gain s_p / z_p and weight z_p / (Delta_p X_pp) add the
rounding of zm_recip and of one or two products, at most 2^-14 together, and the job mean g_p
adds 2^-31 / g_p for its Q0.31 sum. kappa_p in the records keeps 12 significant bits, a relative
error of at most 2^-12.

c_p is 1 when the layer's own term dominates the sum and grows with the interference that the
inverse cancels. For a small Delta_p it tends to a limit set by G alone, so the bound does not
grow as Delta_p falls from 1 to 2^-12. For a layer that shares its channel with one other layer at
Delta = 1 it is about 2 G_pp + 1, so at G_pp = 1,600 the bound is 10%.

The bound covers the arithmetic of zm_dfe. Z_p differs from 1 - X_pp of the exact inverse by
(S E S G)_pp, where E is the entry error of the delivered X against the exact inverse, which
includes the truncation of a Neumann series. That part is not reduced by zm_dfe. It does not bias
the equalizer, whose gain on the layer's own symbol is Z_p itself.
