#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# measure_ber.py : ideal uncoded BER per IB-DFE pass
# ----------------------------------------------------------------------------
"""Print the ideal uncoded BER of every pass against Eb/N0.

The default is the iteration-gain setup: small build, 2-bit quantized inputs,
QPSK, one DFT-spread job on 270 PRBs, one drawn channel per slot.
"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from zm_ideal import link  # noqa: E402

BUILDS = {"large": (64, 16), "small": (32, 8)}


def crossing(ebn0, ber, target):
    """Eb/N0 where the BER curve crosses target, interpolated in log BER."""
    for index in range(len(ebn0) - 1):
        high, low = ber[index], ber[index + 1]
        if high >= target > low and low > 0:
            fraction = (np.log10(high) - np.log10(target)) / (np.log10(high) - np.log10(low))
            return ebn0[index] + fraction * (ebn0[index + 1] - ebn0[index])
    return float("nan")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", choices=sorted(BUILDS), default="small")
    parser.add_argument("--ebn0", type=float, nargs="+", default=list(np.arange(0.0, 12.5, 1.0)))
    parser.add_argument("--slots", type=int, default=2)
    parser.add_argument("--passes", type=int, default=4)
    parser.add_argument("--adc-bits", type=int, default=2)
    parser.add_argument("--bits-per-symbol", type=int, default=2)
    parser.add_argument("--prb-count", type=int, default=270)
    parser.add_argument("--ofdm", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    num_ant, num_layer = BUILDS[args.build]
    job = link.Job(num_ant=num_ant, num_layer=num_layer, prb_count=args.prb_count,
                   bits_per_symbol=(args.bits_per_symbol,), dft_spread=not args.ofdm,
                   passes=args.passes)
    rng = np.random.default_rng(args.seed)
    adc_bits = args.adc_bits if args.adc_bits > 0 else None

    ber = np.zeros((len(args.ebn0), args.passes))
    for row, ebn0 in enumerate(args.ebn0):
        errors = np.zeros(args.passes)
        total = 0
        snr_db = link.ebn0_to_snr_db(ebn0, args.bits_per_symbol, num_ant)
        for _ in range(args.slots):
            records = link.simulate(rng, job, snr_db, adc_bits)
            errors += [record["errors"] for record in records]
            total += records[0]["bits"]
        ber[row] = errors / total

    print(f"build {args.build}, {'OFDM' if args.ofdm else 'DFT-s'} {args.prb_count} PRBs, "
          f"Qm {args.bits_per_symbol}, ADC {args.adc_bits} bits, {args.slots} slots per point")
    print("Eb/N0 dB  " + "  ".join(f"pass {p + 1:<4d}" for p in range(args.passes)))
    for row, ebn0 in enumerate(args.ebn0):
        print(f"{ebn0:8.2f}  " + "  ".join(f"{value:9.2e}" for value in ber[row]))
    for target in (1e-2, 1e-3):
        points = [crossing(args.ebn0, ber[:, p], target) for p in range(args.passes)]
        print(f"Eb/N0 at BER {target:.0e}: " + "  ".join(f"{value:6.2f}" for value in points))
    return 0


if __name__ == "__main__":
    sys.exit(main())
