# ============================================================================
# test_dfe_ref.py : equalizer unit reference against double precision
# ============================================================================

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "tb" / "dfe"))

import dfe_ref as dfe  # noqa: E402


def value(u):
    return u[0] * 2.0 ** (u[1] - 15)


def test_float_helpers_within_their_rounding():
    rng = np.random.default_rng(3)
    for _ in range(2000):
        a = (int(rng.integers(0x8000, 0x10000)), int(rng.integers(-60, 60)))
        b = (int(rng.integers(0x8000, 0x10000)), int(rng.integers(-60, 60)))
        product = dfe.fmul(a, b)
        assert abs(value(product) / (value(a) * value(b)) - 1) <= 2.0 ** -15
        number = int(rng.integers(1, 1 << 60))
        assert abs(value(dfe.ufl(number, 20)) / (number * 2.0 ** -20) - 1) <= 2.0 ** -16


def test_row_scalars_track_the_diagonal():
    rng = np.random.default_rng(4)
    for _ in range(2000):
        x_pp = 2.0 ** rng.uniform(-24, -0.05)
        exp = int(np.floor(np.log2(x_pp))) + 1
        diag = (int(round(x_pp * 2.0 ** (15 - exp))), exp)
        x_pp = value(diag)
        scalars = dfe.row_scalars(diag)
        assert abs(value(scalars["kr"]) * (1 - x_pp) - 1) <= 2.0 ** -13
        assert abs(value(scalars["wr"]) * x_pp / (1 - x_pp) - 1) <= 2.0 ** -13


def test_job_figures_give_unit_gamma_and_the_sinr():
    rng = np.random.default_rng(5)
    for _ in range(200):
        count = int(rng.integers(1, 820))
        x_pp = 2.0 ** rng.uniform(-20, -1, count)
        gsum = sum(int((1 - x) * 2.0 ** 31) for x in x_pp)
        nsum = sum(int(x / (1 - x) * 2.0 ** 40) for x in x_pp)
        figures = dfe.job_figures(gsum, nsum, count)
        assert abs(figures["gamma"] - 16384) <= 16
        sinr = 1 / np.mean(x_pp / (1 - x_pp))
        assert abs(figures["sinr"] - (256 * np.log2(sinr)) % 65536) <= 4


def test_equalizer_inverts_a_diagonal_channel():
    layers = 4
    x = {(p, q): (0, 0) for p in range(layers) for q in range(p, layers)}
    exps = [0] * layers
    for p in range(layers):
        x[(p, p)] = (16384, 0)
        exps[p] = -2 * p
    gains = [(0x8000, 0)] * layers
    mf = [(12000, -7000)] * layers
    out = dfe.equalize(layers, layers, x, exps, mf, -4, gains)
    for p, (re, im) in enumerate(out):
        scale = 0.5 * 2.0 ** (2 * exps[p]) * 2.0 ** (-4 - 15) * 4096
        assert abs(re - 12000 * scale) <= 1 and abs(im + 7000 * scale) <= 1
