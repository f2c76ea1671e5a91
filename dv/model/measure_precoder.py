#!/usr/bin/env python3
# ============================================================================
# measure_precoder.py : precoder sum rate and Neumann fraction
# ============================================================================
"""Downlink sum rate of the exact mode against ideal ZF, and the Neumann fraction.

Every draw is an i.i.d. Rayleigh channel of one PRB with unit mean gain per
link, equal layer powers and unit noise at every layer. The sum rate follows
Prabhu, Rodrigues, Edfors and Rusek, "Approximative Matrix Inverse
Computations for Very-large MIMO and Applications to Linear Pre-coding
Systems", sections II and III.
"""

import argparse
import sys
import pathlib

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from zm_ideal import precoder  # noqa: E402

EXACT_TARGET = 0.99
BUILD_SHAPES = ((64, 16), (32, 8))
# Two layers are left out, because (I + E) D is then a scaled exact inverse
NEUMANN_SHAPES = ((32, 16), (64, 16), (32, 8), (64, 8), (32, 4), (64, 4))
FACTORS = (1, 2, 3, 4)


def draw_channels(rng, draws, num_ant, num_layer):
    """Channels of shape (draws, layers, antennas)."""
    shape = (draws, num_layer, num_ant)
    return np.sqrt(0.5) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def alpha_values(num_layer, snr):
    """Regularizations measured: none, and K / rho of the reference paper."""
    return (("0", 0.0), ("K/rho", num_layer / snr))


# ----------------------------------------------------------------------------
# Double precision
# ----------------------------------------------------------------------------
def exact_rate(channel, alpha, snr, powers):
    weights = precoder.regularized_zf(channel, alpha)
    return precoder.sum_rate(channel, precoder.normalize(weights, powers), snr)


def neumann_rate(channel, alpha, snr, powers, factors):
    approximate, _ = precoder.neumann_product(precoder.regularized_matrix(channel, alpha),
                                              factors)
    weights = precoder.regularized_zf(channel, alpha, approximate)
    return precoder.sum_rate(channel, precoder.normalize(weights, powers), snr)


def exact_rows(rng, draws, snr_values):
    rows = []
    for num_ant, num_layer in BUILD_SHAPES:
        channel = draw_channels(rng, draws, num_ant, num_layer)
        powers = np.full(num_layer, 1.0 / num_layer)
        for snr_db in snr_values:
            snr = 10.0 ** (snr_db / 10.0)
            ideal = precoder.zf_sum_rate(channel, snr, powers)
            for name, alpha in alpha_values(num_layer, snr):
                rate = exact_rate(channel, alpha, snr, powers)
                rows.append((num_ant, num_layer, snr_db, name, rate, ideal))
    return rows


def neumann_rows(rng, draws, snr_db):
    snr = 10.0 ** (snr_db / 10.0)
    rows = []
    for num_ant, num_layer in NEUMANN_SHAPES:
        channel = draw_channels(rng, draws, num_ant, num_layer)
        powers = np.full(num_layer, 1.0 / num_layer)
        exact = exact_rate(channel, 0.0, snr, powers)
        fractions = [neumann_rate(channel, 0.0, snr, powers, factors) / exact
                     for factors in FACTORS]
        rows.append((num_ant, num_layer, fractions))
    return sorted(rows, key=lambda row: (row[0] / row[1], row[0]))


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def print_exact(rows, source):
    print(f"exact mode against ideal ZF, source: {source}")
    print("  ant  layers  SNR    alpha   exact    ZF       ratio    target")
    missed = 0
    for num_ant, num_layer, snr_db, name, rate, ideal in rows:
        ratio = rate / ideal
        state = "pass" if ratio >= EXACT_TARGET else "MISS"
        missed += state == "MISS"
        print(f"  {num_ant:3d}  {num_layer:6d}  {snr_db:4.0f}  {name:>6s}  {rate:7.3f}  "
              f"{ideal:7.3f}  {ratio:7.4f}  {state}")
    return missed


def print_neumann(rows, snr_db, source):
    print(f"Neumann-mode fraction of the exact sum rate at {snr_db:g} dB, alpha 0, "
          f"source: {source}")
    print("  ant  layers  ant/layer  " + "  ".join(f"P={factors}  " for factors in FACTORS).rstrip())
    for num_ant, num_layer, fractions in rows:
        cells = "  ".join(f"{fraction:6.4f}" for fraction in fractions)
        print(f"  {num_ant:3d}  {num_layer:6d}  {num_ant / num_layer:9.1f}  {cells}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--draws", type=int, default=400)
    parser.add_argument("--snr", type=float, nargs="+", default=[20.0, 30.0])
    parser.add_argument("--neumann-snr", type=float, default=30.0)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    print(f"{args.draws} i.i.d. Rayleigh draws per row, equal layer powers, seed {args.seed}")
    missed = print_exact(exact_rows(rng, args.draws, args.snr), "double precision")
    print_neumann(neumann_rows(rng, args.draws, args.neumann_snr), args.neumann_snr,
                  "double precision")

    if missed:
        print(f"FAIL: {missed} exact-mode rows below {EXACT_TARGET:.2f} of ideal ZF")
        return 1
    print(f"PASS: every exact-mode row at or above {EXACT_TARGET:.2f} of ideal ZF")
    return 0


if __name__ == "__main__":
    sys.exit(main())
