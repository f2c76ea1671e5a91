# ============================================================================
# test_demap.py : demapper model against double-precision max-log
# ============================================================================

import math

import numpy as np
import pytest

from zm_model import demap

NORM = {2: 2, 4: 10, 6: 42, 8: 170}
MODULATIONS = (2, 4, 6, 8)


def constellation(qm):
    points = []
    bits = []
    for code in range(1 << qm):
        word = [(code >> i) & 1 for i in range(qm)]
        level_re = demap.pam_level(word[0::2])
        level_im = demap.pam_level(word[1::2])
        points.append(complex(level_re, level_im) / math.sqrt(NORM[qm]))
        bits.append(word)
    return np.array(points), np.array(bits)


def exact_moments(codes, qm):
    points, bits = constellation(qm)
    zero = 1 / (1 + np.exp(-codes / 4.0))
    probability = np.ones((codes.shape[0], points.size))
    for bit in range(qm):
        probability *= np.where(bits[None, :, bit] == 0, zero[:, bit, None], 1 - zero[:, bit, None])
    mean = probability @ points
    power = probability @ np.abs(points) ** 2
    return mean, power - np.abs(mean) ** 2


@pytest.mark.parametrize("qm", MODULATIONS)
def test_unit_power_gray_mapping(qm):
    points, bits = constellation(qm)
    assert abs(np.mean(np.abs(points) ** 2) - 1) < 1e-12
    # neighbours along one axis differ in exactly one bit
    for axis in (0, 1):
        column = bits[:, axis::2]
        levels = (points.real if axis == 0 else points.imag) * math.sqrt(NORM[qm])
        order = np.unique(np.round(levels).astype(int))
        words = {int(round(level)): tuple(word) for level, word in zip(levels, column)}
        for low, high in zip(order[:-1], order[1:]):
            assert sum(a != b for a, b in zip(words[low], words[high])) == 1


@pytest.mark.parametrize("qm", MODULATIONS)
def test_llr_against_max_log(qm):
    rng = np.random.default_rng(qm)
    count = 3000
    parts = np.clip(np.round(rng.normal(0, 1.3, (2, count)) * 4096), -32768, 32767)
    parts = parts.astype(np.int64)
    exp = rng.integers(-8, 12, count)
    mant = rng.integers(32768, 65536, count)
    codes = demap.llr_codes(parts[0], parts[1], mant, exp, qm)

    points, bits = constellation(qm)
    y = (parts[0] + 1j * parts[1]) / 4096
    weight = mant * 2.0 ** (exp - 15)
    distance = np.abs(y[:, None] - points[None, :]) ** 2
    c = math.sqrt(NORM[qm])
    d_table, _ = demap.region_tables(qm // 2)
    levels = 1 << (qm // 2)
    for bit in range(qm):
        one = np.min(np.where(bits[None, :, bit] == 1, distance, np.inf), axis=1)
        zero = np.min(np.where(bits[None, :, bit] == 0, distance, np.inf), axis=1)
        value = 4 * weight * (one - zero)
        part = parts[bit % 2] / 4096
        region = np.clip(np.floor(part * c / 2) + levels // 2, 0, levels - 1).astype(int)
        d = np.abs(d_table[region, bit // 2])
        delta = (4 * weight / c**2 * (d + 2) * (2 * np.abs(part) * c * 2.1e-5 + 2.0**-19)
                 + np.abs(value) * 2.0**-13)
        low = np.clip(np.floor(value - delta + 0.5), -127, 127)
        high = np.clip(np.floor(value + delta + 0.5), -127, 127)
        assert np.all((codes[:, bit] >= low) & (codes[:, bit] <= high))


def test_erasure_and_code_range():
    codes = demap.llr_codes([32767, -32768], [-32768, 32767], [65535, 65535], [127, 127], 8)
    assert codes.min() >= -127 and codes.max() <= 127
    erased = demap.llr_codes([1000, -3000], [5, 7], [40000, 40000], [0, 0], 6, erasure=True)
    assert not erased.any()


@pytest.mark.parametrize("qm", MODULATIONS)
def test_soft_symbols_within_stated_bounds(qm):
    if qm == 2:
        first, second = np.meshgrid(np.arange(-127, 128), np.arange(-127, 128))
        codes = np.stack([first.ravel(), second.ravel()], axis=1)
    else:
        rng = np.random.default_rng(qm)
        codes = np.concatenate([rng.integers(-127, 128, (20000, qm)),
                                rng.integers(-40, 41, (20000, qm))])
    mean_re, mean_im, variance = demap.soft_symbols(codes, qm)
    mean, spread = exact_moments(codes, qm)
    assert np.abs(mean_re - mean.real * 4096).max() <= 1
    assert np.abs(mean_im - mean.imag * 4096).max() <= 1
    assert np.abs(variance - spread * 16384).max() <= 8


@pytest.mark.parametrize("qm", MODULATIONS)
def test_soft_symbols_typical(qm):
    rng = np.random.default_rng(10 + qm)
    codes = rng.integers(-127, 128, (5000, qm))
    mean_re, mean_im, variance = demap.soft_symbols(codes, qm)
    mean, spread = exact_moments(codes, qm)
    assert np.sqrt(np.mean((mean_re - mean.real * 4096) ** 2)) < 0.5
    assert np.sqrt(np.mean((variance - spread * 16384) ** 2)) < 4


def test_erased_soft_symbol_is_unit_variance():
    for qm in MODULATIONS:
        mean_re, mean_im, variance = demap.soft_symbols(np.zeros((1, qm), dtype=np.int64), qm)
        assert (int(mean_re[0]), int(mean_im[0])) == (0, 0)
        assert abs(int(variance[0]) - 16384) <= 8


def test_delta_mean_and_clamp():
    for total, count in ((16384 * 300, 300), (5 * 12, 12), (123456789, 40000), (1, 45360)):
        mant, exp = demap.delta_ufloat(total, count)
        exact = max(total / 16384 / count, 2.0**-12)
        assert 32768 <= mant < 65536
        assert abs(mant * 2.0 ** (exp - 15) - exact) <= exact * 2.0**-15 + 2.0**-27
    assert demap.delta_ufloat(0, 12) == (32768, -12)


def test_delta_records_restart():
    table = demap.DeltaTable()
    table.update(1, 0, 0, 2, 16384 * 12, 12)
    assert table.entries[(1, 0)]["count"] == 12
    table.update(1, 0, 0, 3, 0, 12)
    assert table.entries[(1, 0)]["count"] == 24
    table.update(1, 0, 0, 3, 0, 12)
    assert table.entries[(1, 0)]["count"] == 12
    table.update(1, 0, 1, 5, 0, 12)
    assert table.entries[(1, 0)]["pass"] == 1 and table.entries[(1, 0)]["count"] == 12
