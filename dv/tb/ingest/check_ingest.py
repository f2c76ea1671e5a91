#!/usr/bin/env python3
# ============================================================================
# check_ingest.py : compare ingest events and store readback with the model
# ============================================================================

import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ingest_model  # noqa: E402


def main():
    setup = json.load(open("checks.json"))
    groups = setup["ant"] // 16
    num_sc = setup["sc"]
    num_prb = num_sc // 12
    entries = ingest_model.read_stream("stream.txt")
    answers = ingest_model.read_answers("answers.txt")
    model = ingest_model.Model(setup["ant"], num_sc).run(entries, answers)
    errors = []

    # Event log
    queries, events, dones, releases, marks, frame_marks, resets = [], [], [], [], {}, {}, []
    finished = False
    last_done = {}
    last_release = {}
    last_reset = -1
    port_stalls = None
    for raw in open("events.txt"):
        words = raw.split()
        if not words:
            continue
        kind, values = words[0], [int(word) for word in words[1:]]
        if kind == "Q":
            queries.append(values[1])
        elif kind == "E":
            events.append(tuple(values[1:]))
        elif kind == "D":
            dones.append(tuple(values[1:]))
            last_done[tuple(values[1:])] = values[0]
        elif kind == "R":
            releases.append((values[0], values[1], values[2]))
            last_release[tuple(values[1:])] = values[0]
        elif kind == "M":
            marks[values[1]] = values[0]
        elif kind == "N":
            frame_marks[values[1]] = values[0]
        elif kind == "X":
            resets.append(values[0])
            last_reset = values[0]
        elif kind == "S":
            port_stalls = values[0]
        elif kind == "F":
            finished = True
        else:
            errors.append(f"events.txt: unparsed line {raw.strip()}")
    if not finished:
        errors.append("events.txt: the testbench did not finish")
    if port_stalls is None:
        errors.append("events.txt: no port stall count")

    if queries != model.queries:
        errors.append(f"queries {queries} differ from the model {model.queries}")
    expect_events = model.events
    if len(events) != len(expect_events):
        errors.append(f"{len(events)} slot events, the model has {len(expect_events)}")
    for index, (got, want) in enumerate(zip(events, expect_events)):
        if got[0] != want[0] or got[2] != want[2] or (
                want[0] in (ingest_model.ACCEPTED, ingest_model.CORRUPT) and got[1] != want[1]):
            errors.append(f"slot event {index}: {got} differs from the model {want}")
            break
    if dones != model.dones:
        errors.append(f"{len(dones)} symbol-done events differ from the model's {len(model.dones)}")

    # Held regions: completed after the last reset and not released since
    expect_held = set()
    for region, cycle in last_done.items():
        if cycle > last_reset and cycle > last_release.get(region, -1):
            expect_held.add(region)

    # Store readback
    held = set()
    seen_rows = set()
    seen_prbs = set()
    for raw in open("readback.txt"):
        words = raw.split()
        if not words:
            continue
        if words[0] == "H":
            held.add((int(words[1]), int(words[2])))
        elif words[0] == "A":
            buffer, symbol, sc, group = (int(word) for word in words[1:5])
            key = (buffer, symbol, sc, group)
            seen_rows.add(key)
            want = model.rows.get(key)
            if want is None or int(words[5], 16) != int(want, 16):
                errors.append(f"row {key}: data differs from the model")
        elif words[0] == "P":
            buffer, symbol, prb = (int(word) for word in words[1:4])
            seen_prbs.add((buffer, symbol, prb))
            word = int(words[4], 16)
            for group in range(4):
                got = (word >> (64 * group)) & ((1 << 64) - 1)
                want = model.exps.get((buffer, symbol, prb, group), None) if group < groups else 0
                if want is None or got != want:
                    errors.append(f"exponent word {(buffer, symbol, prb)} group {group} differs")
                    break
        else:
            errors.append(f"readback.txt: unparsed line {raw.strip()}")
        if len(errors) > 20:
            break
    if held != expect_held:
        errors.append(f"held regions {sorted(held)} differ from the expected {sorted(expect_held)}")
    expect_rows = {(b, s, k, g) for b, s in held for k in range(num_sc) for g in range(groups)}
    if seen_rows != expect_rows:
        errors.append(f"{len(seen_rows)} rows read back, {len(expect_rows)} expected")
    expect_prbs = {(b, s, p) for b, s in held for p in range(num_prb)}
    if seen_prbs != expect_prbs:
        errors.append(f"{len(seen_prbs)} exponent words read back, {len(expect_prbs)} expected")
    if not held:
        errors.append("no region was read back")

    # Timing checks
    for check in setup["checks"]:
        if check["type"] == "line_rate":
            first, last = marks.get(check["first"]), marks.get(check["last"])
            if first is None or last is None or last - first != check["beats"] - 1:
                errors.append(f"line rate: {check['beats']} beats took cycles {first} to {last}")
        elif check["type"] == "after_release":
            taken = frame_marks.get(check["mark"])
            region = (check["buffer"], check["symbol"])
            before = [cycle for cycle, b, s in releases if (b, s) == region and
                      taken is not None and cycle < taken]
            if taken is None or not before or taken != before[-1] + 1:
                errors.append(f"region {region}: first beat at {taken}, release at "
                              f"{before[-1] if before else None}")
        elif check["type"] == "no_stall":
            if port_stalls != 0:
                errors.append(f"port stalled in {port_stalls} cycles, none allowed")
        elif check["type"] == "first_after_reset":
            taken = marks.get(check["mark"])
            if taken is None or taken not in resets:
                errors.append(f"slot start after reset taken at {taken}, reset left at {resets}")

    waits = sum(1 for check in setup["checks"] if check["type"] == "after_release")
    print(f"check_ingest: {len(queries)} queries, {len(events)} slot events, {len(dones)} symbols, "
          f"{len(held)} regions and {len(seen_rows)} rows read back, {waits} release waits, "
          f"{port_stalls} port stall cycles")
    for error in errors[:20]:
        print("ERROR:", error)
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
