# ============================================================================
# gram.py : bit-true noise weights, weighted channel and Gram matrices
# ============================================================================

import numpy as np

from . import common

GRANULES_PER_BUFFER = 819
ROW_LAYERS = 16


def sat8(value):
    return max(-128, min(127, value))


def sat16(value):
    return np.clip(value, -32768, 32767)


# ----------------------------------------------------------------------------
# Antenna weights
# ----------------------------------------------------------------------------
def antenna_weights(variances):
    """15-bit weights u_a and e_max from (mant, exp) variances."""
    results = [common.recip(mant, exp) for mant, exp in variances]
    usable = [exp for mant, exp, zero in results if not zero]
    e_max = max(usable) if usable else -128
    weights = []
    for mant, exp, zero in results:
        shift = 1 + e_max - exp
        if zero or shift >= 17:
            weights.append(0)
        else:
            weights.append(min(32767, (mant + (1 << (shift - 1))) >> shift))
    return np.array(weights, dtype=np.int64), e_max


# ----------------------------------------------------------------------------
# Rows and sums
# ----------------------------------------------------------------------------
def weighted_rows(h_re, h_im, weights):
    u = weights[:, None]
    return (u * h_re + (1 << 14)) >> 15, (u * h_im + (1 << 14)) >> 15


def gram_sums(c_re, c_im, h_re, h_im):
    """R_pq = sum_a round(conj(c_ap) h_aq / 128), real and imaginary parts."""
    prod_re = c_re[:, :, None] * h_re[:, None, :] + c_im[:, :, None] * h_im[:, None, :]
    prod_im = c_re[:, :, None] * h_im[:, None, :] - c_im[:, :, None] * h_re[:, None, :]
    return ((prod_re + 64) >> 7).sum(axis=0), ((prod_im + 64) >> 7).sum(axis=0)


def quantize(sum_re, sum_im, exp_offset, downlink):
    """Entries g and the shared exponent, exp_offset holding every term but k."""
    peak = int(np.max(np.diagonal(sum_re)))
    k = max(peak, 0).bit_length() - 15
    exp_g = sat8(k + exp_offset)
    if downlink:
        sum_im = -sum_im
    if k > 0:
        g_re = sat16((sum_re + (1 << (k - 1))) >> k)
        g_im = sat16((sum_im + (1 << (k - 1))) >> k)
    else:
        g_re = sat16(sum_re << -k)
        g_im = sat16(sum_im << -k)
    np.fill_diagonal(g_im, 0)
    return g_re, g_im, exp_g


def granule_gram(h_re, h_im, num_layers, num_layer, chan_exp, weights=None, e_max=None):
    """Gram of one granule from rows of 16 layers; weights None for the downlink.

    Returns the NUM_LAYER square entries, the exponent and the masked store rows.
    """
    layers = min(num_layers, num_layer)
    h_re = np.array(h_re, dtype=np.int64)
    h_im = np.array(h_im, dtype=np.int64)
    h_re[:, layers:] = 0
    h_im[:, layers:] = 0
    if weights is None:
        c_re, c_im = h_re, h_im
        offset = 2 * chan_exp + 22
    else:
        c_re, c_im = weighted_rows(h_re, h_im, weights)
        offset = e_max + 2 * chan_exp + 23
    sum_re, sum_im = gram_sums(c_re[:, :num_layer], c_im[:, :num_layer],
                               h_re[:, :num_layer], h_im[:, :num_layer])
    g_re, g_im, exp_g = quantize(sum_re, sum_im, offset, weights is None)
    return g_re, g_im, exp_g, c_re, c_im


def upper_triangle(size):
    return [(p, q) for p in range(size) for q in range(p, size)]


def store_exponent(e_max, chan_exp):
    return sat8(e_max + chan_exp + 16)


def store_address(buffer, granule, word, num_ant):
    words = num_ant // 4
    return buffer * GRANULES_PER_BUFFER * words + granule * words + word
