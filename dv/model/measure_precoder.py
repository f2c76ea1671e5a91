#!/usr/bin/env python3
# ============================================================================
# measure_precoder.py : precoder sum rate and Neumann fraction
# ============================================================================
"""Downlink sum rate of the exact mode against ideal ZF, and the Neumann fraction.

Every draw is an i.i.d. Rayleigh channel of one PRB with unit mean gain per
link, equal layer powers and unit noise at every layer. The sum rate follows
Prabhu, Rodrigues, Edfors and Rusek, "Approximative Matrix Inverse
Computations for Very-large MIMO and Applications to Linear Pre-coding
Systems", sections II and III. The bit-true rows run the zm_dlw model (with
the zm_gram and zm_inv models) on jobs of four PRBs, and the zm_prec apply on
one PRB of QPSK symbols, whose error is counted as interference.
"""

import argparse
import multiprocessing
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from zm_ideal import precoder  # noqa: E402
from zm_model import dlw, prec  # noqa: E402

EXACT_TARGET = 0.99
BUILD_SHAPES = ((64, 16), (32, 8))
# Two layers are left out, because (I + E) D is then a scaled exact inverse
NEUMANN_SHAPES = ((32, 16), (64, 16), (32, 8), (64, 8), (32, 4), (64, 4))
# Antennas, layers and the build that holds them
NEUMANN_BIT_TRUE = ((64, 16, 16), (32, 8, 8), (64, 8, 16), (32, 4, 8), (64, 4, 16))
FACTORS = (1, 2, 3, 4)
PRBS_PER_JOB = 4
SYMBOLS_PER_PRB = 12 * 14
QPSK_LEVEL = 2896


def draw_channels(rng, draws, num_ant, num_layer):
    """Channels of shape (draws, layers, antennas)."""
    shape = (draws, num_layer, num_ant)
    return np.sqrt(0.5) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def alpha_values(num_layer, snr):
    """Regularizations measured: none, and K / SNR of the reference paper."""
    return (("0", 0.0), ("K/SNR", num_layer / snr))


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
# Bit-true model
# ----------------------------------------------------------------------------
def to_ufloat(value):
    if value <= 0:
        return (0, 0)
    exp = int(np.floor(np.log2(value)))
    mant = int(round(value / 2.0 ** (exp - 15)))
    if mant == 1 << 16:
        mant, exp = 0x8000, exp + 1
    return mant, exp


def job_weights(channels, num_layer, alpha, inv_mode=0, factors=1):
    """Weights of one job of PRBs through the zm_dlw model, and its fallback count."""
    layers, num_ant = channels.shape[1:]
    peak = max(np.abs(channels.real).max(), np.abs(channels.imag).max())
    chan_exp = int(np.ceil(np.log2(peak / 32767.0)))
    rows = []
    for channel in channels:
        scaled = channel.T / 2.0**chan_exp
        h_re = np.zeros((num_ant, dlw.LANES), dtype=np.int64)
        h_im = np.zeros((num_ant, dlw.LANES), dtype=np.int64)
        h_re[:, :layers] = np.clip(np.round(scaled.real), -32768, 32767)
        h_im[:, :layers] = np.clip(np.round(scaled.imag), -32768, 32767)
        rows += [dlw.pack_row(h_re[a], h_im[a]) for a in range(num_ant)]
    job = dlw.Job(prb_count=len(channels), num_layers=layers, alpha=to_ufloat(alpha),
                  chan_exp=chan_exp, inv_mode=inv_mode, neumann_factors=factors)
    _, done, weights = dlw.job_beats(job, rows, num_ant, num_layer)
    return weights, done["fallback_count"]


def apply_error(rng, channel, weights, layers):
    """Received power of the zm_prec apply error per layer over one PRB of QPSK."""
    levels = rng.choice([-QPSK_LEVEL, QPSK_LEVEL], (2, SYMBOLS_PER_PRB, layers))
    lanes = np.zeros((2, SYMBOLS_PER_PRB, weights["f_re"].shape[1]), dtype=np.int64)
    lanes[:, :, :layers] = levels
    x_re, x_im = prec.precode(weights["f_re"], weights["f_im"], weights["exponent"],
                              lanes[0], lanes[1], layers)
    sent = (lanes[0] + 1j * lanes[1]) / 4096.0
    error = (x_re + 1j * x_im) / 4096.0 - sent @ dlw.weight_value(weights).T
    return np.mean(np.abs(error @ channel.T) ** 2, axis=0)


def sinr_with_error(channel, weights, snr, error_power):
    effective = np.abs(channel @ weights) ** 2
    signal = np.diagonal(effective, axis1=-2, axis2=-1)
    interference = effective.sum(axis=-1) - signal + error_power
    return snr * signal / (1.0 + snr * interference)


def bit_true_task(task):
    """Sum rates of one set of draws: ideal ZF, bit-true weights, weights and apply."""
    seed, num_ant, layers, num_layer, alpha, snr_values, inv_mode, factors, draws = task
    rng = np.random.default_rng(seed)
    channels = draw_channels(rng, draws, num_ant, layers)
    powers = np.full(layers, 1.0 / layers)
    rates = {snr: {"ideal": precoder.zf_sum_rate(channels, snr, powers), "weights": [],
                   "applied": []} for snr in snr_values}
    fallbacks = 0
    for first in range(0, draws, PRBS_PER_JOB):
        group = channels[first:first + PRBS_PER_JOB]
        weights, fallback = job_weights(group, num_layer, alpha, inv_mode, factors)
        fallbacks += fallback
        for channel, prb in zip(group, weights):
            model = dlw.weight_value(prb)[:, :layers]
            error_power = apply_error(rng, channel, prb, layers)
            for snr in snr_values:
                for name, extra in (("weights", 0.0), ("applied", error_power)):
                    sinr = sinr_with_error(channel, model, snr, extra)
                    rates[snr][name].append(np.sum(np.log2(1.0 + sinr)))
    for snr in snr_values:
        for name in ("weights", "applied"):
            rates[snr][name] = float(np.mean(rates[snr][name]))
    return rates, fallbacks


def bit_true_exact_rows(pool, seed, draws, snr_values):
    tasks, keys = [], []
    for index, (num_ant, num_layer) in enumerate(BUILD_SHAPES):
        task_seed = seed * 1000 + index
        tasks.append((task_seed, num_ant, num_layer, num_layer, 0.0,
                      [10.0 ** (db / 10.0) for db in snr_values], 0, 1, draws))
        keys.append((num_ant, num_layer, "0", snr_values))
        for snr_db in snr_values:
            snr = 10.0 ** (snr_db / 10.0)
            tasks.append((task_seed, num_ant, num_layer, num_layer, num_layer / snr, [snr], 0, 1,
                          draws))
            keys.append((num_ant, num_layer, "K/SNR", [snr_db]))
    rows = []
    for (num_ant, num_layer, name, dbs), (rates, _) in zip(keys, pool.map(bit_true_task, tasks)):
        for snr_db, snr in zip(dbs, rates):
            figures = rates[snr]
            rows.append((num_ant, num_layer, snr_db, name, figures["weights"],
                         figures["applied"], figures["ideal"]))
    return sorted(rows, key=lambda row: (-row[0], row[2], row[3]))


def bit_true_neumann_rows(pool, seed, draws, snr_db):
    snr = 10.0 ** (snr_db / 10.0)
    tasks = []
    for index, (num_ant, layers, num_layer) in enumerate(NEUMANN_BIT_TRUE):
        for mode, factors in [(0, 1)] + [(1, factors) for factors in FACTORS]:
            tasks.append((seed * 1000 + 100 + index, num_ant, layers, num_layer, 0.0, [snr],
                          mode, factors, draws))
    results = pool.map(bit_true_task, tasks)
    rows = []
    step = 1 + len(FACTORS)
    for index, (num_ant, layers, _) in enumerate(NEUMANN_BIT_TRUE):
        exact = results[index * step][0][snr]["applied"]
        cells = [(rates[snr]["applied"] / exact, fallbacks / draws)
                 for rates, fallbacks in results[index * step + 1:(index + 1) * step]]
        rows.append((num_ant, layers, cells))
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


def print_bit_true_exact(rows):
    print("exact mode against ideal ZF, source: bit-true model (zm_dlw with zm_gram and zm_inv, "
          "then the zm_prec apply)")
    print("  ant  layers  SNR    alpha   weights  applied  ZF       ratio    target")
    missed = 0
    for num_ant, num_layer, snr_db, name, weights, applied, ideal in rows:
        ratio = applied / ideal
        state = "pass" if ratio >= EXACT_TARGET else "MISS"
        missed += state == "MISS"
        print(f"  {num_ant:3d}  {num_layer:6d}  {snr_db:4.0f}  {name:>6s}  {weights:7.3f}  "
              f"{applied:7.3f}  {ideal:7.3f}  {ratio:7.4f}  {state}")
    return missed


def print_neumann(rows, snr_db, source):
    print(f"Neumann-mode fraction of the exact sum rate at {snr_db:g} dB, alpha 0, "
          f"source: {source}")
    print("  ant  layers  ant/layer  " + "  ".join(f"P={factors}  " for factors in FACTORS).rstrip())
    for num_ant, num_layer, fractions in rows:
        cells = "  ".join(f"{fraction:6.4f}" for fraction in fractions)
        print(f"  {num_ant:3d}  {num_layer:6d}  {num_ant / num_layer:9.1f}  {cells}")


def print_bit_true_neumann(rows, snr_db):
    print(f"Neumann-mode fraction of the exact sum rate at {snr_db:g} dB, alpha 0, source: "
          "bit-true model with the fallback to the exact inverse, fallback share in brackets")
    print("  ant  layers  ant/layer  " + "  ".join(f"P={factors}          "
                                                   for factors in FACTORS).rstrip())
    for num_ant, num_layer, cells in rows:
        text = "  ".join(f"{fraction:6.4f} ({share:4.2f})" for fraction, share in cells)
        print(f"  {num_ant:3d}  {num_layer:6d}  {num_ant / num_layer:9.1f}  {text}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--draws", type=int, default=400)
    parser.add_argument("--bit-true-draws", type=int, default=200)
    parser.add_argument("--neumann-draws", type=int, default=100)
    parser.add_argument("--snr", type=float, nargs="+", default=[20.0, 30.0])
    parser.add_argument("--neumann-snr", type=float, default=30.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    print(f"i.i.d. Rayleigh PRBs, equal layer powers, seed {args.seed}, {args.draws} draws per "
          f"double-precision row, {args.bit_true_draws} per bit-true exact row and "
          f"{args.neumann_draws} per bit-true Neumann cell")
    missed = print_exact(exact_rows(rng, args.draws, args.snr), "double precision")
    print_neumann(neumann_rows(rng, args.draws, args.neumann_snr), args.neumann_snr,
                  "double precision")
    with multiprocessing.Pool(args.jobs) as pool:
        missed += print_bit_true_exact(bit_true_exact_rows(pool, args.seed, args.bit_true_draws,
                                                           args.snr))
        print_bit_true_neumann(bit_true_neumann_rows(pool, args.seed, args.neumann_draws,
                                                     args.neumann_snr), args.neumann_snr)

    if missed:
        print(f"FAIL: {missed} exact-mode rows below {EXACT_TARGET:.2f} of ideal ZF")
        return 1
    print(f"PASS: every exact-mode row at or above {EXACT_TARGET:.2f} of ideal ZF")
    return 0


if __name__ == "__main__":
    sys.exit(main())
