#!/usr/bin/env python3
# ============================================================================
# gen_dlw.py : zm_dlw vectors from the bit-true model
# ============================================================================
"""Write the stimulus and expected files of the zm_dlw testbench.

The files and their line formats are given in zm_model.dlw.write_vectors.
Each case is one downlink slot of jobs on disjoint PRB ranges, drawn from
i.i.d. Rayleigh channels.
"""

import argparse
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from zm_model import dlw  # noqa: E402

BUILDS = {"large": (64, 16), "small": (32, 8)}
CASES = ("random", "identical", "power", "zero", "neumann")


def channel(rng, layers, antennas, gain=1.0):
    shape = (layers, antennas)
    return gain * np.sqrt(0.5) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def table(channels, chan_exp, rng):
    """Rows of every PRB, with random values in the lanes above the layers."""
    rows = []
    for value in channels:
        layers, antennas = value.shape
        lanes = rng.integers(-32768, 32768, (2, antennas, dlw.LANES))
        lanes[0, :, :layers] = np.clip(np.round(value.T.real / 2.0**chan_exp), -32768, 32767)
        lanes[1, :, :layers] = np.clip(np.round(value.T.imag / 2.0**chan_exp), -32768, 32767)
        rows += [dlw.pack_row(lanes[0, a], lanes[1, a]) for a in range(antennas)]
    return rows


def make_jobs(rng, case, num_ant, num_layer, count, slot_num):
    starts = np.sort(rng.choice(np.arange(0, 273, 8), size=count, replace=False))
    jobs, rows = [], []
    for index, start in enumerate(starts):
        layers = num_layer if index == 0 else int(rng.integers(1, num_layer + 1))
        prb_count = int(rng.integers(1, 5))
        gain = 10.0 ** rng.uniform(-1.0, 1.0)
        channels = [channel(rng, layers, num_ant, gain) for _ in range(prb_count)]
        powers = [1 << 14] * layers
        alpha = (0, 0) if rng.random() < 0.5 else (int(rng.integers(0x8000, 0x10000)), -6)
        if case == "identical" and layers >= 2:
            for value in channels:
                value[1] = value[0]
            alpha = (0, 0)
        if case == "power":
            powers = [int(value) for value in rng.integers(0, 1 << 16, layers)]
            powers[0] = 0
        if case == "zero":
            channels[0][:] = 0
        peak = max(max(np.abs(value.real).max(), np.abs(value.imag).max()) for value in channels)
        chan_exp = int(np.ceil(np.log2(max(peak, 1.0) / 32767.0)))
        jobs.append(dlw.Job(
            tag=int(slot_num * count + index) & 0xFF, slot_num=slot_num,
            last_in_slot=int(index == count - 1), inv_mode=int(case == "neumann"),
            neumann_factors=int(rng.integers(1, 5)), prb_start=int(start),
            prb_count=prb_count, num_layers=layers, alpha=alpha, chan_exp=chan_exp,
            layer_power=powers + [0] * (dlw.LANES - layers),
            chan_addr=0x1000_0000 + 0x10_0000 * index))
        rows.append(table(channels, chan_exp, rng))
    return jobs, rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", choices=sorted(BUILDS), default="large")
    parser.add_argument("--case", choices=CASES, default="random")
    parser.add_argument("--slots", type=int, default=2)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--pivot-min", type=lambda text: int(text, 0), default=dlw.PIVOT_MIN)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()

    num_ant, num_layer = BUILDS[args.build]
    rng = np.random.default_rng(args.seed)
    jobs, rows = [], []
    for slot_num in range(args.slots):
        slot_jobs, slot_rows = make_jobs(rng, args.case, num_ant, num_layer, args.jobs, slot_num)
        jobs += slot_jobs
        rows += slot_rows
    files = dlw.write_vectors(args.out, jobs, rows, num_ant, num_layer, args.pivot_min)
    for name, lines in files.items():
        print(f"{name}: {len(lines)} lines")
    return 0


if __name__ == "__main__":
    sys.exit(main())
