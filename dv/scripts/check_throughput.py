#!/usr/bin/env python3
# ============================================================================
# check_throughput.py : slot figures of a throughput run against targets
# ============================================================================
"""Check the slot table of a throughput run against the throughput targets.

At the air-interface pace the output period of one slot follows the input
period and the latency of that slot, so a single period above the slot
period says nothing about capacity. Those runs are judged on the mean output
period over the run. The capacity run offers one beat per cycle and takes
its steady output period as the processing time per slot. The full-rate
single-pass runs keep their per-slot periods.
"""

import argparse
import pathlib
import re
import sys

TARGET_SLOT_CYCLES = 245_760
TARGET_LATENCY_CYCLES = 491_520

HEADER = re.compile(r"^measure: slot\s+start cycle\s+period\b")
ROW = re.compile(r"^measure:\s+(\d+)\s+(\d+)\s+(\d+|-)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)/(\d+)\s*$")
SUMMARY = re.compile(r"^measure: (\d+) slots, (\d+) slot starts, (\d+) input stall cycles,")
PORT_STALL = re.compile(r"^measure: CNT_IN_STALL (\d+) at the end, (\d+) stall cycles seen at the port\s*$")
PACE = re.compile(r"^measure: pace starts at cycle \d+, slot period (\d+) cycles\s*$")
CAPACITY = re.compile(r"^measure: capacity run, ")
DL_HEADER = re.compile(r"^measure: dl slot\s+stall\s+lag\b")
DL_ROW = re.compile(r"^measure: dl\s+(\d+)\s+(\d+)\s+(-?\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(-?\d+)\s+"
                    r"(\d+)/(\d+)\s*$")
DL_SUMMARY = re.compile(r"^measure: downlink slots (\d+), ")
RATE_HEADER = re.compile(r"^measure: dl rate slot\b")
RATE_ROW = re.compile(r"^measure: dl rate\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s+(\d+)/(\d+)\s*$")
RATE_SUMMARY = re.compile(r"^measure: downlink slots (\d+) at the input rate, ")


class Slot:
    """One row of the slot table."""

    def __init__(self, fields):
        (self.slot, self.start, period, self.stall, self.last_beat, self.last_llr, self.latency,
         self.received, self.expected) = [None if f == "-" else int(f) for f in fields]
        self.period = period
        self.output_period = None


def section(lines, header, summary, failures, name):
    """Lines between a table header and its summary, and the summary match."""
    starts = [i for i, line in enumerate(lines) if header.match(line)]
    if not starts:
        failures.append(f"no {name} in the log")
        return [], None
    body = []
    for line in lines[starts[-1] + 1:]:
        match = summary.match(line)
        if match:
            return body, match
        body.append(line)
    failures.append(f"{name} without its summary line")
    return body, None


def read_table(lines, header, row, summary, failures, name):
    """Rows of a table, every line of it parsed and one row per slot."""
    body, total = section(lines, header, summary, failures, name)
    rows = []
    for line in body:
        match = row.match(line)
        if match is None:
            failures.append(f"{name}: line not parsed: {line.strip()}")
            continue
        rows.append(match.groups())
    if total is not None:
        count = int(total.group(1))
        if [int(r[0]) for r in rows] != list(range(count)):
            failures.append(f"{name}: {len(rows)} rows for {count} slots")
    return rows


def read_slots(lines, failures):
    rows = read_table(lines, HEADER, ROW, SUMMARY, failures, "slot table")
    slots = [Slot(fields) for fields in rows]
    for before, after in zip(slots, slots[1:]):
        if after.slot == before.slot + 1:
            after.output_period = after.last_llr - before.last_llr
    for slot in slots:
        if slot.last_llr == 0 or slot.latency == 0:
            failures.append(f"slot {slot.slot}: no last-LLR figure")
        if slot.received != slot.expected:
            failures.append(f"slot {slot.slot}: {slot.received} of {slot.expected} LLR blocks")
    print("measure: slot  input period  input stall  output period  latency")
    for slot in slots:
        period = "-" if slot.period is None else slot.period
        output = "-" if slot.output_period is None else slot.output_period
        print(f"measure: {slot.slot:4d}  {period:>12}  {slot.stall:11d}  {output:>13}  "
              f"{slot.latency:7d}")
    return slots


def mean_output_period(slots, failures, name):
    """Mean of the output periods after slot 0, against the slot period."""
    if len(slots) < 2 or any(slot.last_llr == 0 for slot in slots):
        failures.append(f"{name}: fewer than two slots with a last-LLR figure")
        return
    span = slots[-1].last_llr - slots[0].last_llr
    intervals = slots[-1].slot - slots[0].slot
    print(f"measure: {name}: last LLR of slot {slots[-1].slot} minus that of slot "
          f"{slots[0].slot} is {span} "
          f"cycles, {span / intervals:.1f} per slot over {intervals} (target "
          f"{TARGET_SLOT_CYCLES})")
    if span > TARGET_SLOT_CYCLES * intervals:
        failures.append(f"{name} {span / intervals:.1f} cycles")


def latency_limit(slots, failures):
    worst = max((slot.latency for slot in slots), default=0)
    print(f"measure: longest last-LLR latency {worst} cycles (limit {TARGET_LATENCY_CYCLES})")
    for slot in slots:
        if slot.latency > TARGET_LATENCY_CYCLES:
            failures.append(f"slot {slot.slot}: last-LLR latency {slot.latency}")


def port_stall(lines, failures):
    """Stall cycles of the whole run as counted at the port."""
    counts = [match for match in map(PORT_STALL.match, lines) if match]
    if not counts:
        failures.append("no input stall count of the port in the log")
        return
    stall = int(counts[-1].group(2))
    print(f"measure: input stall cycles at the port {stall} (target 0)")
    if stall != 0:
        failures.append(f"{stall} input stall cycles")


def paced_downlink(lines, failures):
    """Every downlink slot complete and out before the next slot period."""
    rows = read_table(lines, DL_HEADER, DL_ROW, DL_SUMMARY, failures, "downlink table")
    print("measure: dl slot  stall  lag  gaps  margin")
    for slot, stall, lag, gaps, _, _, margin, received, expected in rows:
        print(f"measure: dl {int(slot):4d}  {int(stall):5d}  {int(lag):3d}  {int(gaps):4d}  "
              f"{int(margin):6d}")
        if int(margin) < 0:
            failures.append(f"downlink slot {slot}: last antenna beat {-int(margin)} cycles "
                            "after its slot period")
        if received != expected:
            failures.append(f"downlink slot {slot}: {received} of {expected} antenna beats")
    if rows:
        print(f"measure: smallest downlink margin {min(int(row[6]) for row in rows)} cycles "
              "(target 0 or more)")


def rate_downlink(lines, failures):
    rows = read_table(lines, RATE_HEADER, RATE_ROW, RATE_SUMMARY, failures, "downlink table")
    for slot, _, _, _, _, received, expected in rows:
        if received != expected:
            failures.append(f"downlink slot {slot}: {received} of {expected} antenna beats")
    if rows:
        print(f"measure: downlink slots {len(rows)}, last antenna beat of the last at cycle "
              f"{rows[-1][4]}")


def check_paced(lines, slots, failures):
    if not any(PACE.match(line) for line in lines):
        failures.append("no pace line in the log")
    port_stall(lines, failures)
    latency_limit(slots, failures)
    mean_output_period(slots, failures, "mean output period")
    paced_downlink(lines, failures)


def check_capacity(lines, slots, failures):
    if not any(CAPACITY.match(line) for line in lines):
        failures.append("no capacity line in the log")
    if any(PACE.match(line) for line in lines):
        failures.append("a capacity run with a pace")
    mean_output_period(slots, failures, "steady output period")
    rate_downlink(lines, failures)


def check_full(slots, failures):
    for slot in slots:
        if slot.period is not None and slot.period > TARGET_SLOT_CYCLES:
            failures.append(f"slot {slot.slot}: input period {slot.period}")
        if slot.output_period is not None and slot.output_period > TARGET_SLOT_CYCLES:
            failures.append(f"slot {slot.slot}: output period {slot.output_period}")
    latency_limit(slots, failures)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--terms", choices=("paced", "capacity", "full"),
                        help="paced run, capacity run or full-rate single-pass run, by default "
                             "the kind the log reports")
    parser.add_argument("log", nargs="?", default="sim.log", type=pathlib.Path)
    args = parser.parse_args()

    if not args.log.is_file():
        print(f"measure: no log {args.log}")
        return 1
    lines = args.log.read_text(errors="replace").splitlines()
    if args.terms is None:
        if any(PACE.match(line) for line in lines):
            args.terms = "paced"
        elif any(CAPACITY.match(line) for line in lines):
            args.terms = "capacity"
        else:
            args.terms = "full"
    failures = []
    slots = read_slots(lines, failures)
    if args.terms == "paced":
        check_paced(lines, slots, failures)
    elif args.terms == "capacity":
        check_capacity(lines, slots, failures)
    else:
        check_full(slots, failures)

    for failure in failures:
        print(f"measure: missed: {failure}")
    print(f"measure: {args.terms} terms {'met' if not failures else 'missed'} in {len(slots)} "
          "slots")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
