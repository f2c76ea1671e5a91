#!/usr/bin/env python3
# ============================================================================
# soft_check.py : compare the soft return's rows and records with the model
# ============================================================================
"""Run in the test folder after tb_dfe_soft. Every written row must be the
next expected row of one lane, in address and data, every record must be the
next expected one of its lane, and no record may leave before the last row of
its command is written."""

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
    rows_done = [0, 0]
    row_next = [0, 0]
    last_row_cycle = [{}, {}]
    position = [0, 0]

    def next_row(lane):
        """Command index and expected row of the lane's next row write."""
        while rows_done[lane] < len(expected[lane]):
            rows = expected[lane][rows_done[lane]]["rows"]
            if row_next[lane] < len(rows):
                return rows_done[lane], rows[row_next[lane]]
            rows_done[lane] += 1
            row_next[lane] = 0
        return None, None

    for line in lines:
        words = line.split()
        if not words:
            continue
        if words[0] == "row":
            # Rows of the two lanes interleave, so each row must be the next
            # expected row of exactly one lane
            cycle, address, data = int(words[1]), int(words[2], 16), int(words[3], 16)
            heads = [next_row(lane) for lane in range(2)]
            matches = [lane for lane, (_, row) in enumerate(heads)
                       if row and row[0] == address and int(row[1], 16) == data]
            if not matches:
                matches = [lane for lane, (_, row) in enumerate(heads) if row and row[0] == address]
                if len(matches) == 1:
                    index, row = next_row(matches[0])
                    failures.append(f"cycle {cycle}: lane {matches[0]} command {index} "
                                    f"row {row_next[matches[0]]}: {address:05x} {data:x}, "
                                    f"expected {row[0]:05x} {row[1]}")
            if len(matches) != 1:
                failures.append(f"cycle {cycle}: row {address:05x} {data:x} matches "
                                f"{'both lanes' if matches else 'neither lane'}, next rows "
                                + ", ".join(f"lane {lane} command {index} {row[0]:05x} {row[1]}"
                                            if row else f"lane {lane} none"
                                            for lane, (index, row) in enumerate(heads)))
                continue
            lane = matches[0]
            index, _ = next_row(lane)
            row_next[lane] += 1
            if row_next[lane] == len(expected[lane][index]["rows"]):
                last_row_cycle[lane][index] = cycle
            continue
        if words[0] != "done":
            failures.append(f"unparsed line '{line}'")
            continue
        cycle, record = int(words[1]), int(words[2], 16)
        lane = 0 if (record & 3) == 0 else 1
        if position[lane] >= len(expected[lane]):
            failures.append(f"cycle {cycle}: record {record:x} beyond the commands of lane {lane}")
            continue
        index = position[lane]
        command = expected[lane][index]
        position[lane] += 1
        if record != command["done"]:
            failures.append(f"cycle {cycle}: record {record:x}, expected {command['done']:x} "
                            f"(lane {lane} command {index})")
        if not command["rows"]:
            continue
        if index not in last_row_cycle[lane]:
            written = row_next[lane] if next_row(lane)[0] == index else 0
            failures.append(f"cycle {cycle}: lane {lane} command {index} record with {written} "
                            f"of {len(command['rows'])} rows written")
            continue
        if args.same_cycle and cycle != last_row_cycle[lane][index]:
            failures.append(f"cycle {cycle}: record after its last row "
                            f"(cycle {last_row_cycle[lane][index]})")
    for lane in range(2):
        index, _ = next_row(lane)
        if index is not None:
            failures.append(f"lane {lane}: rows from command {index} on not written")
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
