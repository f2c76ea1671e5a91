# ============================================================================
# common.py : bit-true complex multiply, reciprocal and inverse square root
# ============================================================================

import math
from functools import lru_cache

ZERO_RESULT = (0xFFFF, 127, True)
RECIP_LATENCY = 10
RSQRT_LATENCY = 14


# ----------------------------------------------------------------------------
# Complex multiplier
# ----------------------------------------------------------------------------
def cmul(a, b, conj_a=False):
    """Exact 33-bit product of two (re, im) pairs, conj(a) * b when conj_a."""
    a_re, a_im = a
    b_re, b_im = b
    if conj_a:
        return a_re * b_re + a_im * b_im, a_re * b_im - a_im * b_re
    return a_re * b_re - a_im * b_im, a_re * b_im + a_im * b_re


# ----------------------------------------------------------------------------
# Seed tables
# ----------------------------------------------------------------------------
@lru_cache(maxsize=None)
def recip_seed():
    return tuple((1 << 22) // (65 + i) for i in range(64))


@lru_cache(maxsize=None)
def rsqrt_seed():
    table = []
    for parity in (0, 1):
        for i in range(64):
            low = 2**parity * (1 + i / 64)
            high = 2**parity * (1 + (i + 1) / 64)
            table.append(min(math.floor(2**16 * math.sqrt(2 / (low + high)) + 0.5), 0xFFFF))
    return tuple(table)


def normalize(mant, exp):
    shift = 16 - mant.bit_length()
    return mant << shift, exp - shift


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


# ----------------------------------------------------------------------------
# Reciprocal
# ----------------------------------------------------------------------------
def recip(mant, exp):
    """1 / (mant * 2^(exp-15)) as (mant, exp, zero)."""
    if mant == 0:
        return ZERO_RESULT
    m, e = normalize(mant, exp)

    y0 = recip_seed()[bits(m, 14, 9)]
    r1 = bits(~(m * y0), 24, 9)
    y1 = y0 + ((y0 * r1) >> 22)
    r2 = bits(~(m * y1), 19, 4)
    q = ((y1 << 8) + 128 + ((y1 * r2) >> 19)) >> 8

    if q >= 1 << 16:
        result = (0x8000, -e)
    else:
        result = (q, -e - 1)
    if result[1] > 127:
        return 0xFFFF, 127, False
    return result[0], result[1], False


# ----------------------------------------------------------------------------
# Inverse square root
# ----------------------------------------------------------------------------
def rsqrt_step(m, y, shift, odd):
    square = y * y
    if odd:
        w = min((square + (1 << 14)) >> 15, 0xFFFF)
    else:
        w = (square + (1 << 15)) >> 16
    d = signed16(bits(~(m * w), shift + 15, shift))
    return (y >> 1) * d


def rsqrt(mant, exp):
    """1 / sqrt(mant * 2^(exp-15)) as (mant, exp, zero)."""
    if mant == 0:
        return ZERO_RESULT
    m, e = normalize(mant, exp)
    parity = e & 1
    half = e >> 1

    y0 = rsqrt_seed()[64 * parity + bits(m, 14, 9)]
    t = rsqrt_step(m, y0, 10, parity)
    y1 = min(max(y0 + (t >> 21), 0), 0xFFFF)
    t = rsqrt_step(m, y1, 4, parity)
    q = ((y1 << 8) + 128 + (t >> 19)) >> 8

    if q >= 1 << 16:
        return 0x8000, -half, False
    return q, -half - 1, False
