#!/usr/bin/env python3
# ============================================================================
# check_throughput.py : slot figures of a full-load run against targets
# ============================================================================
"""Read the per-slot table of a full-load run and check it against the targets.

The output period is the interval between the last LLRs of consecutive
slots. It shows a processing rate below the input rate even in a run too
short for the two slot buffers to fill and stall the input.

A run at the air-interface pace must also take every antenna beat without
stall, and its downlink table must show every slot's antenna beats out
before the next slot period starts.
"""

import argparse
import pathlib
import re
import sys

TARGET_SLOT_CYCLES = 245_760
TARGET_LATENCY_CYCLES = 491_520

ROW = re.compile(r"^measure:\s+(\d+)\s+(\d+)\s+(\d+|-)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)/(\d+)\s*$")
DL_ROW = re.compile(r"^measure: dl\s+(\d+)\s+(\d+)\s+(-?\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(-?\d+)\s+"
                    r"(\d+)/(\d+)\s*$")
PACE = re.compile(r"^measure: pace starts at cycle \d+, slot period (\d+) cycles\s*$")
DL_SLOTS = re.compile(r"^measure: downlink slots (\d+),")


def check_downlink(lines, failures):
    """Downlink rows of a paced run, against the slot count the testbench reports."""
    counts = [int(match.group(1)) for match in map(DL_SLOTS.match, lines) if match]
    rows = [match.groups() for match in map(DL_ROW.match, lines) if match]
    if not counts:
        if rows:
            failures.append("downlink rows without the downlink summary line")
        return
    if len(rows) != counts[-1]:
        failures.append(f"{len(rows)} downlink rows for {counts[-1]} slots")
    print("measure: dl slot  stall  lag  gaps  margin")
    for slot, stall, lag, gaps, _, _, margin, received, expected in rows:
        print(f"measure: dl {int(slot):4d}  {int(stall):5d}  {int(lag):3d}  {int(gaps):4d}  "
              f"{int(margin):6d}")
        if int(margin) < 0:
            failures.append(f"downlink slot {slot}: last antenna beat {-int(margin)} cycles "
                            "after its slot period")
        if received != expected:
            failures.append(f"downlink slot {slot}: {received} of {expected} antenna beats")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("log", nargs="?", default="sim.log", type=pathlib.Path)
    args = parser.parse_args()

    if not args.log.is_file():
        print(f"measure: no log {args.log}")
        return 1
    lines = args.log.read_text(errors="replace").splitlines()
    rows = [match.groups() for match in map(ROW.match, lines) if match]
    if not rows:
        print("measure: no slot table in the log")
        return 1
    paced = any(PACE.match(line) for line in lines)

    failures = []
    previous_llr = None
    print("measure: slot  input period  output period  latency")
    for slot, _, period, stall, _, last_llr, latency, received, expected in rows:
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
        if paced and int(stall) != 0:
            failures.append(f"slot {slot}: {stall} input stall cycles")
    if paced:
        check_downlink(lines, failures)

    for failure in failures:
        print(f"measure: above target: {failure}")
    print(f"measure: targets {TARGET_SLOT_CYCLES} cycles per slot, {TARGET_LATENCY_CYCLES} cycles "
          f"of last-LLR latency, {'met' if not failures else 'missed'} in {len(rows)} slots")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
