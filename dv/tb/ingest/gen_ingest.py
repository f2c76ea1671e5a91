#!/usr/bin/env python3
# ============================================================================
# gen_ingest.py : stimulus and release plan for the ingest testbench
# ============================================================================

import argparse
import json
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ingest_model  # noqa: E402


# Stands for the last subcarrier of a group in an error position
LAST_SC = -1


class Slot:
    def __init__(self, num, accept=True, buffer=0, error=None, reset_at=None,
                 stray_before=0, gap=0, release_delay=0, line_rate=False, symbol_gap=0):
        self.num = num
        self.accept = accept
        self.buffer = buffer
        self.error = error
        self.reset_at = reset_at
        self.stray_before = stray_before
        self.gap = gap
        self.release_delay = release_delay
        self.line_rate = line_rate
        self.symbol_gap = symbol_gap


def build_case(case, rng, groups):
    config = {}
    top = groups - 1
    if case == "basic":
        slots = [Slot(10, buffer=0, stray_before=5), Slot(11, buffer=1), Slot(12, buffer=0),
                 Slot(13, buffer=1), Slot(14, buffer=0)]
        config["mem_ops"] = 3000
        config["mem_regions"] = 3
    elif case == "drop":
        slots = [Slot(20, buffer=0), Slot(21, accept=False), Slot(20, accept=False),
                 Slot(22, buffer=1, stray_before=7), Slot(23, accept=False), Slot(24, buffer=0)]
    elif case == "framing":
        slots = [Slot(30, buffer=0, error=("early_last", 3, 1, 17)), Slot(31, buffer=1),
                 Slot(32, buffer=0, error=("missing_last", 5, min(2, top))), Slot(33, buffer=0),
                 Slot(34, buffer=1, error=("start_inside", 7, 0, 0)), Slot(35, buffer=1),
                 Slot(36, buffer=0, error=("start_inside", 0, top, 40)), Slot(37, buffer=0),
                 Slot(38, buffer=1, error=("first_last",)), Slot(39, buffer=1),
                 Slot(40, buffer=0, error=("start_inside", 9, min(1, top), LAST_SC)),
                 Slot(41, buffer=1, error=("first_last",)), Slot(42, buffer=0),
                 Slot(43, buffer=1, error=("start_inside", 4, 0, 21)),
                 Slot(44, buffer=0, error=("first_last",)), Slot(45, buffer=1),
                 Slot(46, buffer=0, error=("start_inside", 0, 0, 1)), Slot(47, buffer=1),
                 Slot(48, buffer=0, error=("start_inside", 12, top, 0)),
                 Slot(49, accept=False),
                 Slot(50, buffer=1, error=("start_inside", 6, 0, 0)), Slot(51, buffer=0)]
    elif case == "backpressure":
        slots = [Slot(50, buffer=0), Slot(51, buffer=1), Slot(52, buffer=0, release_delay=150),
                 Slot(53, buffer=1, release_delay=90)]
    elif case == "gaps":
        slots = [Slot(60 + i, buffer=i % 2, gap=50, release_delay=rng.randrange(0, 40))
                 for i in range(5)]
        config["answer_wait"] = 12
        config["mem_ops"] = 2000
        config["mem_regions"] = 28
    elif case == "reset":
        slots = [Slot(70, buffer=0), Slot(71, buffer=1, reset_at=(5, top, 9)), Slot(72, buffer=1),
                 Slot(73, buffer=0)]
    elif case == "feedback":
        slots = [Slot(90, buffer=0), Slot(91, buffer=1)]
        config["mem_ops"] = 4000
        config["mem_regions"] = 2
    elif case == "paced":
        # Symbols arrive in bursts with idle gaps, as on the air interface
        slots = [Slot(100 + i, buffer=i % 2, symbol_gap=60) for i in range(8)]
        # Every answer two cycles late, the most the input FIFO absorbs
        config["answer_wait"] = 2
        config["answer_fixed"] = 1
        config["no_stall"] = 1
    elif case == "full":
        slots = [Slot(80, buffer=0, line_rate=True), Slot(81, buffer=1, line_rate=True),
                 Slot(82, buffer=0, line_rate=True)]
    else:
        raise SystemExit(f"unknown case {case}")
    return slots, config


def random_data(rng):
    return f"{rng.getrandbits(512):0128x}"


def build_stream(slots, groups, num_sc, rng, checks):
    entries = []
    answers = []
    mark = 0

    def new_mark():
        nonlocal mark
        mark += 1
        return mark

    def stray(count, gap):
        for _ in range(count):
            entries.append(ingest_model.Beat(gap, rng.randrange(2), 0, rng.randrange(256), 0,
                                             rng.getrandbits(64), random_data(rng)))

    for index, slot in enumerate(slots):
        stray(slot.stray_before, 0)
        answers.append((1 if slot.accept else 0, slot.buffer if slot.accept else 0))
        tail = None
        first_mark = last_mark = None
        total = ingest_model.NUM_SYMBOL * groups * num_sc
        count = 0
        for symbol in range(ingest_model.NUM_SYMBOL):
            for group in range(groups):
                for sc in range(num_sc):
                    count += 1
                    start = int(symbol == 0 and group == 0 and sc == 0)
                    last = int(sc == num_sc - 1)
                    number = slot.num if start else rng.randrange(256)
                    error = slot.error
                    if error and tail is None:
                        kind = error[0]
                        if kind == "early_last" and error[1:] == (symbol, group, sc):
                            last, tail = 1, 20
                        elif kind == "missing_last" and error[1:] == (symbol, group) and last:
                            last, tail = 0, 20
                        elif kind == "start_inside" and error[1:3] == (symbol, group) and (
                                error[3] == sc or (error[3] == LAST_SC and last)):
                            # The next slot starts on this beat
                            tail = 0
                            break
                        elif kind == "first_last" and start:
                            last, tail = 1, 20
                    beat_mark = 0
                    if sc == 0 and group == 0 and (symbol or start):
                        beat_mark = new_mark()
                    if count == total and slot.line_rate:
                        beat_mark = new_mark()
                        last_mark = beat_mark
                    if symbol == 1 and group == 0 and sc == 0:
                        first_mark = beat_mark
                    gap = 0
                    if slot.gap and rng.randrange(100) < slot.gap:
                        gap = rng.randrange(1, 4)
                    if slot.symbol_gap and group == 0 and sc == 0:
                        gap = slot.symbol_gap
                    entries.append(ingest_model.Beat(gap, last, start, number & 0xff, beat_mark,
                                                     rng.getrandbits(64), random_data(rng)))
                    if slot.reset_at == (symbol, group, sc):
                        entries.append(ingest_model.RESET)
                        checks.append({"type": "first_after_reset", "slot": slot.num})
                        tail = 0
                    if tail is not None:
                        if tail == 0:
                            break
                        tail -= 1
                if tail == 0:
                    break
            if tail == 0:
                break
        if slot.error and tail is None:
            raise SystemExit(f"case error: slot {slot.num} never reaches its error")
        if slot.error and slot.error[0] == "start_inside" and (
                index + 1 == len(slots) or slots[index + 1].stray_before):
            raise SystemExit(f"case error: no slot starts inside slot {slot.num}")
        # The binding round trip is outside the line-rate window, which starts
        # at the first beat of symbol 1
        if slot.line_rate and first_mark and last_mark:
            checks.append({"type": "line_rate", "first": first_mark, "last": last_mark,
                           "beats": total - groups * num_sc})
    return entries, answers


def release_plan(model, slots, entries):
    """Free every held region right before a later slot opens it."""
    delay_of_mark = {}
    slot_index = -1
    for entry in entries:
        if entry is not ingest_model.RESET and entry.start and entry.mark:
            slot_index += 1
        if entry is not ingest_model.RESET and entry.mark:
            delay_of_mark[entry.mark] = slots[min(slot_index, len(slots) - 1)].release_delay
    early_of_mark = {}
    slot_index = -1
    for entry in entries:
        if entry is not ingest_model.RESET and entry.start and entry.mark:
            slot_index += 1
        if entry is not ingest_model.RESET and entry.mark:
            early_of_mark[entry.mark] = slots[min(slot_index, len(slots) - 1)].line_rate
    held = {}
    dones = 0
    plan = []
    waits = []
    for item in model.log:
        if item[0] == "reset":
            held.clear()
        elif item[0] == "done":
            dones += 1
            held[item[1:3]] = dones
        elif item[0] == "open":
            region = item[1:3]
            if region in held:
                delay = delay_of_mark.get(item[3], 0)
                # A line-rate slot finds its regions freed as soon as they were full
                after = held[region] if early_of_mark.get(item[3]) else dones
                plan.append((after, delay, region[0], region[1]))
                del held[region]
                if delay and region[1] != 0:
                    waits.append({"type": "after_release", "mark": item[3],
                                  "buffer": region[0], "symbol": region[1]})
    plan.sort(key=lambda item: item[0])
    return plan, waits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--ant", type=int, default=64)
    parser.add_argument("--sc", type=int, default=3276)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    groups = args.ant // 16
    slots, config = build_case(args.case, rng, groups)
    checks = []
    if config.pop("no_stall", 0):
        checks.append({"type": "no_stall"})
    entries, answers = build_stream(slots, groups, args.sc, rng, checks)
    model = ingest_model.Model(args.ant, args.sc).run(entries, answers)
    if model.answers_used != len(answers):
        raise SystemExit("case error: answers not used as planned")
    plan, waits = release_plan(model, slots, entries)
    checks.extend(waits)

    # Reset checks name the first beat after the marker
    for position, entry in enumerate(entries):
        if entry is ingest_model.RESET:
            following = entries[position + 1]
            if not following.mark:
                raise SystemExit("case error: beat after reset carries no mark")
            for check in checks:
                if check["type"] == "first_after_reset" and "mark" not in check:
                    check["mark"] = following.mark
                    break

    beats = sum(1 for entry in entries if entry is not ingest_model.RESET)
    config.setdefault("max_cycles", 4 * beats + 200000)
    with open("stream.txt", "w") as handle:
        for entry in entries:
            handle.write("X\n" if entry is ingest_model.RESET else entry.line() + "\n")
    with open("answers.txt", "w") as handle:
        for accept, buffer in answers:
            handle.write(f"{accept} {buffer}\n")
    with open("release.txt", "w") as handle:
        for after, delay, buffer, symbol in plan:
            handle.write(f"{after} {delay} {buffer} {symbol}\n")
    with open("tb_config.txt", "w") as handle:
        for name, value in config.items():
            handle.write(f"{name} {value}\n")
    with open("checks.json", "w") as handle:
        json.dump({"ant": args.ant, "sc": args.sc, "case": args.case, "checks": checks}, handle,
                  indent=1)
    print(f"gen_ingest: {args.case}, {beats} beats, {len(answers)} slot starts, "
          f"{len(plan)} releases, {len(checks)} timing checks")


if __name__ == "__main__":
    main()
