#!/usr/bin/env python3
# ============================================================================
# check_throughput.py : slot figures of a full-load run against targets
# ============================================================================
"""Read the per-slot table of a full-load run and check it against the targets.

The output period is the interval between the last LLRs of consecutive
slots. It shows a processing rate below the input rate even in a run too
short for the two slot buffers to fill and stall the input.
"""

import argparse
import pathlib
import re
import sys

TARGET_SLOT_CYCLES = 245_760
TARGET_LATENCY_CYCLES = 491_520

ROW = re.compile(r"^measure:\s+(\d+)\s+(\d+)\s+(\d+|-)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)/(\d+)\s*$")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("log", nargs="?", default="sim.log", type=pathlib.Path)
    args = parser.parse_args()

    if not args.log.is_file():
        print(f"measure: no log {args.log}")
        return 1
    text = args.log.read_text(errors="replace")
    rows = [match.groups() for match in map(ROW.match, text.splitlines()) if match]
    if not rows:
        print("measure: no slot table in the log")
        return 1

    failures = []
    previous_llr = None
    print("measure: slot  input period  output period  latency")
    for slot, _, period, _, _, last_llr, latency, received, expected in rows:
        output_period = int(last_llr) - previous_llr if previous_llr is not None else None
        previous_llr = int(last_llr)
        print(f"measure: {int(slot):4d}  {period:>12s}  "
              f"{output_period if output_period is not None else '-':>13}  {int(latency):7d}")
        if period != "-" and int(period) > TARGET_SLOT_CYCLES:
            failures.append(f"slot {slot}: input period {period}")
        if output_period is not None and output_period > TARGET_SLOT_CYCLES:
            failures.append(f"slot {slot}: output period {output_period}")
        if int(latency) > TARGET_LATENCY_CYCLES:
            failures.append(f"slot {slot}: last-LLR latency {latency}")
        if received != expected:
            failures.append(f"slot {slot}: {received} of {expected} LLR blocks")

    for failure in failures:
        print(f"measure: above target: {failure}")
    print(f"measure: targets {TARGET_SLOT_CYCLES} cycles per slot, {TARGET_LATENCY_CYCLES} cycles "
          f"of last-LLR latency, {'met' if not failures else 'missed'} in {len(rows)} slots")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
