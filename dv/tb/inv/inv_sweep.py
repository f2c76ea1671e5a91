#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# inv_sweep.py : accuracy of the bit-true inverter over condition numbers
# ----------------------------------------------------------------------------

import argparse
import os
import pathlib
import sys

import numpy as np
import scipy.linalg

ROOT = pathlib.Path(os.environ.get("ZM_ROOT", pathlib.Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(ROOT / "dv" / "model"))

from zm_model import inv  # noqa: E402

CONDITIONS = (1.5, 10, 30, 100, 300, 1e3, 3e3, 1e4, 2e4, 3e4, 1e5, 1e6)
ANTENNAS_PER_LAYER = (4, 8, 16, 32)
PIVOT_MIN = 0x0004
RESID_BOUND = (0x8000, -3)
LOAD = 5.7


def ufloat(value):
    exponent = int(np.floor(np.log2(value)))
    mant = int(round(value / 2.0 ** (exponent - 15)))
    if mant == 1 << 16:
        mant, exponent = 0x8000, exponent + 1
    return mant, exponent


def request(condition, seed):
    """M with random eigenvectors and eigenvalues spaced evenly in log."""
    rng = np.random.default_rng(seed)
    basis, _ = np.linalg.qr(rng.normal(size=(16, 16)) + 1j * rng.normal(size=(16, 16)))
    eigen = np.geomspace(1, condition, 16) * LOAD
    gram = (basis * (eigen - LOAD)) @ basis.conj().T
    peak = np.max(np.abs(np.concatenate([gram.real.ravel(), gram.imag.ravel()])))
    exponent = int(np.floor(np.log2(peak))) + 1
    quantized = np.round(gram / 2.0 ** (exponent - 15))
    rows = [[(0, 0)] * 16 for _ in range(16)]
    for p in range(16):
        for q in range(p, 16):
            value = quantized[p, q]
            rows[p][q] = (int(np.clip(value.real, -32768, 32767)),
                          0 if p == q else int(np.clip(value.imag, -32768, 32767)))
    mant, load_exp = ufloat(LOAD)
    return {"num_layers": 16, "gram_exp": exponent, "diag_mant": mant, "diag_exp": load_exp,
            "layer_scale": [0x8000] * 16, "gram": rows}


def measure(condition, seed, pivot_min=PIVOT_MIN, resid_bound=RESID_BOUND):
    req = request(condition, seed)
    result = inv.invert(req, 16, pivot_min, resid_bound)
    matrix = inv.request_matrix(req)
    reference = scipy.linalg.inv(matrix)
    delivered = np.array([[inv.delivered_value(result, p, q) for q in range(16)]
                          for p in range(16)])
    norm = np.sqrt(np.abs(np.outer(np.diag(reference).real, np.diag(reference).real)))
    entry = float(np.max(np.abs(delivered - reference) / norm))
    diag = float(np.max(np.abs(np.diag(delivered).real / np.diag(reference).real - 1)))

    # residual of the delivered X in the scale of M'
    shift = np.diag(2.0 ** -np.array(result["f"], dtype=float))
    scaled_x = np.linalg.inv(shift) @ delivered @ np.linalg.inv(shift)
    residual = np.eye(16) - shift @ matrix @ shift @ scaled_x
    recomputed = float(np.max(np.maximum(np.abs(residual.real), np.abs(residual.imag))))
    peak = float(np.max(np.maximum(np.abs(scaled_x.real), np.abs(scaled_x.imag))))
    reported = result["residual"][0] * 2.0 ** (result["residual"][1] - 15)
    allowed = 2.0 ** -4 * recomputed + 2.0 ** -14 * 16 * peak
    return {"entry": entry, "diag": diag, "reported": reported, "recomputed": recomputed,
            "margin": abs(reported - recomputed) / allowed, "flag": result["ill_conditioned"],
            "singular": result["singular_count"]}


def neumann_request(antennas_per_layer, factors, seed):
    """Uplink M = G + I of a 16-layer Rayleigh channel at 20 dB in Neumann mode."""
    rng = np.random.default_rng(seed)
    antennas = 16 * antennas_per_layer
    channel = (rng.normal(size=(antennas, 16)) + 1j * rng.normal(size=(antennas, 16))) / np.sqrt(2)
    gram = 100.0 * channel.conj().T @ channel
    peak = np.max(np.abs(np.concatenate([gram.real.ravel(), gram.imag.ravel()])))
    exponent = int(np.floor(np.log2(peak))) + 1
    quantized = np.round(gram / 2.0 ** (exponent - 15))
    rows = [[(int(np.clip(quantized[p, q].real, -32768, 32767)),
              0 if p == q else int(np.clip(quantized[p, q].imag, -32768, 32767)))
             for q in range(16)] for p in range(16)]
    mant, load_exp = ufloat(1.0)
    return {"num_layers": 16, "gram_exp": exponent, "diag_mant": mant, "diag_exp": load_exp,
            "layer_scale": [0x8000] * 16, "gram": rows, "inv_mode": 1,
            "neumann_factors": factors}


def neumann_series(matrix, factors):
    precondition = 1.0 / np.diag(matrix).real
    error = np.eye(16) - precondition[:, None] * matrix
    product = np.eye(16) + error
    power = error
    for _ in range(1, factors):
        power = power @ power
        product = product @ (np.eye(16) + power)
    return product * precondition[None, :]


def neumann_sweep(draws, pivot_min=PIVOT_MIN, resid_bound=RESID_BOUND):
    print("antennas/layer  P  fallbacks  worst error against the series  largest delivered "
          "residual")
    for ratio in ANTENNAS_PER_LAYER:
        for factors in (1, 2, 3, 4):
            fallbacks, error, largest = 0, 0.0, 0.0
            for seed in range(draws):
                req = neumann_request(ratio, factors, seed)
                result = inv.invert(req, 16, pivot_min, resid_bound)
                if result["fallback"]:
                    fallbacks += 1
                    continue
                series = neumann_series(inv.request_matrix(req), factors)
                delivered = np.array([[inv.delivered_value(result, p, q) for q in range(16)]
                                      for p in range(16)])
                norm = np.sqrt(np.outer(np.diag(series).real, np.diag(series).real))
                error = max(error, float(np.max(np.abs(delivered - series) / norm)))
                largest = max(largest, result["residual"][0] * 2.0 ** (result["residual"][1] - 15))
            figures = f"{error:31.3e}  {largest:.3e}" if fallbacks < draws else \
                f"{'none delivered':>31s}"
            print(f"{ratio:14d}  {factors}  {fallbacks:4d}/{draws:<4d}  {figures}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--draws", type=int, default=16)
    parser.add_argument("--neumann", action="store_true",
                        help="Neumann mode against antennas per layer instead")
    parser.add_argument("--pivot-min", type=lambda text: int(text, 0), default=PIVOT_MIN,
                        help="minimum pivot, unsigned with 16 fraction bits")
    parser.add_argument("--resid-bound", type=lambda text: int(text, 0), default=None,
                        help="residual bound, unsigned with 16 fraction bits")
    options = parser.parse_args()
    resid_bound = RESID_BOUND if options.resid_bound is None else \
        ufloat(options.resid_bound / 2.0 ** 16)
    if options.neumann:
        neumann_sweep(options.draws, options.pivot_min, resid_bound)
        return 0
    print("condition  entry      X_pp       reported residual    flags  singular  "
          "tolerance used  large residuals")
    for condition in CONDITIONS:
        runs = [measure(condition, seed, options.pivot_min, resid_bound)
                for seed in range(options.draws)]
        below = [run["margin"] for run in runs if run["recomputed"] < 2.0 ** 6]
        above = [run["reported"] for run in runs if run["recomputed"] >= 2.0 ** 6]
        print(f"{condition:9.3g}  {max(r['entry'] for r in runs):9.3e}  "
              f"{max(r['diag'] for r in runs):9.3e}  "
              f"{min(r['reported'] for r in runs):8.3g} to {max(r['reported'] for r in runs):8.3g}"
              f"  {sum(r['flag'] for r in runs):2d}/{options.draws}  "
              f"{sum(r['singular'] > 0 for r in runs):2d}        "
              f"{max(below) if below else 0.0:.3f}           "
              f"{f'{min(above):.3g} and up' if above else 'none'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
