# ============================================================================
# test_inv.py : inverter model against scipy.linalg over a condition sweep
# ============================================================================

import numpy as np
import pytest
import scipy.linalg

from zm_ideal import precoder
from zm_model import inv

ENTRY_BOUND = 2.0**-9
DIAG_BOUND = 2.0**-10
RESID_BOUND = (0x8000, -3)


# ----------------------------------------------------------------------------
# Requests from double-precision matrices
# ----------------------------------------------------------------------------
def ufloat_of(value):
    if value <= 0:
        return 0, 0
    exp = int(np.floor(np.log2(value)))
    mant = int(round(value / 2.0 ** (exp - 15)))
    if mant == 1 << 16:
        mant, exp = 0x8000, exp + 1
    return mant, exp


def make_request(gram, beta, num_layers=16, scales=None, size=16):
    peak = np.max(np.abs(np.concatenate([gram.real.ravel(), gram.imag.ravel()])))
    exp = int(np.floor(np.log2(peak))) + 1
    quantized = np.round(gram / 2.0 ** (exp - 15))
    rows = [[(0, 0)] * 16 for _ in range(16)]
    for p in range(min(num_layers, size)):
        for q in range(p, min(num_layers, size)):
            value = quantized[p, q]
            rows[p][q] = (int(np.clip(value.real, -32768, 32767)),
                          0 if p == q else int(np.clip(value.imag, -32768, 32767)))
    mant, diag_exp = ufloat_of(beta)
    return {"num_layers": num_layers, "gram_exp": exp, "diag_mant": mant, "diag_exp": diag_exp,
            "layer_scale": scales or [0x8000] * 16, "gram": rows}


def delivered(result, layers):
    return np.array([[inv.delivered_value(result, p, q) for q in range(layers)]
                     for p in range(layers)])


def errors(request, result, size=16):
    matrix = inv.request_matrix(request, size)
    reference = scipy.linalg.inv(matrix)
    layers = matrix.shape[0]
    model = delivered(result, layers)
    norm = np.sqrt(np.abs(np.outer(np.diag(reference).real, np.diag(reference).real)))
    entry = np.abs(model - reference) / norm
    diag = np.abs(np.diag(model).real / np.diag(reference).real - 1)
    return entry, diag, matrix, model


def swept_matrix(condition, seed, size=16):
    rng = np.random.default_rng(seed)
    basis, _ = np.linalg.qr(rng.normal(size=(size, size)) + 1j * rng.normal(size=(size, size)))
    eigen = np.geomspace(1, condition, size) * 5.7
    beta = 5.7
    return (basis * (eigen - beta)) @ basis.conj().T, beta


# ----------------------------------------------------------------------------
# Accuracy over the condition sweep
# ----------------------------------------------------------------------------
# On matrices with random eigenvectors two points are kept as expected failures: the flag
# stays clear on some matrices at 10^4, below the 3 x 10^4 from which it is specified, and the
# reported residual saturates once pivots are clamped.
SWEEP_SEEDS = range(4)
PIVOT_MIN = 0x0004
FLAG_OVER = pytest.mark.xfail(strict=True, reason="residual below 2^-3 at condition 10^4")
SATURATED = pytest.mark.xfail(strict=True, reason="reported residual saturates at 2^7")


def sweep(condition):
    for seed in SWEEP_SEEDS:
        gram, beta = swept_matrix(condition, seed)
        request = make_request(gram, beta)
        yield request, inv.invert(request, 16, PIVOT_MIN, RESID_BOUND)


@pytest.mark.parametrize("condition", [1.5, 10, 30, 100])
def test_entry_and_diagonal_error(condition):
    for request, result in sweep(condition):
        entry, diag, _, _ = errors(request, result)
        assert entry.max() <= ENTRY_BOUND
        assert diag.max() <= DIAG_BOUND


@pytest.mark.parametrize("condition", [10, 100, 1000])
def test_residual_below_bound(condition):
    for _, result in sweep(condition):
        assert result["ill_conditioned"] == 0
        assert result["singular_count"] == 0
        assert result["residual"][0] * 2.0 ** (result["residual"][1] - 15) < 2.0**-3


@pytest.mark.parametrize("condition", [1.5, 100, 1e4, pytest.param(1e6, marks=SATURATED)])
def test_residual_against_recomputed(condition):
    for request, result in sweep(condition):
        _, _, matrix, model = errors(request, result)
        shift = np.diag(2.0 ** -np.array(result["f"][:matrix.shape[0]]))
        equilibrated = shift @ matrix @ shift
        delivered_x = np.linalg.inv(shift) @ model @ np.linalg.inv(shift)
        residual = np.eye(matrix.shape[0]) - equilibrated @ delivered_x
        largest = np.max(np.maximum(np.abs(residual.real), np.abs(residual.imag)))
        peak = np.max(np.maximum(np.abs(delivered_x.real), np.abs(delivered_x.imag)))
        reported = result["residual"][0] * 2.0 ** (result["residual"][1] - 15)
        allowed = largest * 2.0**-4 + 2.0**-14 * matrix.shape[0] * peak
        assert abs(reported - largest) <= allowed


@pytest.mark.parametrize("condition", [pytest.param(1e4, marks=FLAG_OVER), 1e6, 1e8])
def test_ill_conditioned_flag(condition):
    for _, result in sweep(condition):
        assert result["ill_conditioned"] == 1


# ----------------------------------------------------------------------------
# Corner cases
# ----------------------------------------------------------------------------
def channel(seed, antennas=64, layers=16):
    rng = np.random.default_rng(seed)
    return (rng.normal(size=(antennas, layers)) + 1j * rng.normal(size=(antennas, layers))) / \
        np.sqrt(2)


def test_identical_users_downlink_singular():
    h = channel(11)
    h[:, 5] = h[:, 2]
    request = make_request(h.conj().T @ h, 0.0)
    result = inv.invert(request, 16, 0x0040, RESID_BOUND)
    assert result["singular_count"] == 1
    assert result["ill_conditioned"] == 1


def test_identical_users_other_layers():
    others = [layer for layer in range(16) if layer not in (2, 5)]
    for seed in (12, 20, 21, 22, 23):
        h = channel(seed)
        h[:, 5] = h[:, 2]
        request = make_request(h.conj().T @ h * 100, 1.0)
        result = inv.invert(request, 16, PIVOT_MIN, RESID_BOUND)
        assert result["singular_count"] in (0, 1)
        entry, _, _, _ = errors(request, result)
        assert entry[np.ix_(others, others)].max() <= ENTRY_BOUND


def test_uplink_layer_scales_and_inactive_layers():
    h = channel(13)
    rng = np.random.default_rng(13)
    scales = [int(value) for value in rng.integers(0x0400, 0x9000, 16)]
    request = make_request(h.conj().T @ h * 300, 1.0, num_layers=11, scales=scales)
    result = inv.invert(request, 16, PIVOT_MIN, RESID_BOUND)
    entry, diag, _, _ = errors(request, result)
    assert entry.max() <= ENTRY_BOUND
    assert diag.max() <= DIAG_BOUND
    for p in range(16):
        if p < 11:
            assert 1 << 13 <= result["x"][p][p][0] < 1 << 15
        else:
            assert result["row_exp"][p] == 0 and result["diag"][p] == (0, 0)
            assert all(result["x"][q][p] == (0, 0) for q in range(16))


def test_small_build():
    h = channel(14, 32, 8)
    request = make_request(h.conj().T @ h * 50, 1.0, num_layers=8, size=8)
    result = inv.invert(request, 8, PIVOT_MIN, RESID_BOUND)
    entry, diag, _, _ = errors(request, result, size=8)
    assert entry.max() <= ENTRY_BOUND
    assert diag.max() <= DIAG_BOUND


def test_helpers():
    assert inv.bits(0) == 1 and inv.bits(-1) == 1 and inv.bits(1) == 2 and inv.bits(-2) == 2
    assert inv.bits((32767, -32768)) == 16
    assert inv.ufl(1 << 16, 16) == (0x8000, 0)
    assert inv.ufl(0x1FFFF, 16) == (0x8000, 1)
    assert inv.ufl(0, 5) == (0, 0)
    assert inv.scale16(-70000, 0) == -32767
    assert inv.ufloat_greater((0x8000, -4), (0xFFFF, -5))
    assert not inv.ufloat_greater((0, 0), (0, 0))


# ----------------------------------------------------------------------------
# Neumann series in double precision
# ----------------------------------------------------------------------------
NEUMANN_BOUND = 2.0**-3


def largest_residual(matrix, inverse):
    residual = np.eye(matrix.shape[0]) - matrix @ inverse
    return float(np.max(np.maximum(np.abs(residual.real), np.abs(residual.imag))))


def uplink_gram(seed, antennas, layers, snr_db=20.0, twins=None):
    """Weighted Gram H^H D^-1 H with a per-antenna noise variance around the SNR."""
    h = channel(seed, antennas, layers)
    if twins:
        h[:, twins[1]] = h[:, twins[0]]
    rng = np.random.default_rng(seed + 1000)
    noise = 10.0 ** (-snr_db / 10.0) * rng.uniform(0.5, 2.0, antennas)
    return h.conj().T @ (h / noise[:, None])


@pytest.mark.parametrize("antennas,layers", [(64, 2), (64, 4), (32, 2), (256, 16)])
def test_series_approaches_inverse(antennas, layers):
    for seed in range(8):
        matrix = uplink_gram(seed, antennas, layers) + np.eye(layers)
        exact = np.linalg.inv(matrix)
        scale = np.sqrt(np.outer(np.diag(exact).real, np.diag(exact).real))
        entry = []
        for factors in (1, 2, 3, 4):
            series, _ = precoder.neumann_product(matrix, factors)
            entry.append(float(np.max(np.abs(series - exact) / scale)))

            # I - M X_P is (I - M D)^(2^P), so the residual falls as a power of two
            preconditioner = np.diag(1.0 / np.diag(matrix).real)
            power = np.linalg.matrix_power(np.eye(layers) - matrix @ preconditioner, 2**factors)
            assert np.allclose(np.eye(layers) - matrix @ series, power, atol=1e-12)
        assert all(later < earlier for earlier, later in zip(entry, entry[1:]))
        assert largest_residual(matrix, precoder.neumann_product(matrix, 4)[0]) < NEUMANN_BOUND


@pytest.mark.parametrize("downlink", [False, True])
def test_series_diverges_for_identical_users(downlink):
    for seed in range(4):
        gram = uplink_gram(seed, 64, 16, twins=(2, 5))
        matrix = gram + (1e-3 * np.max(np.diag(gram).real) if downlink else 1.0) * np.eye(16)
        for factors in (1, 2, 3, 4):
            series, _ = precoder.neumann_product(matrix, factors)
            assert largest_residual(matrix, series) > NEUMANN_BOUND


def test_series_too_slow_for_few_antennas_per_layer():
    for seed in range(8):
        matrix = uplink_gram(seed, 64, 16) + np.eye(16)
        for factors in (1, 2):
            series, _ = precoder.neumann_product(matrix, factors)
            assert largest_residual(matrix, series) > NEUMANN_BOUND


# ----------------------------------------------------------------------------
# Bit-true Neumann mode
# ----------------------------------------------------------------------------
def neumann_request(gram, beta, factors, num_layers=16, scales=None, size=16):
    padded = np.zeros((16, 16), dtype=complex)
    padded[:gram.shape[0], :gram.shape[0]] = gram
    request = make_request(padded, beta, num_layers=num_layers, scales=scales, size=size)
    request.update({"inv_mode": 1, "neumann_factors": factors})
    return request


def recomputed_residual(request, result, size=16):
    """Largest entry of I - M' X' in double precision, with the tolerance of the unit."""
    matrix = inv.request_matrix(request, size)
    layers = matrix.shape[0]
    shift = np.diag(2.0 ** -np.array(result["f"][:layers], dtype=float))
    scaled_x = np.linalg.inv(shift) @ delivered(result, layers) @ np.linalg.inv(shift)
    largest = largest_residual(shift @ matrix @ shift, scaled_x)
    peak = float(np.max(np.maximum(np.abs(scaled_x.real), np.abs(scaled_x.imag))))
    return largest, largest * 2.0**-4 + 2.0**-14 * layers * peak


def recomputed_neumann_residual(request, result, size=16):
    """Row-scaled residual of a delivered Neumann result with its rounding floor."""
    matrix = inv.request_matrix(request, size)
    layers = matrix.shape[0]
    shift = np.diag(2.0 ** -np.array(result["f"][:layers], dtype=float))
    scaled_x = np.linalg.inv(shift) @ delivered(result, layers) @ np.linalg.inv(shift)
    a = np.array(result["row_exp"][:layers]) + np.array(result["f"][:layers])
    residual = (np.eye(layers) - shift @ matrix @ shift @ scaled_x) \
        * 2.0 ** (a[:, None] - a[None, :])
    largest = max(float(np.max(np.maximum(np.abs(residual.real), np.abs(residual.imag)))),
                  2.0 ** (2 * int(a.max()) - 15))
    return largest, largest * 2.0**-4 + 2.0**-14 * layers * 2.0 ** (2 * int(a.max()))


def reported(result):
    return result["residual"][0] * 2.0 ** (result["residual"][1] - 15)


NEUMANN_CASES = [
    # antennas, layers, build, downlink, layer scales
    (64, 2, 16, False, False),
    (64, 4, 16, False, True),
    (256, 16, 16, False, False),
    (64, 4, 16, True, False),
    (32, 2, 8, False, True),
    (128, 8, 8, True, False),
]


@pytest.mark.parametrize("factors", [1, 2, 3, 4])
@pytest.mark.parametrize("antennas,layers,size,downlink,scaled", NEUMANN_CASES)
def test_neumann_against_truncated_series(factors, antennas, layers, size, downlink, scaled):
    delivered_count = 0
    for seed in range(3):
        rng = np.random.default_rng(seed + 50)
        scales = None
        if scaled:
            scales = [int(round(np.sqrt(rng.uniform(2.0**-12, 1.0)) * 32768))
                      for _ in range(16)]
        if downlink:
            h = channel(seed, antennas, layers)
            gram, beta = h.conj().T @ h, 16.0 * 10.0 ** -rng.uniform(1.5, 3.0)
        else:
            gram, beta = uplink_gram(seed, antennas, layers), 1.0
        request = neumann_request(gram, beta, factors, layers, scales, size)
        result = inv.invert(request, size, PIVOT_MIN, RESID_BOUND)

        if result["fallback"]:
            largest, allowed = recomputed_residual(request, result, size)
            assert abs(reported(result) - largest) <= allowed
            continue
        largest, allowed = recomputed_neumann_residual(request, result, size)
        assert abs(reported(result) - largest) <= allowed
        delivered_count += 1
        assert result["ill_conditioned"] == 0 and reported(result) <= 2.0**-3
        matrix = inv.request_matrix(request, size)
        series, _ = precoder.neumann_product(matrix, factors)
        model = delivered(result, layers)
        norm = np.sqrt(np.outer(np.diag(series).real, np.diag(series).real))
        assert np.max(np.abs(model - series) / norm) <= ENTRY_BOUND
        assert np.max(np.abs(np.diag(model).real / np.diag(series).real - 1)) <= DIAG_BOUND
        for p in range(layers):
            assert 1 << 13 <= result["x"][p][p][0] < 1 << 15
        for p in range(layers, size):
            assert result["row_exp"][p] == 0 and result["diag"][p] == (0, 0)
    assert delivered_count >= (1 if factors == 1 else 3)


def exact_fields(result):
    return {key: result[key] for key in ("x", "row_exp", "diag", "singular_count",
                                          "ill_conditioned", "residual")}


@pytest.mark.parametrize("factors", [1, 2, 3, 4])
def test_fallback_delivers_exact_result(factors):
    for seed in range(3):
        gram = uplink_gram(seed, 64, 16, twins=(2, 5))
        request = neumann_request(gram, 1.0, factors)
        result = inv.invert(request, 16, PIVOT_MIN, RESID_BOUND)
        exact = inv.invert(dict(request, inv_mode=0), 16, PIVOT_MIN, RESID_BOUND)
        assert result["fallback"] == 1 and exact["fallback"] == 0
        assert exact_fields(result) == exact_fields(exact)
        assert inv.ufloat_greater(result["neumann_residual"], RESID_BOUND)


def test_fallback_for_few_antennas_per_layer():
    for seed in range(4):
        request = neumann_request(uplink_gram(seed, 64, 16), 1.0, 1)
        assert inv.invert(request, 16, PIVOT_MIN, RESID_BOUND)["fallback"] == 1
        request = neumann_request(uplink_gram(seed, 32, 8), 1.0, 1, 8, size=8)
        assert inv.invert(request, 8, PIVOT_MIN, RESID_BOUND)["fallback"] == 1


def test_fallback_threshold_is_inclusive():
    request = neumann_request(uplink_gram(3, 64, 4), 1.0, 2, 4)
    neumann = inv.invert(request, 16, PIVOT_MIN, RESID_BOUND)
    bound = neumann["residual"]
    assert neumann["fallback"] == 0 and bound[0] > 0x8000
    at_bound = inv.invert(request, 16, PIVOT_MIN, bound)
    assert at_bound["fallback"] == 0 and at_bound["residual"] == bound
    below = inv.invert(request, 16, PIVOT_MIN, (bound[0] - 1, bound[1]))
    assert below["fallback"] == 1 and below["ill_conditioned"] == 0


def test_one_factor_is_first_order_series():
    for seed in range(4):
        gram = uplink_gram(seed, 64, 2)
        request = neumann_request(gram, 1.0, 1, 2)
        result = inv.invert(request, 16, PIVOT_MIN, RESID_BOUND)
        assert result["fallback"] == 0
        matrix = inv.request_matrix(request)
        scale = np.diag(1.0 / np.diag(matrix).real)
        first_order = 2.0 * scale - scale @ matrix @ scale
        norm = np.sqrt(np.outer(np.diag(first_order).real, np.diag(first_order).real))
        assert np.max(np.abs(delivered(result, 2) - first_order) / norm) <= ENTRY_BOUND


@pytest.mark.parametrize("factors", [1, 2, 3, 4])
def test_diagonal_matrix_gives_preconditioner(factors):
    rng = np.random.default_rng(factors)
    gram = np.diag(rng.uniform(100.0, 300.0, 16)).astype(complex)
    request = neumann_request(gram, 1.0, factors)
    result = inv.invert(request, 16, PIVOT_MIN, RESID_BOUND)
    assert result["fallback"] == 0
    matrix = inv.request_matrix(request)
    model = delivered(result, 16)
    assert np.all(model[~np.eye(16, dtype=bool)] == 0)
    assert np.max(np.abs(np.diag(model).real * np.diag(matrix).real - 1)) <= DIAG_BOUND


def test_single_layer_is_exact_for_every_factor():
    results = []
    for factors in (1, 2, 3, 4):
        request = neumann_request(uplink_gram(30, 64, 1), 1.0, factors, 1)
        results.append(inv.invert(request, 16, PIVOT_MIN, RESID_BOUND))
    assert all(result["fallback"] == 0 for result in results)
    assert all(result["x"] == results[0]["x"] for result in results)
    matrix = inv.request_matrix(request)
    assert abs(delivered(results[0], 1)[0, 0].real * matrix[0, 0].real - 1) <= DIAG_BOUND


def test_factor_count_is_clamped():
    gram = uplink_gram(31, 64, 4)
    results = {factors: inv.invert(neumann_request(gram, 1.0, factors, 4), 16, PIVOT_MIN,
                                   RESID_BOUND) for factors in range(8)}
    assert exact_fields(results[0]) == exact_fields(results[1])
    for factors in (5, 6, 7):
        assert exact_fields(results[factors]) == exact_fields(results[4])
    assert exact_fields(results[2]) != exact_fields(results[4])


def test_exact_mode_ignores_factors():
    gram = uplink_gram(32, 64, 16)
    plain = make_request(np.asarray(gram), 1.0)
    base = inv.invert(plain, 16, PIVOT_MIN, RESID_BOUND)
    assert base["fallback"] == 0
    for factors in (0, 1, 4, 7):
        moded = dict(plain, inv_mode=0, neumann_factors=factors)
        assert inv.invert(moded, 16, PIVOT_MIN, RESID_BOUND) == base


# ----------------------------------------------------------------------------
# Neumann entry error over a power spread
# ----------------------------------------------------------------------------
NEUMANN_ENTRY = 2.0  # entry error of a delivered Neumann result, in units of resid_bound


def spread_gram(seed, antennas, layers, spread_db, snr_db=20.0):
    """Gram of users whose powers fall evenly in dB over the spread, plus the unit load."""
    h = channel(seed, antennas, layers)
    power = 10.0 ** (-spread_db / 10.0 * np.linspace(0.0, 1.0, layers))
    h = h * np.sqrt(power)[None, :]
    return h.conj().T @ h * 10.0 ** (snr_db / 10.0)


@pytest.mark.parametrize("bound_exp", [-3, -5, -8])
@pytest.mark.parametrize("spread_db", [0, 10, 20, 30])
@pytest.mark.parametrize("factors", [1, 2, 3, 4])
def test_neumann_entry_error_over_power_spread(factors, spread_db, bound_exp):
    bound = (0x8000, bound_exp)
    for seed in range(4):
        gram = spread_gram(seed + 200, 64, 4, spread_db)
        request = neumann_request(gram, 1.0, factors, 4)
        result = inv.invert(request, 16, PIVOT_MIN, bound)
        if result["fallback"]:
            exact = inv.invert(dict(request, inv_mode=0), 16, PIVOT_MIN, bound)
            assert exact_fields(result) == exact_fields(exact)
            assert inv.ufloat_greater(result["neumann_residual"], bound)
            continue
        assert result["ill_conditioned"] == 0
        matrix = inv.request_matrix(request)
        reference = np.linalg.inv(matrix)
        norm = np.sqrt(np.outer(np.diag(reference).real, np.diag(reference).real))
        entry = np.max(np.abs(delivered(result, 4) - reference) / norm)
        assert entry <= NEUMANN_ENTRY * 2.0**bound_exp


def test_small_diagonal_user_falls_back():
    # four users over 20 dB: the weakest diagonal leaves Q2.14 too few bits for 2^-8
    for seed in range(4):
        request = neumann_request(spread_gram(seed + 200, 64, 4, 20.0), 1.0, 4, 4)
        result = inv.invert(request, 16, PIVOT_MIN, (0x8000, -8))
        assert result["fallback"] == 1
        assert result["neumann_residual"][1] >= -8
