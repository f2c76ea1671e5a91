# ============================================================================
# zm_invfn_model.py : bit-true model of the reciprocal and inverse square root
# ============================================================================
"""Bit-true model of zm_recip and zm_rsqrt, from section 6 of the shared
building blocks specification."""

import math

ZERO_RESULT = (0xFFFF, 127, 1)

RECIP_SEED = [(1 << 22) // (64 + index + 1) for index in range(64)]


def _rsqrt_seed(odd, index):
    scale = 2 if odd else 1
    low = scale * (1 + index / 64)
    high = scale * (1 + (index + 1) / 64)
    return min(math.floor(65536 * math.sqrt(2.0 / (low + high)) + 0.5), 0xFFFF)


RSQRT_SEED = [_rsqrt_seed(odd, index) for odd in (0, 1) for index in range(64)]


def normalize(mant, exponent):
    shift = 16 - mant.bit_length()
    return (mant << shift) & 0xFFFF, exponent - shift


def recip(mant, exponent):
    if mant == 0:
        return ZERO_RESULT
    m, e = normalize(mant, exponent)
    y0 = RECIP_SEED[(m >> 9) & 63]
    residual = (~(m * y0) >> 9) & 0xFFFF
    y1 = y0 + ((y0 * residual) >> 22)
    residual = (~(m * y1) >> 4) & 0xFFFF
    rounded = (((y1 << 8) | 0x80) + ((y1 * residual) >> 19)) >> 8
    if rounded >= 1 << 16:
        result_mant, result_exp = 0x8000, -e
    else:
        result_mant, result_exp = rounded, -e - 1
    if result_exp > 127:
        return ZERO_RESULT[0], ZERO_RESULT[1], 0
    return result_mant, result_exp, 0


def _to_signed16(value):
    value &= 0xFFFF
    return value - (1 << 16) if value & 0x8000 else value


def _rsqrt_residual(m, odd, y, shift):
    square = y * y
    if odd:
        rounded = (square + (1 << 14)) >> 15
        square = min(rounded, 0xFFFF)
    else:
        square = (square + (1 << 15)) >> 16
    return _to_signed16(~(m * square) >> shift)


def rsqrt(mant, exponent):
    if mant == 0:
        return ZERO_RESULT
    m, e = normalize(mant, exponent)
    odd = e & 1
    half = e >> 1
    y0 = RSQRT_SEED[odd * 64 + ((m >> 9) & 63)]
    residual = _rsqrt_residual(m, odd, y0, 10)
    y1 = min(max(y0 + (((y0 >> 1) * residual) >> 21), 0), 0xFFFF)
    residual = _rsqrt_residual(m, odd, y1, 4)
    rounded = (((y1 << 8) | 0x80) + (((y1 >> 1) * residual) >> 19)) >> 8
    if rounded >= 1 << 16:
        return 0x8000, -half, 0
    return rounded, -half - 1, 0
