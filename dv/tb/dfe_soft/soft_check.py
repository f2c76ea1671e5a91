#!/usr/bin/env python3
# ============================================================================
# soft_check.py : compare the soft return's rows and records with the model
# ============================================================================
"""Run in the test folder after tb_dfe_soft. Every written row must be the
next expected row of the command whose record follows, in address and data,
every record must be the next expected one of its lane, and no record may
leave before the last row of its command is written."""

import argparse
import json
import pathlib
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rate", type=float, default=0.0,
                        help="smallest intake rate in soft beats per cycle")
    parser.add_argument("--hold", action="store_true",
                        help="no lane held longer than the rows of one command")
    parser.add_argument("--same-cycle", action="store_true",
                        help="every record leaves in the cycle of its last row")
    args = parser.parse_args()
    expected = json.loads(pathlib.Path("expected.json").read_text())
    lines = pathlib.Path("out.txt").read_text().split("\n")
    if "reset" in lines:
        lines = lines[len(lines) - lines[::-1].index("reset"):]
    failures = []
    pending = []
    position = [0, 0]
    for line in lines:
        words = line.split()
        if not words:
            continue
        if words[0] == "row":
            pending.append((int(words[1]), int(words[2], 16), int(words[3], 16)))
            continue
        if words[0] != "done":
            failures.append(f"unparsed line '{line}'")
            continue
        cycle, record = int(words[1]), int(words[2], 16)
        lane = 0 if (record & 3) == 0 else 1
        if position[lane] >= len(expected[lane]):
            failures.append(f"cycle {cycle}: record {record:x} beyond the commands of lane {lane}")
            continue
        command = expected[lane][position[lane]]
        position[lane] += 1
        if record != command["done"]:
            failures.append(f"cycle {cycle}: record {record:x}, expected {command['done']:x} "
                            f"(lane {lane} command {position[lane] - 1})")
        rows = command["rows"]
        if len(pending) < len(rows):
            failures.append(f"cycle {cycle}: record with {len(pending)} of {len(rows)} rows written")
            pending = []
            continue
        written, pending = pending[:len(rows)], pending[len(rows):]
        for n, ((row_cycle, address, data), (exp_address, exp_data)) in enumerate(zip(written, rows)):
            if address != exp_address or data != int(exp_data, 16):
                failures.append(f"cycle {row_cycle}: lane {lane} command {position[lane] - 1} row {n}: "
                                f"{address:05x} {data:x}, expected {exp_address:05x} {exp_data}")
        if rows:
            if cycle < written[-1][0]:
                failures.append(f"cycle {cycle}: record before its last row (cycle {written[-1][0]})")
            if args.same_cycle and cycle != written[-1][0]:
                failures.append(f"cycle {cycle}: record after its last row (cycle {written[-1][0]})")
    if pending:
        failures.append(f"{len(pending)} rows written without a record")
    for lane in range(2):
        if position[lane] != len(expected[lane]):
            failures.append(f"lane {lane}: {position[lane]} of {len(expected[lane])} records")

    log = pathlib.Path("sim.log").read_text() if pathlib.Path("sim.log").exists() else ""
    if args.rate:
        match = re.search(r"rate (\d+) beats in (\d+) cycles", log)
        if not match:
            failures.append("no rate line in sim.log")
        else:
            rate = int(match.group(1)) / int(match.group(2))
            print(f"soft_check: intake {match.group(1)} beats in {match.group(2)} cycles, "
                  f"{rate:.3f} per cycle")
            if rate < args.rate:
                failures.append(f"intake rate {rate:.3f} below {args.rate}")
    if args.hold:
        match = re.search(r"hold lane 0 (\d+) cycles lane 1 (\d+) cycles", log)
        if not match:
            failures.append("no hold line in sim.log")
        else:
            limit = max(len(command["rows"]) for lane in expected for command in lane)
            holds = [int(match.group(1)), int(match.group(2))]
            print(f"soft_check: longest hold {holds[0]} and {holds[1]} cycles, "
                  f"largest command {limit} rows")
            if max(holds) > limit:
                failures.append(f"a lane held {max(holds)} cycles, above {limit}")

    for failure in failures[:20]:
        print("soft_check:", failure)
    if failures:
        print(f"soft_check: {len(failures)} failures")
        sys.exit(1)
    print(f"soft_check: {sum(position)} records and their rows match")


if __name__ == "__main__":
    main()
