# ============================================================================
# mf.py : bit-true matched filter
# ============================================================================

import numpy as np


def sat16(value):
    return np.clip(value, -32768, 32767)


def sat8(value):
    return np.clip(value, -128, 127)


def magnitude_bits(value):
    """Bit length of value ^ (value >> 31), element by element."""
    folded = np.where(value < 0, -value - 1, value)
    length = np.zeros(folded.shape, dtype=np.int64)
    for bit in range(33):
        length += folded >= (1 << bit)
    return length


def prb_sums(c_re, c_im, y_re, y_im, exponents):
    """R_p of every RE of one PRB.

    c has shape (RE, antennas, layers) with the granule's C of each RE, y has
    shape (RE, antennas) and exponents one 4-bit exponent per antenna.
    """
    exponents = np.asarray(exponents, dtype=np.int64)
    e_max = int(exponents.max())
    shift = (e_max - exponents + 7)[None, :, None]
    y_re = y_re[:, :, None]
    y_im = y_im[:, :, None]
    prod_re = c_re * y_re + c_im * y_im
    prod_im = c_re * y_im - c_im * y_re
    half = np.int64(1) << (shift - 1)
    t_re = (prod_re + half) >> shift
    t_im = (prod_im + half) >> shift
    return t_re.sum(axis=1), t_im.sum(axis=1), e_max


def normalize(sum_re, sum_im, exp_offset):
    """mf words of REs given R_p, shape (RE, layers), and e_max + exp_C per RE."""
    n = np.maximum(magnitude_bits(sum_re).max(axis=1), magnitude_bits(sum_im).max(axis=1))
    k = n - 15
    kk = k[:, None]
    up = np.maximum(-kk, 0)
    down = np.maximum(kk, 0)
    half = np.where(down > 0, np.int64(1) << np.maximum(down - 1, 0), 0)
    m_re = np.where(kk > 0, (sum_re + half) >> down, sum_re << up)
    m_im = np.where(kk > 0, (sum_im + half) >> down, sum_im << up)
    exp_mf = sat8(k + 7 + exp_offset)
    return sat16(m_re), sat16(m_im), exp_mf


def matched_filter(c_re, c_im, chan_exp_c, y_re, y_im, exponents, granule, first_subcarrier):
    """mf of every RE of one job on one symbol.

    c_re, c_im: (granules, NUM_ANT, NUM_LAYER) channel store entries of the job.
    y_re, y_im: (N, NUM_ANT) samples of the job's subcarriers.
    exponents: (PRBs, NUM_ANT) block exponents of the job's PRBs.
    Returns m_re, m_im of shape (N, NUM_LAYER) and exp_mf of shape (N,).
    """
    count = y_re.shape[0]
    subcarrier = first_subcarrier + np.arange(count)
    index = subcarrier // granule - first_subcarrier // granule
    m_re = np.zeros((count, c_re.shape[2]), dtype=np.int64)
    m_im = np.zeros_like(m_re)
    exp_mf = np.zeros(count, dtype=np.int64)
    for prb in range(count // 12):
        rows = slice(12 * prb, 12 * prb + 12)
        sum_re, sum_im, e_max = prb_sums(c_re[index[rows]], c_im[index[rows]],
                                         y_re[rows].astype(np.int64), y_im[rows].astype(np.int64),
                                         exponents[prb])
        m_re[rows], m_im[rows], exp_mf[rows] = normalize(sum_re, sum_im,
                                                         np.full(12, e_max + chan_exp_c))
    return m_re, m_im, exp_mf
