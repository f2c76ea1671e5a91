#!/usr/bin/env python3
# ============================================================================
# dfe_check.py : compare zm_dfe outputs with the bit-true model
# ============================================================================
"""Run in the test folder after tb_dfe. Every output stream must match the
expected file of dfe_gen.py beat for beat, and every active layer's gamma must
lie within 2^-10 of 1."""

import argparse
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import dfe_ref as dfe  # noqa: E402

STREAMS = ("req", "stats", "done", "dft", "demap",
           "fbreq", "fbstats", "fbdone", "fbdft", "fbdemap", "softdone")


def read(name):
    lines = []
    for line in pathlib.Path(name).read_text().split("\n"):
        if line.strip() == "reset":
            lines = []
        elif line.strip():
            last, word = line.split()
            lines.append((int(last), int(word, 16)))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rate", type=float, default=0.0,
                        help="smallest equalizer rate in rows per cycle")
    parser.add_argument("--fb-rate", type=float, default=0.0,
                        help="smallest feedback equalizer rate in rows per cycle")
    args = parser.parse_args()
    failures = 0
    for name, limit, pattern in (("equalizer", args.rate, r"tb_dfe: rate (\d+) rows in (\d+)"),
                                 ("feedback equalizer", args.fb_rate,
                                  r"feedback rate (\d+) rows in (\d+)")):
        if not limit:
            continue
        match = re.search(pattern, pathlib.Path("sim.log").read_text())
        if not match or int(match.group(1)) == 0:
            failures += 1
            print(f"no {name} rate in sim.log")
        else:
            rate = int(match.group(1)) / int(match.group(2))
            print(f"{name} rate {rate:.3f} rows per cycle, limit {limit}")
            if rate < limit:
                failures += 1
    for stream in STREAMS:
        seen = read(f"{stream}.txt")
        expected = read(f"exp_{stream}.txt")
        wrong = [i for i, (a, b) in enumerate(zip(seen, expected)) if a != b]
        if len(seen) != len(expected) or wrong:
            failures += 1
            print(f"{stream}: {len(seen)} beats seen, {len(expected)} expected, "
                  f"{len(wrong)} differ")
            for i in wrong[:3]:
                print(f"  beat {i}: seen {seen[i][1]:x} last {seen[i][0]}")
                print(f"  beat {i}: want {expected[i][1]:x} last {expected[i][0]}")
        else:
            print(f"{stream}: {len(seen)} beats match")
    for last, word in read("stats.txt") + read("fbstats.txt"):
        gamma = [(word >> (256 + 16 * p)) & 0xFFFF for p in range(dfe.MAX_LAYER)]
        for value in gamma:
            if value and abs(value - 16384) > 16:
                failures += 1
                print(f"gamma {value} is more than 2^-10 from 1")
    print("CHECK PASSED" if failures == 0 else "CHECK FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
