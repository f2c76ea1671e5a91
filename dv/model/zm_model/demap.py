# ============================================================================
# demap.py : bit-true max-log demapper, soft symbols and Delta_p
# ============================================================================

import math
from functools import lru_cache

import numpy as np

# ----------------------------------------------------------------------------
# Modulation constants, keyed by bits per symbol
# ----------------------------------------------------------------------------
#            C      q   K      k
CONSTANTS = {
    2: dict(C=23170, q=14, K=32768, k=0),
    4: dict(C=25905, q=13, K=52429, k=3),
    6: dict(C=26545, q=12, K=49932, k=5),
    8: dict(C=26703, q=11, K=49345, k=7),
}

CODE_LIMIT = 127
CLAMP_MANT = 32768
CLAMP_EXP = -12


# ----------------------------------------------------------------------------
# Per-dimension PAM mapping
# ----------------------------------------------------------------------------
@lru_cache(maxsize=None)
def region_tables(m):
    """D and S for every region r and dimension bit j, shape (L, m)."""
    levels = 1 << m
    bits_of_level = {}
    for code in range(levels):
        bits = [(code >> j) & 1 for j in range(m)]
        bits_of_level[pam_level(bits)] = bits
    d_table = np.zeros((levels, m), dtype=np.int64)
    s_table = np.zeros((levels, m), dtype=np.int64)
    for r in range(levels):
        here = 2 * r - levels + 1
        for j in range(m):
            value = bits_of_level[here][j]
            other = min((level for level, bits in bits_of_level.items() if bits[j] != value),
                        key=lambda level: abs(level - here))
            level0, level1 = (here, other) if value == 0 else (other, here)
            d_table[r, j] = level0 - level1
            s_table[r, j] = level0 + level1
    return d_table, s_table


def pam_level(bits):
    """a = s0 (2^(m-1) - s1 (2^(m-2) - ... - s_(m-1)))."""
    m = len(bits)
    inner = 1 - 2 * bits[m - 1]
    for j in range(m - 2, 0, -1):
        inner = (1 - 2 * bits[j]) * ((1 << (m - 1 - j)) - inner)
    if m == 1:
        return inner
    return (1 - 2 * bits[0]) * ((1 << (m - 1)) - inner)


# ----------------------------------------------------------------------------
# LLR codes
# ----------------------------------------------------------------------------
def bit_length(value, width):
    length = np.zeros(value.shape, dtype=np.int64)
    for bit in range(width):
        length += value >= (1 << bit)
    return length


def dimension_codes(part, mant, exp, qm):
    """Codes of the m bits of one dimension, shape (samples, m)."""
    const = CONSTANTS[qm]
    m = qm // 2
    levels = 1 << m
    part = np.asarray(part, dtype=np.int64)
    mant = np.asarray(mant, dtype=np.int64)
    exp = np.asarray(exp, dtype=np.int64)
    d_table, s_table = region_tables(m)

    x = (part * const["C"]) >> (const["q"] - 8)
    region = np.clip((x >> 21) + levels // 2, 0, levels - 1)
    weight = (mant * const["K"] + (1 << 15)) >> 16

    codes = np.zeros((part.size, m), dtype=np.int64)
    for j in range(m):
        d = d_table[region, j]
        s = s_table[region, j]
        t = 2 * x - s * (1 << 20)
        negative = (d < 0) ^ (t < 0)
        u = (np.abs(d) // 2) * np.abs(t)
        if np.any(u >= 1 << 31):
            raise ValueError("u exceeds 31 bits")
        zeros = 31 - bit_length(u, 31)
        um = np.where(u == 0, 0, (u << zeros) >> 15)
        zeros = np.where(u == 0, 31, zeros)
        product = um * weight
        shift = exp - 17 - const["k"] - zeros

        up = np.minimum(np.maximum(shift, 0), 8)
        down = np.minimum(np.maximum(-shift, 0), 62)
        left = np.minimum(product << up, CODE_LIMIT)
        right = np.minimum((product + np.where(down > 0, 1 << np.maximum(down - 1, 0), 0))
                           >> down, CODE_LIMIT)
        magnitude = np.where(shift >= 0, left, right)
        codes[:, j] = np.where(negative, -magnitude, magnitude)
    return codes


def llr_codes(re, im, mant, exp, qm, erasure=False):
    """Codes of every sample, shape (samples, qm), symbol bit b in column b."""
    re = np.atleast_1d(np.asarray(re, dtype=np.int64))
    m = qm // 2
    codes = np.zeros((re.size, qm), dtype=np.int64)
    if erasure:
        return codes
    codes[:, 0::2] = dimension_codes(re, mant, exp, qm)
    codes[:, 1::2] = dimension_codes(im, mant, exp, qm)
    assert codes.shape[1] == 2 * m
    return codes


# ----------------------------------------------------------------------------
# Soft symbols
# ----------------------------------------------------------------------------
#                m  R      F   z   r
SOFT_CONSTANTS = {
    2: dict(m=1, R=46341, F=15, z=14, r=16),
    4: dict(m=2, R=41449, F=14, z=15, r=16),
    6: dict(m=3, R=40450, F=13, z=15, r=16),
    8: dict(m=4, R=40211, F=12, z=16, r=15),
}


@lru_cache(maxsize=None)
def tanh_table():
    """T(c) at index c + 127."""
    table = np.zeros(2 * CODE_LIMIT + 1, dtype=np.int64)
    for code in range(CODE_LIMIT + 1):
        value = min(math.floor(math.tanh(code / 8) * 2**15 + 0.5), 32767)
        table[CODE_LIMIT + code] = value
        table[CODE_LIMIT - code] = -value
    return table


@lru_cache(maxsize=None)
def sech2_table():
    """U(c) = 1 - tanh(c / 8)^2 at index c + 127."""
    table = np.zeros(2 * CODE_LIMIT + 1, dtype=np.int64)
    for code in range(CODE_LIMIT + 1):
        value = min(math.floor(2**15 / math.cosh(code / 8) ** 2 + 0.5), 32768)
        table[CODE_LIMIT + code] = value
        table[CODE_LIMIT - code] = value
    return table


def dimension_moments(codes, qm):
    """Mean in Q4.12 and the variance terms W_k summed, for one dimension."""
    const = SOFT_CONSTANTS[qm]
    tanh = tanh_table()
    sech2 = sech2_table()
    m = const["m"]
    one = 1 << const["F"]

    # nested means E_i of B_(m-i)
    means = [np.full(codes.shape[0], one, dtype=np.int64)]
    for i in range(1, m):
        p = (tanh[codes[:, m - i] + CODE_LIMIT] * means[-1] + (1 << 14)) >> 15
        means.append((1 << i) * one - p)

    # variance without cancellation
    spread = np.zeros(codes.shape[0], dtype=np.int64)
    for k in range(m):
        g = means[m - 1 - k]
        square = (g * g + (1 << (15 - 2 * k))) >> (16 - 2 * k)
        spread += (sech2[codes[:, k] + CODE_LIMIT] * square + (1 << (2 * k))) >> (2 * k + 1)

    scaled = (means[m - 1] * const["R"] + (1 << 15)) >> 16
    mean = (tanh[codes[:, 0] + CODE_LIMIT] * scaled + (1 << 17)) >> 18
    return mean, spread


def soft_symbols(codes, qm):
    """Mean (re, im) in Q4.12 and variance in Q2.14 of every sample."""
    const = SOFT_CONSTANTS[qm]
    codes = np.asarray(codes, dtype=np.int64)
    mean_re, spread_re = dimension_moments(codes[:, 0::2], qm)
    mean_im, spread_im = dimension_moments(codes[:, 1::2], qm)
    total = spread_re + spread_im
    narrowed = np.minimum((total + (1 << (const["z"] - 1))) >> const["z"], 65535)
    variance = (narrowed * CONSTANTS[qm]["K"] + (1 << (const["r"] - 1))) >> const["r"]
    return mean_re, mean_im, variance


# ----------------------------------------------------------------------------
# Delta_p
# ----------------------------------------------------------------------------
def leading_zeros(value, width):
    return width - int(value).bit_length()


def delta_ufloat(total, count):
    """sum * 2^-14 / count as (mant, exp), clamped to at least 2^-12."""
    if total == 0:
        return CLAMP_MANT, CLAMP_EXP
    shift_sum = leading_zeros(total, 32)
    numerator = (total << shift_sum) >> 16
    shift_count = leading_zeros(count, 16)
    denominator = count << shift_count
    quotient = (numerator << 16) // denominator
    if quotient >= 1 << 16:
        mant, exp = quotient >> 1, 2 - shift_sum + shift_count
    else:
        mant, exp = quotient, 1 - shift_sum + shift_count
    if exp < CLAMP_EXP:
        return CLAMP_MANT, CLAMP_EXP
    return mant, exp


class DeltaTable:
    """Per-lane running sums by job tag and layer."""

    def __init__(self):
        self.entries = {}

    def update(self, tag, layer, pass_number, symbol, block_sum, count):
        entry = self.entries.get((tag, layer))
        if entry is None or entry["pass"] != pass_number or symbol <= entry["symbol"]:
            entry = {"sum": block_sum, "count": count}
        else:
            entry = {"sum": entry["sum"] + block_sum, "count": entry["count"] + count}
        entry["pass"] = pass_number
        entry["symbol"] = symbol
        self.entries[(tag, layer)] = entry
        return delta_ufloat(entry["sum"], entry["count"])
