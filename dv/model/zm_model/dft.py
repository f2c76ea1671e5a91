# ============================================================================
# dft.py : bit-true mixed-radix DFT and IDFT
# ============================================================================

import math
from functools import lru_cache

import numpy as np

ONE = 16384
SLOTS = 6
TABLE2 = 1024
TABLE3 = 729
TABLE5 = 125


# ----------------------------------------------------------------------------
# Sizes
# ----------------------------------------------------------------------------
def dft_sizes():
    sizes = set()
    for a in range(10):
        for b in range(6):
            for c in range(4):
                size = 12 * 2**a * 3**b * 5**c
                if size <= 3240:
                    sizes.add(size)
    return sorted(sizes)


def factor(value):
    counts = []
    for prime in (2, 3, 5):
        count = 0
        while value % prime == 0:
            value //= prime
            count += 1
        counts.append(count)
    if value != 1:
        raise ValueError("size has a prime factor above 5")
    return counts


@lru_cache(maxsize=None)
def slot_radices(size):
    twos, threes, fives = factor(size // 4)
    radices = [4] * (twos // 2) + [2] * (twos % 2) + [3] * threes + [5] * fives
    if len(radices) > SLOTS:
        raise ValueError(f"size {size} needs more than {SLOTS} slots")
    return [1] * (SLOTS - len(radices)) + radices


def slot_spans(size):
    span = size // 4
    spans = []
    for radix in slot_radices(size):
        span //= radix
        spans.append(span)
    return spans


# ----------------------------------------------------------------------------
# Integer arithmetic
# ----------------------------------------------------------------------------
def sat16(value):
    return np.clip(value, -32768, 32767)


def rnd14(value):
    return sat16((value + (1 << 13)) >> 14)


def cmul(a_re, a_im, b_re, b_im):
    a_re = np.asarray(a_re, dtype=np.int64)
    a_im = np.asarray(a_im, dtype=np.int64)
    return (rnd14(a_re * b_re - a_im * b_im), rnd14(a_re * b_im + a_im * b_re))


def const_round(value):
    return int(math.floor(value + 0.5))


@lru_cache(maxsize=None)
def root_table(length):
    re = np.array([const_round(ONE * math.cos(2 * math.pi * u / length)) for u in range(length)],
                  dtype=np.int64)
    im = np.array([const_round(-ONE * math.sin(2 * math.pi * u / length)) for u in range(length)],
                  dtype=np.int64)
    return re, im


def modular_inverse(value, modulus):
    if modulus == 1:
        return 0
    return pow(value, -1, modulus)


@lru_cache(maxsize=None)
def table_multipliers(size):
    twos, threes, fives = factor(size)
    part2, part3, part5 = 2**twos, 3**threes, 5**fives
    mult2 = modular_inverse(part3 * part5, part2) * (TABLE2 // part2) % TABLE2
    mult3 = modular_inverse(part2 * part5, part3) * (TABLE3 // part3) % TABLE3
    mult5 = modular_inverse(part2 * part3, part5) * (TABLE5 // part5) % TABLE5
    return mult2, mult3, mult5


def twiddle(size, exponent, inverse):
    """Quantized exp(-+2 pi i e / N) for an array of exponents."""
    exponent = np.asarray(exponent, dtype=np.int64)
    mult2, mult3, mult5 = table_multipliers(size)
    r2_re, r2_im = root_table(TABLE2)
    r3_re, r3_im = root_table(TABLE3)
    r5_re, r5_im = root_table(TABLE5)

    i2 = exponent * mult2 % TABLE2
    i3 = exponent * mult3 % TABLE3
    i5 = exponent * mult5 % TABLE5
    re, im = cmul(r2_re[i2], r2_im[i2], r3_re[i3], r3_im[i3])
    re, im = cmul(re, im, r5_re[i5], r5_im[i5])
    if inverse:
        im = -im
    return re, im


@lru_cache(maxsize=None)
def butterfly_matrix(radix, inverse):
    re = np.zeros((radix, radix), dtype=np.int64)
    im = np.zeros((radix, radix), dtype=np.int64)
    for p in range(radix):
        for q in range(radix):
            re[p, q] = const_round(ONE * math.cos(2 * math.pi * p * q / radix))
            im[p, q] = const_round(-ONE * math.sin(2 * math.pi * p * q / radix))
    if inverse:
        im = -im
    return re, im


# ----------------------------------------------------------------------------
# Block normalization
# ----------------------------------------------------------------------------
def headroom(re, im):
    parts = np.concatenate([np.ravel(re), np.ravel(im)]).astype(np.int64)
    folded = (parts ^ (parts >> 15)) & 0x7FFF
    merged = int(np.bitwise_or.reduce(folded)) if folded.size else 0
    return 15 - merged.bit_length()


def pre_shift(value, shift):
    value = np.asarray(value, dtype=np.int64)
    if shift >= 0:
        return value << shift
    k = -shift
    quotient = value >> k
    remainder = value - (quotient << k)
    half = 1 << (k - 1)
    up = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return quotient + up.astype(np.int64)


# ----------------------------------------------------------------------------
# Transform
# ----------------------------------------------------------------------------
def output_factor(size):
    f = (size.bit_length() - 1) // 2
    return f, const_round(2.0 ** (14 + f) / math.sqrt(size))


@lru_cache(maxsize=None)
def output_order(size):
    radices = slot_radices(size)
    spans = slot_spans(size)
    k2 = np.arange(size // 4)
    position = np.zeros_like(k2)
    rest = k2.copy()
    for radix, span in zip(radices, spans):
        position += (rest % radix) * span
        rest //= radix
    return position


def dft_block(re, im, inverse):
    """One block of int16 parts in, int16 parts out, with the final exponent."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    size = re.size
    quarter = size // 4
    sign = 1 if inverse else -1

    # input normalization
    shift = headroom(re, im) - 3
    exponent = -shift
    x_re = pre_shift(re, shift).reshape(4, quarter)
    x_im = pre_shift(im, shift).reshape(4, quarter)

    # first stage, radix 4 with (s i)^(n1 k1)
    y_re = np.zeros((4, quarter), dtype=np.int64)
    y_im = np.zeros((4, quarter), dtype=np.int64)
    for k1 in range(4):
        for n1 in range(4):
            turn = (n1 * k1) % 4
            if sign < 0:
                turn = (4 - turn) % 4
            # multiply by i^turn
            if turn == 0:
                y_re[k1] += x_re[n1]
                y_im[k1] += x_im[n1]
            elif turn == 1:
                y_re[k1] -= x_im[n1]
                y_im[k1] += x_re[n1]
            elif turn == 2:
                y_re[k1] -= x_re[n1]
                y_im[k1] -= x_im[n1]
            else:
                y_re[k1] += x_im[n1]
                y_im[k1] -= x_re[n1]
    n2 = np.arange(quarter)
    t_re, t_im = twiddle(size, np.outer(np.arange(4), n2), inverse)
    v_re, v_im = cmul(y_re, y_im, t_re, t_im)

    # slot stages
    for radix, span in zip(slot_radices(size), slot_spans(size)):
        shift = 0 if radix == 1 else headroom(v_re, v_im) - 3
        exponent -= shift
        if radix == 1:
            continue
        length = radix * span
        groups = quarter // length
        a_re = pre_shift(v_re, shift).reshape(4, groups, radix, span)
        a_im = pre_shift(v_im, shift).reshape(4, groups, radix, span)
        c_re, c_im = butterfly_matrix(radix, inverse)
        w_re = rnd14(np.einsum("pq,lgqk->lgpk", c_re, a_re)
                     - np.einsum("pq,lgqk->lgpk", c_im, a_im))
        w_im = rnd14(np.einsum("pq,lgqk->lgpk", c_im, a_re)
                     + np.einsum("pq,lgqk->lgpk", c_re, a_im))
        powers = np.outer(np.arange(radix), np.arange(span)) * (size // length)
        t_re, t_im = twiddle(size, powers, inverse)
        v_re, v_im = cmul(w_re, w_im, t_re[None, None], t_im[None, None])
        v_re = v_re.reshape(4, quarter)
        v_im = v_im.reshape(4, quarter)

    # output order and scale
    order = output_order(size)
    f, scale = output_factor(size)
    o_re = v_re[:, order].T.reshape(size)
    o_im = v_im[:, order].T.reshape(size)
    return scale_output(o_re, f, scale, exponent), scale_output(o_im, f, scale, exponent), exponent


def scale_output(value, f, scale, exponent):
    shift = 14 + f - exponent
    product = value.astype(np.int64) * scale
    if shift >= 1:
        shift = min(shift, 31)
        return sat16((product + (1 << (shift - 1))) >> shift)
    return sat16(product << (-shift))


def dft(re, im, inverse=False):
    out_re, out_im, _ = dft_block(re, im, inverse)
    return out_re, out_im
