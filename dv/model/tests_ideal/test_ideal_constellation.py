# ----------------------------------------------------------------------------
# test_ideal_constellation.py : NR mapping, LLRs and soft symbols
# ----------------------------------------------------------------------------
import numpy as np
import pytest

from zm_ideal import constellation


@pytest.mark.parametrize("qm", constellation.BITS_PER_SYMBOL)
def test_unit_power_and_distinct_points(qm):
    points, _ = constellation.points(qm)
    assert np.mean(np.abs(points) ** 2) == pytest.approx(1.0, rel=1e-12)
    assert len(np.unique(np.round(points, 9))) == 2**qm


@pytest.mark.parametrize("qm,bits,value", [
    (2, [0, 0], (1 + 1j) / np.sqrt(2)),
    (2, [1, 0], (-1 + 1j) / np.sqrt(2)),
    (4, [0, 0, 0, 0], (1 + 1j) / np.sqrt(10)),
    (4, [0, 0, 1, 0], (3 + 1j) / np.sqrt(10)),
    (4, [1, 1, 1, 1], (-3 - 3j) / np.sqrt(10)),
    (6, [0, 0, 0, 0, 0, 0], (3 + 3j) / np.sqrt(42)),
    (6, [0, 0, 1, 0, 1, 0], (7 + 3j) / np.sqrt(42)),
    (8, [0] * 8, (5 + 5j) / np.sqrt(170)),
    (8, [0, 0, 1, 0, 1, 0, 1, 0], (15 + 5j) / np.sqrt(170)),
])
def test_ts38211_points(qm, bits, value):
    assert constellation.modulate(np.array(bits), qm)[0] == pytest.approx(value, abs=1e-12)


@pytest.mark.parametrize("qm", constellation.BITS_PER_SYMBOL)
def test_gray_neighbours(qm):
    points, bits = constellation.points(qm)
    step = 2 / constellation.scale(qm)
    for i, point in enumerate(points):
        near = np.abs(np.abs(points - point) - step) < 1e-9
        assert np.all(np.sum(bits[near] != bits[i], axis=1) == 1)


def test_qpsk_llr_closed_form():
    rng = np.random.default_rng(1)
    symbols = rng.standard_normal(100) + 1j * rng.standard_normal(100)
    nu = rng.uniform(0.1, 1.0, 100)
    llr = constellation.maxlog_llr(symbols, nu, 2).reshape(-1, 2)
    assert np.allclose(llr[:, 0], 2 * np.sqrt(2) * symbols.real / nu)
    assert np.allclose(llr[:, 1], 2 * np.sqrt(2) * symbols.imag / nu)


@pytest.mark.parametrize("qm", constellation.BITS_PER_SYMBOL)
def test_noiseless_decisions(qm):
    rng = np.random.default_rng(qm)
    bits = rng.integers(0, 2, 64 * qm)
    llr = constellation.maxlog_llr(constellation.modulate(bits, qm), np.full(64, 0.01), qm)
    assert np.array_equal(constellation.hard_bits(llr), bits)


def test_qpsk_soft_symbols_are_exact():
    rng = np.random.default_rng(2)
    symbols = rng.standard_normal(200) + 1j * rng.standard_normal(200)
    nu = rng.uniform(0.1, 2.0, 200)
    llr = constellation.maxlog_llr(symbols, nu, 2)
    mean, variance = constellation.soft_from_llr(llr, 2)
    exact_mean, exact_variance = constellation.soft_exact(symbols, nu, 2)
    assert np.allclose(mean, exact_mean, atol=1e-12)
    assert np.allclose(variance, exact_variance, atol=1e-12)


@pytest.mark.parametrize("qm", constellation.BITS_PER_SYMBOL)
def test_soft_symbol_limits(qm):
    llr = np.zeros(qm)
    mean, variance = constellation.soft_from_llr(llr, qm)
    assert abs(mean[0]) < 1e-12 and variance[0] == pytest.approx(1.0)
    bits = np.zeros(qm, dtype=int)
    mean, variance = constellation.soft_from_llr(np.full(qm, 80.0), qm)
    assert mean[0] == pytest.approx(constellation.modulate(bits, qm)[0])
    assert variance[0] < 1e-12
