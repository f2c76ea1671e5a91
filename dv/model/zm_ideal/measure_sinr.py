#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# measure_sinr.py : ideal first-pass SINR per layer
# ----------------------------------------------------------------------------
"""Print the ideal first-pass post-equalization SINR of every layer.

The figures are means over drawn 64-path Rayleigh channels, with the channel
held per weight granule as the engine is given it and white noise of the same
variance on every antenna. They are the model side of the accuracy target.
"""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from zm_ideal import channel as channel_model  # noqa: E402
from zm_ideal import ibdfe, link  # noqa: E402

BUILDS = {"large": (64, 16), "small": (32, 8)}


def layer_figures(x_diag, dft_spread):
    """SINR in dB per layer for one draw, from the X diagonal of every granule."""
    nu = x_diag / (1.0 - x_diag)
    if dft_spread:
        block = np.mean(nu, axis=0)
        g = np.mean(1.0 - x_diag, axis=0)
        return {
            "sinr_db": -10.0 * np.log10(block),
            "sinr_mean_db": -10.0 * np.log10(block),
            "sinr_exact_db": 10.0 * np.log10(g / (1.0 - g)),
        }
    return {
        "sinr_db": -10.0 * np.log10(np.mean(nu, axis=0)),
        "sinr_mean_db": np.mean(-10.0 * np.log10(nu), axis=0),
        "sinr_exact_db": -10.0 * np.log10(np.mean(nu, axis=0)),
    }


def measure(args):
    num_ant, num_layer = BUILDS[args.build]
    rng = np.random.default_rng(args.seed)
    first = args.prb_start * link.SC_PER_PRB
    last = first + args.prb_count * link.SC_PER_PRB
    results = {snr: {} for snr in args.snr}
    for _ in range(args.draws):
        response = channel_model.rayleigh(rng, num_ant, num_layer)
        granules = response[first:last:args.granule]
        for snr in args.snr:
            noise = np.full(num_ant, link.noise_variance(snr))
            x_inverse = ibdfe.inverse(ibdfe.gram(granules, noise), np.ones(num_layer))
            figures = layer_figures(ibdfe.diagonal(x_inverse), args.waveform == "dfts")
            for name, value in figures.items():
                results[snr].setdefault(name, []).append(value)
    return {snr: {name: np.mean(values, axis=0) for name, values in figures.items()}
            for snr, figures in results.items()}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", choices=sorted(BUILDS), default="large")
    parser.add_argument("--draws", type=int, default=100)
    parser.add_argument("--snr", type=float, nargs="+", default=[20.0, 30.0])
    parser.add_argument("--waveform", choices=["ofdm", "dfts"], default="ofdm")
    parser.add_argument("--prb-start", type=int, default=0)
    parser.add_argument("--prb-count", type=int, default=273)
    parser.add_argument("--granule", type=int, choices=[4, 12], default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--json", help="write the figures to this file")
    args = parser.parse_args()

    results = measure(args)
    print(f"build {args.build}, {args.draws} draws, {args.waveform}, PRBs {args.prb_start}"
          f"+{args.prb_count}, granule {args.granule}, first pass")
    for snr, figures in results.items():
        print(f"\nSNR {snr:.1f} dB")
        print(f"{'layer':>5}  {'SINR dB':>8}  {'mean dB':>8}  {'exact dB':>8}")
        for layer in range(len(figures["sinr_db"])):
            print(f"{layer:5d}  {figures['sinr_db'][layer]:8.3f}  "
                  f"{figures['sinr_mean_db'][layer]:8.3f}  {figures['sinr_exact_db'][layer]:8.3f}")
    if args.json:
        table = {f"{snr:g}": {name: value.tolist() for name, value in figures.items()}
                 for snr, figures in results.items()}
        pathlib.Path(args.json).write_text(json.dumps(table, indent=1) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
