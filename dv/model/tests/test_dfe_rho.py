# ============================================================================
# test_dfe_rho.py : feedback figures against double precision over Delta
# ============================================================================

import math

import numpy as np
import pytest

from test_dfe_feedback import feedback_case
from zm_ideal import ibdfe
from zm_model import dfe, inv, records

DELTA_EXPONENTS = range(0, 13)
GRANULES = 6
EXACT, NEUMANN = 0, 1

# worst layer within 1 dB
BOUND = 10.0**0.1 - 1


def value(u):
    return u[0] * 2.0 ** (u[1] - 15)


def delta_record(exponent):
    return (0x8000, -exponent)


# ----------------------------------------------------------------------------
# Channels
# ----------------------------------------------------------------------------
def gram_request(h, scales, mode):
    """Inverter request of G = 100 H^H H, 20 dB per antenna."""
    layers = h.shape[1]
    gram = h.conj().T @ h * 100.0
    exponent = math.ceil(math.log2(np.max(np.real(np.diag(gram))) / 32767))
    g = np.round(gram / 2.0**exponent)
    g[np.diag_indices(layers)] = np.real(np.diag(g))
    return {
        "num_layers": layers, "gram_exp": exponent + 15, "diag_mant": 0x8000, "diag_exp": 0,
        "layer_scale": list(scales), "inv_mode": mode, "neumann_factors": 4,
        "gram": [[(int(g[p, q].real), int(g[p, q].imag)) for q in range(layers)]
                 for p in range(layers)],
    }


def gram_value(request):
    layers = request["num_layers"]
    g = np.array([[complex(*request["gram"][p][q]) for q in range(layers)]
                  for p in range(layers)])
    upper = np.triu(g, 1)
    return (upper + upper.conj().T + np.diag(np.real(np.diag(g)))) * \
        2.0 ** (request["gram_exp"] - 15)


def shared_channel(rng):
    """Two layers on one channel of 8 antennas."""
    h = rng.normal(size=(8, 1)) + 1j * rng.normal(size=(8, 1))
    return np.repeat(h, 2, axis=1)


def random_channel(rng):
    """Eight layers on 32 antennas."""
    return rng.normal(size=(32, 8)) + 1j * rng.normal(size=(32, 8))


CHANNELS = {"shared": shared_channel, "random": random_channel}


# ----------------------------------------------------------------------------
# Figures of one job
# ----------------------------------------------------------------------------
def job(channel, exponent, mode, seed):
    """Layer 0 at Delta = 2^-exponent, the others at Delta = 1."""
    rng = np.random.default_rng(seed)
    channels = [CHANNELS[channel](rng) for _ in range(GRANULES)]
    layers = channels[0].shape[1]
    scales = [dfe.layer_scale(delta_record(exponent))] + [dfe.SCALE_ONE] * (layers - 1)
    requests = [gram_request(h, scales, mode) for h in channels]
    results = [inv.invert(request, layers, 0x0010, (0x8000, -8)) for request in requests]
    delta = (np.array(scales) * 2.0**-15) ** 2
    x = np.array([ibdfe.inverse(gram_value(request), delta) for request in requests])
    return {"layers": layers, "scales": scales, "results": results, "delta": delta, "x": x}


def relative_errors(case):
    """Worst relative error of each figure over the granules and layers."""
    layers, delta, x = case["layers"], case["delta"], case["x"]
    s = np.sqrt(delta)
    errors = {}
    for waveform in (0, 1):
        desc = records.UplinkDescriptor(num_layers=layers, waveform=waveform, granule=4,
                                        prb_count=2)
        statistics = dfe.feedback_statistics(desc, case["results"], case["scales"], layers)
        gain = ibdfe.normalization(x, per_re=not waveform)
        weight = 1 / ibdfe.error_variance_re(x, delta)
        if waveform:
            weight = np.broadcast_to(1 / ibdfe.error_variance_block(x, delta), weight.shape)
        seen_gain = np.array([[value(c) for c in row] for row in statistics["gains"]])
        seen_weight = np.array([[value(w) for w in row] for row in statistics["weights"]])
        errors[f"gain {waveform}"] = np.max(np.abs(seen_gain * gain / s - 1))
        errors[f"weight {waveform}"] = np.max(np.abs(seen_weight / weight - 1))
        if waveform:
            kappa = np.array(statistics["kappa"][:layers]) / 4096
            errors["kappa"] = np.max(np.abs(kappa * gain[0] - 1))
    return errors


# ----------------------------------------------------------------------------
# Sweep
# ----------------------------------------------------------------------------
# shared-channel points that miss the bound with the formats of this version
GAIN_MISSED = {(EXACT, 11), (EXACT, 12), (NEUMANN, 10), (NEUMANN, 11), (NEUMANN, 12)}
KAPPA_MISSED = {(mode, exponent) for mode in (EXACT, NEUMANN) for exponent in range(4, 13)}

GAIN_REASON = "1 - X_pp is formed from the 16-bit X_pp of zm_inv"
KAPPA_REASON = "kappa saturates at 32,767 (8.0) below g_p = 1/8"


def sweep_cases(missed, reason):
    for channel in CHANNELS:
        for mode in (EXACT, NEUMANN):
            for exponent in DELTA_EXPONENTS:
                marks = []
                if channel == "shared" and (mode, exponent) in missed:
                    marks = [pytest.mark.xfail(strict=True, reason=reason)]
                name = f"{channel}-{'neumann' if mode else 'exact'}-{exponent}"
                yield pytest.param(channel, mode, exponent, marks=marks, id=name)


@pytest.mark.parametrize("channel, mode, exponent",
                         list(sweep_cases(GAIN_MISSED, GAIN_REASON)))
def test_gains_and_weights_over_delta(channel, mode, exponent):
    errors = relative_errors(job(channel, exponent, mode, 41 + exponent + 100 * mode))
    del errors["kappa"]
    assert all(np.isfinite(list(errors.values())))
    assert max(errors.values()) <= BOUND, errors


@pytest.mark.parametrize("channel, mode, exponent",
                         list(sweep_cases(KAPPA_MISSED, KAPPA_REASON)))
def test_kappa_over_delta(channel, mode, exponent):
    errors = relative_errors(job(channel, exponent, mode, 41 + exponent + 100 * mode))
    assert errors["kappa"] <= BOUND, errors


@pytest.mark.xfail(strict=True, reason="X_pp rounds to 1.0, so the gain saturates and the "
                   "weight is zero")
@pytest.mark.parametrize("mode", [EXACT, NEUMANN])
def test_gain_of_a_layer_whose_x_pp_rounds_to_one(mode):
    """Third draw of seed 26 of the feedback equalizer test, 1 - X_pp = 2.44e-4."""
    rng = np.random.default_rng(26)
    case = [feedback_case(rng, 8, 1, True) for _ in range(3)][2]
    request = dict(case["request"], inv_mode=mode, neumann_factors=4)
    result = inv.invert(request, 8, 0x0010, (0x8000, -8))
    desc = records.UplinkDescriptor(num_layers=8, waveform=0, granule=4, prb_count=1)
    statistics = dfe.feedback_statistics(desc, [result], case["scales"], 8)
    delta = (np.array(case["scales"]) * 2.0**-15) ** 2
    x = ibdfe.inverse(gram_value(request), delta)
    gain = value(statistics["gains"][0][0]) * (1 - np.real(x[0, 0])) / math.sqrt(delta[0])
    assert statistics["weights"][0][0] != dfe.ZERO
    assert abs(gain - 1) <= BOUND
