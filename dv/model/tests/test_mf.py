# ============================================================================
# test_mf.py : matched filter model against double precision
# ============================================================================

import numpy as np
import pytest

from zm_model import mf


def random_prb(rng, antennas, layers, level, exponent_range):
    c = rng.integers(-level, level + 1, (2, 12, antennas, layers))
    y = rng.integers(-level, level + 1, (2, 12, antennas))
    exponents = rng.integers(exponent_range[0], exponent_range[1] + 1, antennas)
    return c, y, exponents


def check_bound(c, y, exponents, exp_c):
    c_re, c_im = c
    y_re, y_im = y
    antennas = c_re.shape[1]
    sum_re, sum_im, e_max = mf.prb_sums(c_re, c_im, y_re, y_im, exponents)
    m_re, m_im, exp_mf = mf.normalize(sum_re, sum_im, np.full(12, e_max + exp_c))

    exact = np.einsum("kal,ka->kl", (c_re - 1j * c_im) * 2.0 ** (exp_c - 15),
                      (y_re + 1j * y_im) * 2.0 ** exponents[None, :])
    for re in range(12):
        k = exp_mf[re] - 7 - exp_c - e_max
        scaled = exact[re] / 2.0 ** (exp_mf[re] - 15)
        bound = (0.5 if k > 0 else 0.0) + 2.0**-k * antennas / 2
        expect_re = np.clip(scaled.real, -32768, 32767)
        expect_im = np.clip(scaled.imag, -32768, 32767)
        assert np.all(np.abs(m_re[re] - expect_re) <= bound)
        assert np.all(np.abs(m_im[re] - expect_im) <= bound)
        peak = max(np.abs(m_re[re]).max(), np.abs(m_im[re]).max())
        if np.any(sum_re[re]) or np.any(sum_im[re]):
            assert 16384 <= peak <= 32768


@pytest.mark.parametrize("antennas,layers", [(64, 16), (32, 8)])
@pytest.mark.parametrize("level", [32767, 3000, 40])
def test_bound_and_normalization(antennas, layers, level):
    rng = np.random.default_rng(level + antennas)
    for _ in range(5):
        c, y, exponents = random_prb(rng, antennas, layers, level, (0, 15))
        check_bound(c, y, exponents, int(rng.integers(-20, 10)))


def test_full_scale_and_equal_exponents():
    antennas, layers = 64, 16
    c = np.full((2, 12, antennas, layers), -32768)
    y = np.full((2, 12, antennas), -32768)
    check_bound(c, y, np.zeros(antennas, dtype=np.int64), 0)
    check_bound(c, y, np.full(antennas, 15, dtype=np.int64), 0)


def test_zero_re_and_silent_antenna():
    rng = np.random.default_rng(5)
    c, y, exponents = random_prb(rng, 32, 8, 20000, (0, 4))
    y[:, 3] = 0
    y[:, :, 7] = 0
    check_bound(c, y, exponents, 0)
    sum_re, sum_im, e_max = mf.prb_sums(c[0], c[1], y[0], y[1], exponents)
    m_re, m_im, exp_mf = mf.normalize(sum_re, sum_im, np.full(12, e_max))
    assert not np.any(m_re[3]) and not np.any(m_im[3])
    assert exp_mf[3] == -15 + 7 + e_max


def test_job_granules():
    rng = np.random.default_rng(9)
    granules = 6
    c = rng.integers(-30000, 30000, (2, granules, 32, 8))
    y = rng.integers(-30000, 30000, (2, 24, 32))
    exponents = rng.integers(0, 3, (2, 32))
    m_re, _, exp_mf = mf.matched_filter(c[0], c[1], 3, y[0], y[1], exponents, 4, 12 * 40)
    for prb in range(2):
        for re in range(12):
            n = 12 * prb + re
            row_c = c[:, n // 4]
            sums = mf.prb_sums(row_c[0][None], row_c[1][None], y[0][n][None], y[1][n][None],
                               exponents[prb])
            single = mf.normalize(sums[0], sums[1], np.array([sums[2] + 3]))
            assert np.array_equal(single[0][0], m_re[n])
            assert single[2][0] == exp_mf[n]
