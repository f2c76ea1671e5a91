# ============================================================================
# test_dfe.py : equalizer model against double precision
# ============================================================================

import math

import numpy as np
import pytest
import scipy.linalg

from zm_model import dfe, inv, records


def value(u):
    return u[0] * 2.0 ** (u[1] - 15)


# ----------------------------------------------------------------------------
# Scalar helpers
# ----------------------------------------------------------------------------
def test_fmul_and_ufl():
    rng = np.random.default_rng(1)
    for _ in range(2000):
        a = (int(rng.integers(1 << 15, 1 << 16)), int(rng.integers(-60, 60)))
        b = (int(rng.integers(1 << 15, 1 << 16)), int(rng.integers(-60, 60)))
        product = dfe.fmul(a, b)
        assert product[0] >> 15 == 1
        assert abs(value(product) / (value(a) * value(b)) - 1) <= 2.0**-16
        number = int(rng.integers(1, 1 << 50))
        converted = dfe.ufl(number, 20)
        assert abs(value(converted) / (number * 2.0**-20) - 1) <= 2.0**-16
    assert dfe.fmul((0, 3), (0x8000, 0)) == (0, 0)
    assert dfe.fmul((0xFFFF, 100), (0xFFFF, 100)) == (0xFFFF, 127)
    assert dfe.fmul((0x8000, -100), (0x8000, -100)) == (0, 0)


def test_fix():
    assert dfe.fix((0x8000, 0), 12) == 4096
    assert dfe.fix((0x8000, 0), 14) == 16384
    assert dfe.fix((0xFFFF, 127), 12) == 32767
    assert dfe.fix((0xC000, -20), 12) == 0


def log_error():
    """Largest error of 256 e + LOG[m bits 14:9] against 256 log2(m 2^(e - 15))."""
    mant = np.arange(1 << 15, 1 << 16)
    table = np.array(dfe.log_table())
    coded = table[(mant >> 9) & 0x3F]
    return np.max(np.abs(coded - 256 * np.log2(mant / 2.0**15)))


def test_log_table_error():
    assert log_error() <= 256 * math.log2(1 + 1 / 128) + 0.5


@pytest.mark.xfail(strict=True, reason="the table error reaches 3.37 units at the top of a "
                   "segment, above the 3 units that the zm_dfe specification states")
def test_log_table_stated_bound():
    assert log_error() <= 3


# ----------------------------------------------------------------------------
# Gains, weights and job figures
# ----------------------------------------------------------------------------
def random_inverse(rng, layers, identical=False):
    h = rng.normal(size=(4 * layers, layers)) + 1j * rng.normal(size=(4 * layers, layers))
    if identical:
        h[:, 1] = h[:, 0]
    gram = h.conj().T @ h * 100.0
    peak = np.max(np.real(np.diag(gram)))
    exponent = math.ceil(math.log2(peak / 32767))
    g = np.round(gram / 2.0**exponent)
    request = {
        "num_layers": layers, "gram_exp": exponent + 15, "diag_mant": 0x8000, "diag_exp": 0,
        "layer_scale": [0x8000] * layers,
        "gram": [[(int(g[p, q].real), int(g[p, q].imag)) for q in range(layers)]
                 for p in range(layers)],
    }
    exact = scipy.linalg.inv(g * 2.0**exponent + np.eye(layers))
    return inv.invert(request, layers, 0x0010, (0x8000, -8)), exact


def test_row_figures():
    for diag in [(0x8000, -14), (0xC000, -1), (0x8001, -1), (0xFFF0, -1), (0x9000, -20)]:
        x = value(diag)
        figures = dfe.row_figures(diag)
        assert abs(value(figures["kr"]) * (1 - x) - 1) <= 2.0**-13
        assert abs(value(figures["wr"]) * x / (1 - x) - 1) <= 2.0**-13
        assert abs(figures["d"] * 2.0**-31 - (1 - x)) <= 2.0**-31


@pytest.mark.parametrize("waveform", [0, 1])
@pytest.mark.parametrize("identical", [False, True])
def test_job_figures(waveform, identical):
    rng = np.random.default_rng(3 + waveform)
    layers = 8
    results = [random_inverse(rng, layers, identical)[0] for _ in range(6)]
    desc = records.UplinkDescriptor(num_layers=layers, waveform=waveform, granule=4,
                                    prb_count=2)
    statistics = dfe.job_statistics(desc, results, layers)
    diag = np.array([[value(result["diag"][p]) for p in range(layers)] for result in results])
    nu = np.mean(diag / (1 - diag), axis=0)
    for p in range(layers):
        assert abs(statistics["gamma"][p] - 16384) <= 16
        kappa = dfe.kappa_value(statistics["kappa"][p])
        assert abs(kappa * np.mean(1 - diag[:, p]) - 1) <= 2.0**-10
        assert abs(statistics["sinr_log2"][p] - 256 * math.log2(1 / nu[p])) <= 4


@pytest.mark.parametrize("waveform", [0, 1])
def test_equalizer_against_double(waveform):
    rng = np.random.default_rng(7 + waveform)
    layers = 8
    result, _ = random_inverse(rng, layers)
    desc = records.UplinkDescriptor(num_layers=layers, waveform=waveform, granule=4,
                                    prb_count=1)
    statistics = dfe.job_statistics(desc, [result] * 3, layers)
    m = rng.integers(-32768, 32768, (2, 12, layers))
    exp_mf = rng.integers(-6, 4, 12)
    out = dfe.equalize(desc, [result] * 3, statistics, m[0], m[1], exp_mf)

    x = inv_matrix(result, layers)
    gain = np.array([value(g) for g in statistics["gains"][0]])
    mf = (m[0] + 1j * m[1]) * 2.0 ** (exp_mf[:, None] - 15)
    exact = (mf @ x.T) * gain[None, :] * 4096
    seen = out["re"] + 1j * out["im"]
    tolerance = 2.0 + 2.0**-13 * np.abs(exact).max()
    assert np.all(np.abs(seen.real - np.clip(exact.real, -32768, 32767)) <= tolerance)
    assert np.all(np.abs(seen.imag - np.clip(exact.imag, -32768, 32767)) <= tolerance)


def inv_matrix(result, layers):
    return np.array([[inv.delivered_value(result, p, q) for q in range(layers)]
                     for p in range(layers)])
