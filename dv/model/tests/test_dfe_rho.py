# ============================================================================
# test_dfe_rho.py : feedback figures against double precision over Delta
# ============================================================================

import math

import numpy as np
import pytest

import feedback_bound
from test_dfe_feedback import feedback_case, gap_reference
from zm_ideal import ibdfe
from zm_model import dfe, inv, records

DELTA_EXPONENTS = range(0, 13)
GRANULES = 6
EXACT, NEUMANN = 0, 1

BOUND = feedback_bound.BOUND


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


def shared_gap_channel(rng):
    """Two layers on one channel of 8 antennas, layer 1 20 dB below layer 0."""
    return shared_channel(rng) * np.array([1.0, 0.1])


def random_channel(rng):
    """Eight layers on 32 antennas."""
    return rng.normal(size=(32, 8)) + 1j * rng.normal(size=(32, 8))


CHANNELS = {"shared": shared_channel, "random": random_channel, "shared-both": shared_channel,
            "shared-gap": shared_gap_channel}
# layers at the swept Delta, layer 0 alone unless listed
LOWERED = {"shared-both": 2}


# ----------------------------------------------------------------------------
# Figures of one job
# ----------------------------------------------------------------------------
def job(channel, exponent, mode, seed):
    """The first LOWERED[channel] layers at Delta = 2^-exponent, the others at Delta = 1."""
    rng = np.random.default_rng(seed)
    channels = [CHANNELS[channel](rng) for _ in range(GRANULES)]
    layers = channels[0].shape[1]
    lowered = LOWERED.get(channel, 1)
    scales = [dfe.layer_scale(delta_record(exponent))] * lowered + \
        [dfe.SCALE_ONE] * (layers - lowered)
    requests = [gram_request(h, scales, mode) for h in channels]
    results = [inv.invert(request, layers, 0x0010, (0x8000, -8)) for request in requests]
    return {"layers": layers, "scales": scales, "requests": requests, "results": results}


def relative_errors(case):
    """Worst relative error of each figure over the granules and layers."""
    layers = case["layers"]
    errors = {}
    for waveform in (0, 1):
        desc = records.UplinkDescriptor(num_layers=layers, waveform=waveform, granule=4,
                                        prb_count=2)
        statistics = dfe.feedback_statistics(desc, case["results"], case["requests"],
                                             case["scales"], layers)
        figures = feedback_bound.pass_errors(desc, case["requests"], statistics, layers)
        errors[f"gain {waveform}"] = np.max(figures["gain"])
        errors[f"weight {waveform}"] = np.max(figures["weight"])
        errors["kappa"] = np.max(figures["kappa"])
    return errors


# ----------------------------------------------------------------------------
# Sweep
# ----------------------------------------------------------------------------
# points that miss the bound, where the gap on the delivered X is not 1 - X_pp of the exact inverse
ENTRY_REASON = ("the gap (S X S G)_pp on the delivered X differs from 1 - X_pp of the exact "
                "inverse by (S E S G)_pp, the entry error E of zm_inv times a cancellation ratio "
                "near 2 G_pp + 1 on a shared channel")
GAP_REASON = ("the gap of the weak layer near 0.02 carries the entry error of zm_inv times a "
              "cancellation ratio near 2 G_pp + 1, and the rounded Gram is not positive "
              "definite in some granules")
BOTH_MODES = (EXACT, NEUMANN)

GAIN_MISSED = {("shared", EXACT, 10): ENTRY_REASON}
GAIN_MISSED.update({("shared", NEUMANN, exponent): ENTRY_REASON for exponent in (1, 6, 12)})
GAIN_MISSED.update({("shared-gap", EXACT, exponent): GAP_REASON for exponent in (0, 1)})
GAIN_MISSED.update({("shared-gap", NEUMANN, exponent): GAP_REASON for exponent in range(0, 4)})
KAPPA_MISSED = {("shared-gap", NEUMANN, 1): GAP_REASON}


def sweep_cases(missed):
    for channel in CHANNELS:
        for mode in BOTH_MODES:
            for exponent in DELTA_EXPONENTS:
                marks = []
                reason = missed.get((channel, mode, exponent))
                if reason:
                    marks = [pytest.mark.xfail(strict=True, reason=reason)]
                name = f"{channel}-{'neumann' if mode else 'exact'}-{exponent}"
                yield pytest.param(channel, mode, exponent, marks=marks, id=name)


@pytest.mark.parametrize("channel, mode, exponent",
                         list(sweep_cases(GAIN_MISSED)))
def test_gains_and_weights_over_delta(channel, mode, exponent):
    errors = relative_errors(job(channel, exponent, mode, 41 + exponent + 100 * mode))
    del errors["kappa"]
    assert all(np.isfinite(list(errors.values())))
    assert max(errors.values()) <= BOUND, errors


@pytest.mark.parametrize("channel, mode, exponent",
                         list(sweep_cases(KAPPA_MISSED)))
def test_kappa_over_delta(channel, mode, exponent):
    errors = relative_errors(job(channel, exponent, mode, 41 + exponent + 100 * mode))
    assert errors["kappa"] <= BOUND, errors


@pytest.mark.parametrize("channel, mode, exponent", list(sweep_cases({})))
def test_gap_within_its_bound_over_delta(channel, mode, exponent):
    """The gap against (S X S G)_pp of the delivered X, Algorithm Specification, section 9."""
    case = job(channel, exponent, mode, 41 + exponent + 100 * mode)
    layers, scales = case["layers"], case["scales"]
    for request, result in zip(case["requests"], case["results"]):
        z, bound = gap_reference(request, result, scales, layers)
        sums, clamped = dfe.gap_sums(request, result, scales, layers)
        rows = dfe.feedback_rows(request, result, scales, layers)
        for p in range(layers):
            if sums[p] > 0 and not clamped[p]:
                assert abs(value(rows[p]["gz"]) - z[p]) <= bound[p], (p, z[p])
            else:
                assert rows[p]["gq"] == rows[p]["d"]


@pytest.mark.xfail(strict=True, reason="the weight is not zero, but the gain is 44% from that "
                   "of the exact inverse, from the entry error of zm_inv on two layers that "
                   "share one channel")
@pytest.mark.parametrize("mode", [EXACT, NEUMANN])
def test_gain_of_a_layer_whose_x_pp_rounds_to_one(mode):
    """Third draw of seed 26 of the feedback equalizer test, 1 - X_pp = 2.44e-4."""
    rng = np.random.default_rng(26)
    case = [feedback_case(rng, 8, 1, True) for _ in range(3)][2]
    request = dict(case["request"], inv_mode=mode, neumann_factors=4)
    result = inv.invert(request, 8, 0x0010, (0x8000, -8))
    desc = records.UplinkDescriptor(num_layers=8, waveform=0, granule=4, prb_count=1)
    statistics = dfe.feedback_statistics(desc, [result], [request], case["scales"], 8)
    delta = (np.array(case["scales"]) * 2.0**-15) ** 2
    x = ibdfe.inverse(gram_value(request), delta)
    gain = value(statistics["gains"][0][0]) * (1 - np.real(x[0, 0])) / math.sqrt(delta[0])
    assert statistics["weights"][0][0] != dfe.ZERO
    assert abs(gain - 1) <= BOUND
