# ============================================================================
# test_gram.py : Gram model against double precision
# ============================================================================

import numpy as np
import pytest

from zm_model import gram


def random_case(rng, antennas, spread):
    h = np.round(rng.normal(0, spread, (2, antennas, 16))).clip(-32768, 32767).astype(np.int64)
    mant = rng.integers(32768, 65536, antennas)
    exp = rng.integers(-6, 4, antennas)
    return h[0], h[1], [(int(m), int(e)) for m, e in zip(mant, exp)]


def check_bound(h_re, h_im, variances, num_layers, num_layer, chan_exp, downlink):
    antennas = h_re.shape[0]
    if downlink:
        g_re, g_im, exp_g, _, _ = gram.granule_gram(h_re, h_im, num_layers, num_layer, chan_exp)
        inverse = np.ones(antennas)
    else:
        weights, e_max = gram.antenna_weights(variances)
        g_re, g_im, exp_g, c_re, c_im = gram.granule_gram(h_re, h_im, num_layers, num_layer,
                                                          chan_exp, weights, e_max)
        inverse = np.array([0.0 if m == 0 else 1 / (m * 2.0 ** (e - 15)) for m, e in variances])

    layers = min(num_layers, num_layer)
    h = (h_re + 1j * h_im)[:, :num_layer].astype(complex)
    h[:, layers:] = 0
    exact = (h.conj() * inverse[:, None]).T @ h
    if downlink:
        exact = exact.conj()
    exact *= 2.0 ** (2 * chan_exp)
    scaled = exact / 2.0 ** (exp_g - 15)

    peak = int(np.max(np.diagonal(g_re)))
    if np.any(h[:, :layers]):
        assert 16384 <= peak <= 32767
    k = exp_g - (2 * chan_exp + (22 if downlink else 23 + e_max))
    if downlink:
        term = np.full(num_layer, antennas / 2 * 2.0**-k)
    else:
        term = 2.0**-k * np.sum(3 / 256 * (np.abs(h.real) + np.abs(h.imag)) + 0.5, axis=0)
    bound = term[None, :] + (0.5 if k > 0 else 0.0)
    for part, value in ((g_re, scaled.real), (g_im, scaled.imag)):
        error = np.abs(part - np.clip(value, -32768, 32767))
        upper = np.triu(np.ones_like(error, dtype=bool))
        assert np.all(error[upper] <= bound.repeat(num_layer, 0)[upper] + 1e-9)
    assert not np.any(np.diagonal(g_im))


@pytest.mark.parametrize("antennas,num_layer", [(64, 16), (32, 8)])
@pytest.mark.parametrize("downlink", [False, True])
def test_random_granules(antennas, num_layer, downlink):
    rng = np.random.default_rng(antennas + downlink)
    for trial in range(30):
        spread = [30, 800, 6000, 20000][trial % 4]
        h_re, h_im, variances = random_case(rng, antennas, spread)
        num_layers = [num_layer, num_layer // 2, 1][trial % 3]
        check_bound(h_re, h_im, variances, num_layers, num_layer, int(rng.integers(-6, 6)),
                    downlink)


def test_special_antennas():
    rng = np.random.default_rng(9)
    h_re, h_im, variances = random_case(rng, 64, 3000)
    h_re[3] = h_im[3] = 0
    h_re[5] = 32767
    h_im[5] = -32768
    variances[7] = (0, 0)
    variances[9] = (0xFFFF, 127)
    h_re[:, 4] = h_re[:, 2]
    h_im[:, 4] = h_im[:, 2]
    check_bound(h_re, h_im, variances, 16, 16, 0, False)
    check_bound(h_re, h_im, variances, 16, 16, 0, True)


def test_weights():
    weights, e_max = gram.antenna_weights([(0, 0), (0x8000, 0), (0x8000, 2), (0x8000, -20)])
    assert e_max == 20
    assert weights[0] == 0 and weights[1] == 0 and weights[2] == 0
    assert weights[3] == 16384
    weights, e_max = gram.antenna_weights([(0, 3), (0, -3)])
    assert e_max == -128 and not weights.any()


def test_store_scale():
    rng = np.random.default_rng(2)
    h_re, h_im, variances = random_case(rng, 64, 5000)
    weights, e_max = gram.antenna_weights(variances)
    _, _, _, c_re, c_im = gram.granule_gram(h_re, h_im, 16, 16, -2, weights, e_max)
    exp_c = gram.store_exponent(e_max, -2)
    inverse = np.array([1 / (m * 2.0 ** (e - 15)) for m, e in variances])
    exact = (h_re + 1j * h_im) * 2.0**-2 * inverse[:, None] / 2.0 ** (exp_c - 15)
    assert np.abs(c_re - exact.real).max() <= 1.5
    assert np.abs(c_im - exact.imag).max() <= 1.5
