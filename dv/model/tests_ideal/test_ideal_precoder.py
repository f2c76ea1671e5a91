# ----------------------------------------------------------------------------
# test_ideal_precoder.py : regularized ZF and the Neumann product form
# ----------------------------------------------------------------------------
import numpy as np
import pytest

from zm_ideal import precoder


def draw(rng, layers, antennas, stack=8):
    shape = (stack, layers, antennas)
    return np.sqrt(0.5) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


@pytest.mark.parametrize("factors", [1, 2, 3, 4])
def test_product_form_equals_truncated_series(factors):
    rng = np.random.default_rng(factors)
    matrix = precoder.regularized_matrix(draw(rng, 16, 64), 0.1)
    product, multiplies = precoder.neumann_product(matrix, factors)
    series = precoder.neumann_series(matrix, 2**factors - 1)
    assert multiplies == 2 * (factors - 1)
    assert np.max(np.abs(product - series)) <= 1e-12 * np.max(np.abs(series))


def test_neumann_converges_for_many_antennas_per_layer():
    rng = np.random.default_rng(5)
    matrix = precoder.regularized_matrix(draw(rng, 8, 256), 0.0)
    exact = np.linalg.inv(matrix)
    errors = [np.max(np.abs(precoder.neumann_product(matrix, p)[0] - exact)) for p in (1, 2, 3, 4)]
    assert all(later < earlier for earlier, later in zip(errors, errors[1:]))


def test_regularized_reaches_zf():
    rng = np.random.default_rng(6)
    channel = draw(rng, 16, 64)
    weights = precoder.regularized_zf(channel, 1e-12)
    pseudo = np.linalg.pinv(channel)
    assert np.max(np.abs(weights - pseudo)) < 1e-9 * np.max(np.abs(pseudo))

    powers = np.full(16, 1 / 16)
    snr = 1000.0
    rate = precoder.sum_rate(channel, precoder.normalize(weights, powers), snr)
    assert rate == pytest.approx(precoder.zf_sum_rate(channel, snr, powers), rel=1e-9)


def test_frobenius_normalization():
    rng = np.random.default_rng(7)
    channel = draw(rng, 8, 32)
    powers = rng.uniform(0.5, 2.0, 8)
    shaped = precoder.normalize(precoder.regularized_zf(channel, 0.5), powers)
    assert np.allclose(np.sum(np.abs(shaped) ** 2, axis=(-2, -1)), 1.0)


def test_neumann_fraction_grows_with_factors():
    rng = np.random.default_rng(8)
    fractions = [precoder.neumann_fraction(rng, 128, 8, 30.0, p, 20) for p in (1, 2, 3)]
    assert fractions[0] < fractions[1] < fractions[2] <= 1.0 + 1e-9
