# ============================================================================
# test_dfe_feedback.py : feedback gains and equalizer against double precision
# ============================================================================

import math

import numpy as np
import pytest
import scipy.linalg

from zm_model import dfe, inv, records

DELTA_MIN = (0x8000, -12)
DELTA_ONE = (0x8000, 0)


def value(u):
    return u[0] * 2.0 ** (u[1] - 15)


def scale_value(scale):
    return scale * 2.0**-15


def delta_record(delta):
    """Delta as zm_demap writes it, normalized and clamped to 2^-12."""
    exp = math.floor(math.log2(delta))
    mant = round(delta * 2.0 ** (15 - exp))
    if mant == 1 << 16:
        mant, exp = 1 << 15, exp + 1
    if exp < -12:
        return DELTA_MIN
    return mant, exp


# ----------------------------------------------------------------------------
# Layer scales
# ----------------------------------------------------------------------------
def test_layer_scale_limits():
    assert dfe.layer_scale(DELTA_MIN) == 512
    assert dfe.layer_scale(DELTA_ONE) == 0x8000
    assert dfe.layer_scale((0xFFFF, 0)) == 0x8000
    assert dfe.layer_scale((0xFFFF, -1)) == 32767
    assert dfe.layer_scales([DELTA_MIN, (0xC000, -3)], 2, 8)[2:] == [0x8000] * 6


def test_layer_scale_against_double():
    """Within zm_rsqrt's 0.835 LSB, the rounding of fmul and that of fix."""
    rng = np.random.default_rng(11)
    for _ in range(4000):
        delta = value(delta_record(2.0 ** rng.uniform(-12, 0)))
        scale = dfe.layer_scale(delta_record(delta))
        exact = math.sqrt(delta) * 2**15
        assert 512 <= scale <= 32767
        assert abs(scale - exact) <= 0.5 + exact * (0.835 * 2.0**-15 + 2.0**-16)


# ----------------------------------------------------------------------------
# Gains and weights
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("scale", [512, 4321, 23170, 32767, 0x8000])
def test_feedback_row_figures(scale):
    delta = scale_value(scale) ** 2
    for diag in [(0x8000, -14), (0xC000, -1), (0x8001, -1), (0xFFF0, -1), (0x9000, -20),
                 (0xA000, -7)]:
        x = value(diag)
        figures = dfe.feedback_row_figures(diag, scale)
        assert value(figures["su"]) == scale_value(scale)
        assert abs(value(figures["dl"]) / delta - 1) <= 2.0**-16
        assert abs(value(figures["cr"]) * (1 - x) / scale_value(scale) - 1) <= 2.0**-12
        assert abs(value(figures["vr"]) * delta * x / (1 - x) - 1) <= 2.0**-12


def random_request(rng, layers, scales, identical=False):
    h = rng.normal(size=(4 * layers, layers)) + 1j * rng.normal(size=(4 * layers, layers))
    if identical:
        h[:, 1] = h[:, 0]
    gram = h.conj().T @ h * 100.0
    peak = np.max(np.real(np.diag(gram)))
    exponent = math.ceil(math.log2(peak / 32767))
    g = np.round(gram / 2.0**exponent)
    g[np.diag_indices(layers)] = np.real(np.diag(g))
    return {
        "num_layers": layers, "gram_exp": exponent + 15, "diag_mant": 0x8000, "diag_exp": 0,
        "layer_scale": list(scales),
        "gram": [[(int(g[p, q].real), int(g[p, q].imag)) for q in range(layers)]
                 for p in range(layers)],
    }


def gram_value(request, layers):
    g = np.array([[complex(*request["gram"][p][q]) for q in range(layers)]
                  for p in range(layers)])
    upper = np.triu(g, 1)
    return (upper + upper.conj().T + np.diag(np.real(np.diag(g)))) * \
        2.0 ** (request["gram_exp"] - 15)


def inverse_value(result, layers):
    return np.array([[inv.delivered_value(result, p, q) for q in range(layers)]
                     for p in range(layers)])


def pass_scales(rng, layers):
    """One layer at Delta = 2^-12, one at Delta = 1 and the rest in between."""
    scales = [dfe.layer_scale(delta_record(2.0 ** rng.uniform(-12, 0))) for _ in range(layers)]
    scales[0] = dfe.layer_scale(DELTA_MIN)
    scales[1] = dfe.layer_scale(DELTA_ONE)
    return scales


def invert(request, layers):
    return inv.invert(request, layers, 0x0010, (0x8000, -8))


def gap_reference(request, result, scales, layers):
    """Z_p = (S X S G)_pp on the delivered X and G, and its bound.

    Zlarin-MIMO Algorithm Specification, section 9, with the cancellation
    ratio c_p of the terms.
    """
    x = inverse_value(result, layers)
    g = gram_value(request, layers)
    s = np.array([scale_value(v) for v in scales[:layers]])
    terms = s[:, None] * s[None, :] * np.real(x * np.conj(g))
    z = terms.sum(axis=1)
    ratio = np.abs(terms).sum(axis=1) / np.abs(z)
    bound = 2.0**-15 * (ratio + 1.01) * np.abs(z) + layers * s * 2.0**-33
    return z, bound


@pytest.mark.parametrize("identical", [False, True])
def test_feedback_gap_within_its_bound(identical):
    rng = np.random.default_rng(19 + identical)
    layers = 8
    formed = 0
    for _ in range(40):
        scales = pass_scales(rng, layers)
        request = random_request(rng, layers, scales, identical)
        result = invert(request, layers)
        z, bound = gap_reference(request, result, scales, layers)
        sums, clamped = dfe.gap_sums(request, result, scales, layers)
        for p in range(layers):
            row = dfe.feedback_rows(request, result, scales, layers)[p]
            if sums[p] > 0 and not clamped[p]:
                formed += 1
                assert abs(value(row["gz"]) - z[p]) <= bound[p]
                assert row["gq"] == min(math.floor(value(row["gz"]) * 2**31), 2**31)
            else:
                assert row["gz"] == dfe.ufl(row["d"], 31) and row["gq"] == row["d"]
    assert formed >= 300


def test_feedback_gap_of_a_layer_whose_x_pp_rounds_to_one():
    """The third draw of seed 26 keeps a finite gain and a non-zero weight."""
    rng = np.random.default_rng(26)
    case = [feedback_case(rng, 8, 1, True) for _ in range(3)][2]
    assert value(case["result"]["diag"][0]) == 1.0
    row = dfe.feedback_rows(case["request"], case["result"], case["scales"], 8)[0]
    z, bound = gap_reference(case["request"], case["result"], case["scales"], 8)
    assert row["gz"] != dfe.ZERO and row["vr"] != dfe.ZERO and row["cr"] != dfe.SATURATED
    assert abs(value(row["gz"]) - z[0]) <= bound[0]


@pytest.mark.parametrize("waveform", [0, 1])
@pytest.mark.parametrize("identical", [False, True])
def test_feedback_job_figures(waveform, identical):
    """Job figures against the gap Z_p of the delivered X, within its bound and the rounding."""
    rng = np.random.default_rng(13 + waveform + 2 * identical)
    layers = 8
    scales = pass_scales(rng, layers)
    requests = [random_request(rng, layers, scales, identical) for _ in range(6)]
    results = [invert(request, layers) for request in requests]
    desc = records.UplinkDescriptor(num_layers=layers, waveform=waveform, granule=4,
                                    prb_count=2)
    statistics = dfe.feedback_statistics(desc, results, requests, scales, layers)
    diag = np.array([[value(result["diag"][p]) for p in range(layers)] for result in results])
    gaps = [gap_reference(request, result, scales, layers)
            for request, result in zip(requests, results)]
    z = np.array([gap[0] for gap in gaps])
    error = np.max([gap[1] / gap[0] for gap in gaps], axis=0)
    g = np.mean(z, axis=0)
    for p in range(layers):
        s = scale_value(scales[p])
        delta = s * s
        nu = np.mean(delta * diag[:, p] / z[:, p])
        limit = error[p] + 2.0**-12
        assert abs(statistics["gamma"][p] - 16384) <= 16
        assert abs(dfe.kappa_value(statistics["kappa"][p]) * g[p] - 1) <= limit + 2.0**-12
        assert abs(value(statistics["cj"][p]) * g[p] / s - 1) <= limit
        assert abs(value(statistics["vj"][p]) * nu - 1) <= limit
        assert abs(statistics["sinr_log2"][p] - 256 * math.log2(1 / nu)) <= \
            4 + 256 * math.log2(1 + limit)
    if waveform:
        assert statistics["gains"][3] == statistics["cj"]
        assert statistics["weights"][5] == statistics["vj"]
    else:
        row = dfe.feedback_rows(requests[2], results[2], scales, layers)[0]
        assert statistics["gains"][2][0] == row["cr"]
        assert statistics["weights"][2][0] == row["vr"]


def test_unit_scales_stay_within_the_gap_bound_of_first_pass_figures():
    """At s_p = 1 the gap replaces 1 - X_pp, so the figures move by the gap's error only."""
    rng = np.random.default_rng(17)
    layers = 8
    requests = [random_request(rng, layers, [0x8000] * layers) for _ in range(4)]
    results = [invert(request, layers) for request in requests]
    desc = records.UplinkDescriptor(num_layers=layers, waveform=1, granule=4, prb_count=1)
    first = dfe.job_statistics(desc, results, layers)
    feedback = dfe.feedback_statistics(desc, results, requests, [0x8000] * layers, layers)
    diag = np.array([[value(result["diag"][p]) for p in range(layers)] for result in results])
    z = np.array([gap_reference(request, result, [0x8000] * layers, layers)[0]
                  for request, result in zip(requests, results)])
    limit = np.max(np.abs(z / (1 - diag) - 1)) + 2.0**-11
    for p in range(layers):
        assert abs(value(feedback["gains"][0][p]) / value(first["gains"][0][p]) - 1) <= limit
        assert abs(value(feedback["weights"][0][p]) / value(first["weights"][0][p]) - 1) <= limit
        assert abs(dfe.kappa_value(feedback["kappa"][p]) /
                   dfe.kappa_value(first["kappa"][p]) - 1) <= limit
        assert abs(feedback["gamma"][p] - first["gamma"][p]) <= 16


# ----------------------------------------------------------------------------
# Equalizer
# ----------------------------------------------------------------------------
QPSK = np.array([1 + 1j, 1 - 1j, -1 + 1j, -1 - 1j]) / math.sqrt(2)


def feedback_case(rng, layers, waveform, identical=False, spread=0.3):
    """A granule of 4 REs with soft means near the sent symbols and mf = G x + noise."""
    scales = pass_scales(rng, layers)
    request = random_request(rng, layers, scales, identical)
    result = invert(request, layers)
    g = gram_value(request, layers)
    sent = rng.choice(QPSK, size=(4, layers))
    soft = sent + spread * (rng.normal(size=sent.shape) + 1j * rng.normal(size=sent.shape))
    b = np.round(soft * 4096)
    mf = sent @ g.T + 3 * (rng.normal(size=sent.shape) + 1j * rng.normal(size=sent.shape))
    exp_mf = np.array([math.ceil(math.log2(np.abs(row).max() / 32767)) + 15 for row in mf])
    m = np.round(mf * 2.0 ** (15 - exp_mf[:, None]))
    desc = records.UplinkDescriptor(num_layers=layers, waveform=waveform, granule=4,
                                    prb_count=1)
    return {"desc": desc, "scales": scales, "request": request, "result": result, "g": g,
            "b": b, "m": m, "exp_mf": exp_mf}


def run_case(case, layers):
    """The same granule three times, the 12 REs of one PRB."""
    statistics = dfe.feedback_statistics(case["desc"], [case["result"]] * 3,
                                         [case["request"]] * 3, case["scales"], layers)
    b, m = np.tile(case["b"], (3, 1)), np.tile(case["m"], (3, 1))
    out = dfe.feedback_equalize(case["desc"], [case["result"]] * 3, [case["request"]] * 3,
                                statistics, case["scales"], m.real.astype(np.int64),
                                m.imag.astype(np.int64), np.tile(case["exp_mf"], 3),
                                b.real.astype(np.int64), b.imag.astype(np.int64))
    return statistics, out


def expected(case, statistics, layers):
    """Double-precision S~ = S_bar + (s_p / g_p) (X S r) and its rounding bound."""
    x = inverse_value(case["result"], layers)
    s = np.array([scale_value(v) for v in case["scales"]])
    gain = np.array([value(v) for v in statistics["gains"][0]])
    b = case["b"] / 4096
    mf = case["m"] * 2.0 ** (case["exp_mf"][:, None] - 15)
    r = mf - b @ case["g"].T
    exact = (b + (r * s[None, :]) @ x.T * gain[None, :]) * 4096
    exact = np.clip(exact.real, -32768, 32767) + 1j * np.clip(exact.imag, -32768, 32767)

    # rounding of G S_bar, the residual, the scaled residual and the second product
    residual = dfe.feedback_residual(case["request"], layers, case["m"].real.astype(np.int64),
                                     case["m"].imag.astype(np.int64), case["exp_mf"],
                                     case["b"].real.astype(np.int64),
                                     case["b"].imag.astype(np.int64), case["scales"])
    ev = case["request"]["gram_exp"] - 22
    v_error = (layers * 0.5 + 0.5 * 2.0 ** residual["zu"]) * 2.0**ev
    r_error = 2.0 ** residual["ec"] + v_error
    y_error = s[None, :] * r_error[:, None] + 0.5 * 2.0 ** (residual["ec"] - 15 +
                                                            residual["zy"])[:, None]
    y_value = np.abs(r * s[None, :])
    bound = (y_error * 2 + 2.0**-14 * y_value) @ np.abs(x).T * gain[None, :] * 4096
    return exact, bound + 2.0


@pytest.mark.parametrize("waveform", [0, 1])
@pytest.mark.parametrize("identical", [False, True])
def test_feedback_equalizer_against_double(waveform, identical):
    rng = np.random.default_rng(23 + waveform + 2 * identical)
    layers = 8
    for _ in range(6):
        case = feedback_case(rng, layers, waveform, identical)
        statistics, out = run_case(case, layers)
        exact, bound = expected(case, statistics, layers)
        seen = out["re"] + 1j * out["im"]
        for granule in range(3):
            rows = slice(4 * granule, 4 * granule + 4)
            assert np.all(np.abs(seen[rows].real - exact.real) <= bound)
            assert np.all(np.abs(seen[rows].imag - exact.imag) <= bound)
        assert np.all(out["weight_mant"][0] == [w[0] for w in statistics["weights"][0]])


def test_feedback_equalizer_near_the_sent_symbols():
    """With little noise every layer, including Delta = 2^-12, lands near its symbol."""
    rng = np.random.default_rng(29)
    layers = 8
    case = feedback_case(rng, layers, 0, spread=0.05)
    g = case["g"]
    sent = case["b"] / 4096
    case["m"] = np.round(sent @ g.T * 2.0 ** (15 - case["exp_mf"][:, None]))
    statistics, out = run_case(case, layers)
    exact, bound = expected(case, statistics, layers)
    seen = (out["re"] + 1j * out["im"])[:4] / 4096
    assert np.all(np.abs(seen - exact / 4096) <= bound / 4096)
    assert np.max(np.abs(seen - sent)) <= 0.05


def test_feedback_equalizer_ignores_inactive_lanes():
    rng = np.random.default_rng(31)
    layers = 8
    case = feedback_case(rng, layers, 1)
    case["desc"].num_layers = 5
    _, out = run_case(case, layers)
    case["m"][:, 5:] = 12345 - 777j
    case["b"][:, 5:] = -2000 + 3000j
    _, again = run_case(case, layers)
    assert out["re"].shape[1] == 5
    assert np.array_equal(out["re"], again["re"]) and np.array_equal(out["im"], again["im"])


def test_zero_soft_means_and_unit_scales_follow_the_first_pass():
    rng = np.random.default_rng(37)
    layers = 8
    request = random_request(rng, layers, [0x8000] * layers)
    result = invert(request, layers)
    desc = records.UplinkDescriptor(num_layers=layers, waveform=0, granule=4, prb_count=1)
    first = dfe.job_statistics(desc, [result] * 3, layers)
    feedback = dfe.feedback_statistics(desc, [result] * 3, [request] * 3, [0x8000] * layers,
                                       layers)
    m = rng.integers(-32768, 32768, (2, 12, layers))
    exp_mf = rng.integers(-6, 4, 12)
    zero = np.zeros((12, layers), dtype=np.int64)
    one = dfe.equalize(desc, [result] * 3, first, m[0], m[1], exp_mf)
    two = dfe.feedback_equalize(desc, [result] * 3, [request] * 3, feedback, [0x8000] * layers,
                                m[0], m[1], exp_mf, zero, zero)
    # the residual drops one bit of mf, so the two differ by rounding only
    assert np.max(np.abs(one["re"] - two["re"])) <= 2
    assert np.max(np.abs(one["im"] - two["im"])) <= 2
    # the gap replaces 1 - X_pp in the weights
    ratio = two["weight_mant"] * 2.0 ** (two["weight_exp"] - one["weight_exp"]) / \
        one["weight_mant"]
    assert np.max(np.abs(ratio - 1)) <= 2.0**-10


def test_residual_keeps_one_bit_of_headroom():
    """mf and G S_bar of opposite sign at full scale and the same exponent."""
    size = 8
    gram = [[(0, 0)] * size for _ in range(size)]
    gram[0][0] = (16384, 0)
    request = {"gram": gram, "gram_exp": 4}
    m = np.zeros((1, size), dtype=np.int64)
    b = np.zeros((1, size), dtype=np.int64)
    m[0, 0] = 30000
    b[0, 0] = -32768
    residual = dfe.feedback_residual(request, 1, m, m * 0, np.array([6]), b, b * 0,
                                     [0x8000] * size)
    # U = -2^24, so zu = 9, v = -32768 and ev = em = -9
    assert residual["zu"][0] == 9 and residual["v_re"][0, 0] == -32768
    assert residual["ec"][0] == -8
    assert residual["r_re"][0, 0] == 15000 + 16384
    assert residual["y_re"][0, 0] == 31384 and residual["exp"][0] == -8 + 15
