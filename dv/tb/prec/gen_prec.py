#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_prec.py : weight and symbol vectors for the precoder testbench
# ----------------------------------------------------------------------------
"""Write weights.txt, symbols.txt, tb_config.txt and scenario.npz into the
current folder for one test case of tb_prec."""

import argparse
import json

import numpy as np

NUM_PRB = 273
SC_PER_PRB = 12

WEIGHT_ROW = 0
WEIGHT_JOB = 1


def make_jobs(rng, count, total_prb, layers, first_tag, gaps):
    """Disjoint PRB ranges, listed in random order."""
    cuts = np.sort(rng.choice(np.arange(1, total_prb), size=count - 1, replace=False))
    bounds = np.concatenate(([0], cuts, [total_prb]))
    offset = int(rng.integers(0, NUM_PRB - total_prb + 1))
    jobs = []
    for j in range(count):
        start = int(bounds[j]) + offset
        length = int(bounds[j + 1] - bounds[j])
        # leave a gap inside the allocation now and then
        if gaps and length > 2 and rng.random() < 0.5:
            length -= 1
        jobs.append({"tag": first_tag + j, "prb_start": start, "prb_count": length,
                     "layers": int(rng.integers(1, layers + 1))})
    jobs[0]["layers"] = layers
    order = rng.permutation(count)
    return [jobs[i] for i in order]


def make_slot(rng, num, jobs, ant, layers, mode):
    valid = np.zeros(NUM_PRB, dtype=bool)
    prb_layers = np.zeros(NUM_PRB, dtype=np.int64)
    for job in jobs:
        rng_prb = slice(job["prb_start"], job["prb_start"] + job["prb_count"])
        valid[rng_prb] = True
        prb_layers[rng_prb] = job["layers"]
    if mode == "saturate":
        f_re = rng.choice([-32768, -32767, 32767, 30000, -30000], size=(NUM_PRB, ant, layers))
        f_im = rng.choice([-32768, -32767, 32767, 30000, -30000], size=(NUM_PRB, ant, layers))
        exponent = np.zeros(NUM_PRB, dtype=np.int64)
    else:
        f_re = np.clip(np.round(rng.normal(0, 6000, (NUM_PRB, ant, layers))), -32768, 32767)
        f_im = np.clip(np.round(rng.normal(0, 6000, (NUM_PRB, ant, layers))), -32768, 32767)
        exponent = rng.integers(0, 4, NUM_PRB)
        exponent[rng.integers(0, NUM_PRB, 8)] = 15
    return {"num": num, "jobs": jobs, "valid": valid, "prb_layers": prb_layers,
            "f_re": f_re.astype(np.int64), "f_im": f_im.astype(np.int64),
            "exponent": exponent.astype(np.int64)}


def weight_lines(slot, ant, layers, fail_tag=None, bare_tag=None):
    """The last field holds last in bit 0 and the failure mark of a job's last row in bit 1.
    The job bare_tag sends its record alone with aborted set, as zm_dlw does for a job that
    came aborted."""
    lines = []
    jobs = slot["jobs"]
    for j, job in enumerate(jobs):
        head = (job["tag"], slot["num"], job["prb_start"], job["prb_count"], job["layers"])
        if job["tag"] == bare_tag:
            lines.append((WEIGHT_JOB,) + head + (0, 0, 0, 2 | int(j == len(jobs) - 1), "0"))
            continue
        lines.append((WEIGHT_JOB,) + head + (0, 0, 0, 0, "0"))
        for prb in range(job["prb_start"], job["prb_start"] + job["prb_count"]):
            for a in range(ant):
                word = 0
                for l in range(layers):
                    re = int(slot["f_re"][prb, a, l]) & 0xFFFF
                    im = int(slot["f_im"][prb, a, l]) & 0xFFFF
                    word |= (re | (im << 16)) << (32 * l)
                job_last = prb == job["prb_start"] + job["prb_count"] - 1 and a == ant - 1
                last = int(j == len(jobs) - 1 and job_last)
                if job_last and job["tag"] == fail_tag:
                    last |= 2
                lines.append((WEIGHT_ROW,) + head + (prb, a, int(slot["exponent"][prb]), last,
                                                    f"{word:x}"))
    return lines


def symbol_values(rng, slot, symbols, mode):
    """Per symbol, the allocated REs' 16 lanes (re, im) as int64."""
    count = int(slot["valid"].sum()) * SC_PER_PRB
    values = []
    for _ in range(symbols):
        if mode == "saturate":
            re = rng.choice([-32768, 32767, -32767, 30000], size=(count, 16))
            im = rng.choice([-32768, 32767, -32767, 30000], size=(count, 16))
        else:
            level = np.array([-3, -1, 1, 3]) * 1295
            re = rng.choice(level, size=(count, 16))
            im = rng.choice(level, size=(count, 16))
            # lanes at or above the layer count carry garbage that must be ignored
            noise = rng.integers(-32768, 32768, size=(count, 16, 2))
            sc_layers = np.repeat(slot["prb_layers"][slot["valid"]], SC_PER_PRB)
            mask = np.arange(16)[None, :] >= sc_layers[:, None]
            re = np.where(mask, noise[:, :, 0], re)
            im = np.where(mask, noise[:, :, 1], im)
        values.append((re.astype(np.int64), im.astype(np.int64)))
    return values


def symbol_lines(slot_num, values, cut=None):
    """cut = (symbol, index, kind) stops or marks the stream for framing cases."""
    lines = []
    for k, (re, im) in enumerate(values):
        count = re.shape[0]
        for i in range(count):
            word = 0
            for l in range(16):
                word |= ((int(re[i, l]) & 0xFFFF) | ((int(im[i, l]) & 0xFFFF) << 16)) << (32 * l)
            start = int(k == 0 and i == 0)
            last = int(i == count - 1)
            if cut is not None and cut[0] == k and cut[1] == i:
                if cut[2] == "early_last":
                    lines.append((start, slot_num, 1, f"{word:x}"))
                    continue
                if cut[2] == "stop":
                    return lines
            lines.append((start, slot_num, last, f"{word:x}"))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="random")
    parser.add_argument("--ant", type=int, default=64)
    parser.add_argument("--layers", type=int, default=16)
    parser.add_argument("--symbols", type=int, default=3)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out-stall", type=int, default=0)
    parser.add_argument("--in-gap", type=int, default=0)
    parser.add_argument("--weight-gap", type=int, default=None)
    parser.add_argument("--abort-beat", type=int, default=None)
    parser.add_argument("--fail-when", choices=("before", "with", "after"), default="after")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    ant, layers, nsym = args.ant, args.layers, args.symbols
    groups = ant // 16
    beats_per_slot = nsym * NUM_PRB * SC_PER_PRB * groups
    weight_gap = args.in_gap if args.weight_gap is None else args.weight_gap
    config = {"out_stall": args.out_stall, "in_gap": args.in_gap, "weight_gap": weight_gap,
              "abort_beat": 0, "abort_tag": 0, "reset_beat": 0, "weight_restart": 0,
              "symbol_restart": 0}

    # Slots, weight beats and symbol beats of each case
    weights = []
    stream = []
    epochs = [{"slots": [], "events": []}]
    expect_discard = 0
    expect_framing = 0
    slots = {}

    def new_slot(num, count, total, first_tag, mode="random", gaps=True):
        jobs = make_jobs(rng, count, total, layers, first_tag, gaps)
        slot = make_slot(rng, num, jobs, ant, layers, mode)
        slot["values"] = symbol_values(rng, slot, nsym, mode)
        slots[num] = slot
        return slot

    def ok_events(slot, status=0):
        return [[job["tag"], slot["num"], status] for job in slot["jobs"]]

    case = args.case
    if case in ("random", "saturate"):
        first = new_slot(20, 3, 60, 1, case)
        second = new_slot(21, 2, 40, 9, case)
        for slot in (first, second):
            weights += weight_lines(slot, ant, layers)
            stream += symbol_lines(slot["num"], slot["values"])
            epochs[0]["slots"].append({"num": slot["num"], "kind": "normal"})
            epochs[0]["events"] += ok_events(slot)
        # an abort that names no held job has no effect
        config["abort_beat"] = 1000
        config["abort_tag"] = 200
    elif case == "rate":
        # full allocation, so that every subcarrier takes an input beat
        first = new_slot(5, 2, NUM_PRB, 1, gaps=False)
        second = new_slot(6, 1, NUM_PRB, 3, gaps=False)
        for slot in (first, second):
            weights += weight_lines(slot, ant, layers)
            stream += symbol_lines(slot["num"], slot["values"])
            epochs[0]["slots"].append({"num": slot["num"], "kind": "normal"})
            epochs[0]["events"] += ok_events(slot)
    elif case == "missing":
        lost = new_slot(40, 2, 30, 1)
        kept = new_slot(41, 2, 30, 5)
        after = new_slot(42, 1, 20, 9)
        weights += weight_lines(lost, ant, layers) + weight_lines(kept, ant, layers)
        weights += weight_lines(after, ant, layers)
        stream += symbol_lines(kept["num"], kept["values"])
        # stray beats between slots are dropped and flagged once
        stray = symbol_lines(kept["num"], [(v[0][1:3], v[1][1:3]) for v in kept["values"][:1]])
        stream += [(0,) + line[1:] for line in stray]
        expect_framing += 1
        # a slot start older than every held slot is discarded
        stream += symbol_lines(39, [(v[0][:5], v[1][:5]) for v in kept["values"][:1]])
        expect_discard += 1
        stream += symbol_lines(after["num"], after["values"])
        epochs[0]["slots"] += [{"num": 41, "kind": "normal"}, {"num": 42, "kind": "normal"}]
        epochs[0]["seen"] = [41, 39, 42]
        epochs[0]["events"] += ok_events(lost, 2) + ok_events(kept) + ok_events(after)
    elif case in ("frame", "startin"):
        bad = new_slot(60, 2, 30, 1)
        good = new_slot(61, 2, 30, 5)
        weights += weight_lines(bad, ant, layers) + weight_lines(good, ant, layers)
        symbol = min(1, nsym - 1)
        index = int(rng.integers(3, bad["values"][symbol][0].shape[0] - 3))
        kind = "early_last" if case == "frame" else "stop"
        stream += symbol_lines(bad["num"], bad["values"], (symbol, index, kind))
        stream += symbol_lines(good["num"], good["values"])
        expect_framing += 1
        epochs[0]["slots"] += [{"num": 60, "kind": "frame", "symbol": symbol, "index": index},
                               {"num": 61, "kind": "normal"}]
        epochs[0]["events"] += ok_events(bad, 3) + ok_events(good)
    elif case == "abort":
        hit = new_slot(70, 3, 45, 1)
        good = new_slot(71, 2, 30, 5)
        weights += weight_lines(hit, ant, layers) + weight_lines(good, ant, layers)
        stream += symbol_lines(hit["num"], hit["values"]) + symbol_lines(good["num"], good["values"])
        tag = hit["jobs"][1]["tag"]
        config["abort_beat"] = beats_per_slot // 2 + 77
        config["abort_tag"] = tag
        epochs[0]["slots"] += [{"num": 70, "kind": "abort"}, {"num": 71, "kind": "normal"}]
        epochs[0]["events"] += [[j["tag"], 70, 1 if j["tag"] == tag else 3] for j in hit["jobs"]]
        epochs[0]["events"] += ok_events(good)
    elif case == "abort_ready":
        good = new_slot(74, 2, 30, 1)
        hit = new_slot(75, 3, 45, 5)
        weights += weight_lines(good, ant, layers) + weight_lines(hit, ant, layers)
        stream += symbol_lines(good["num"], good["values"]) + symbol_lines(hit["num"], hit["values"])
        tag = hit["jobs"][2]["tag"]
        config["abort_beat"] = args.abort_beat or beats_per_slot // 2
        config["abort_tag"] = tag
        epochs[0]["slots"] += [{"num": 74, "kind": "normal"}, {"num": 75, "kind": "zero"}]
        epochs[0]["events"] += ok_events(good)
        epochs[0]["events"] += [[j["tag"], 75, 1 if j["tag"] == tag else 3] for j in hit["jobs"]]
    elif case == "bare":
        # the last job of a slot comes as an aborted record without rows and closes the slot
        hit = new_slot(94, 3, 45, 1)
        good = new_slot(95, 2, 30, 5)
        bare = hit["jobs"][-1]["tag"]
        weights += weight_lines(hit, ant, layers, bare_tag=bare) + weight_lines(good, ant, layers)
        stream += symbol_lines(hit["num"], hit["values"]) + symbol_lines(good["num"], good["values"])
        epochs[0]["slots"] += [{"num": 94, "kind": "zero"}, {"num": 95, "kind": "normal"}]
        epochs[0]["events"] += [[j["tag"], 94, 1 if j["tag"] == bare else 3] for j in hit["jobs"]]
        epochs[0]["events"] += ok_events(good)
    elif case == "fail":
        # the failure arrives before, with or after the slot start is offered
        hit = new_slot(90, 3, 45, 1)
        good = new_slot(91, 2, 30, 5)
        failed = hit["jobs"][0] if args.fail_when == "before" else hit["jobs"][-1]
        hit_lines = weight_lines(hit, ant, layers, failed["tag"])
        weights += hit_lines + weight_lines(good, ant, layers)
        stream += symbol_lines(hit["num"], hit["values"]) + symbol_lines(good["num"], good["values"])
        config["symbol_wait"] = {"before": len(hit_lines), "with": len(hit_lines) - 1,
                                 "after": 0}[args.fail_when]
        epochs[0]["slots"] += [{"num": 90, "kind": "zero"}, {"num": 91, "kind": "normal"}]
        epochs[0]["events"] += [[j["tag"], 90, 4 if j["tag"] == failed["tag"] else 3]
                                for j in hit["jobs"]]
        epochs[0]["events"] += ok_events(good)
    elif case == "flush_loading":
        # one slot READY and the next one loading when the flush comes, a third slot after it
        ready = new_slot(100, 2, 30, 1)
        loading = new_slot(101, 3, 45, 5)
        after = new_slot(102, 2, 30, 9)
        ready_lines = weight_lines(ready, ant, layers)
        loading_lines = weight_lines(loading, ant, layers)
        weights += ready_lines + loading_lines
        config["flush_weight"] = len(ready_lines) + len(loading_lines) // 2
        config["weight_restart"] = len(weights)
        config["symbol_wait"] = len(weights)
        config["flush_cycles"] = 20
        weights += weight_lines(after, ant, layers)
        stream += symbol_lines(after["num"], after["values"])
        taken = [line[1] for line in loading_lines[:len(loading_lines) // 2] if line[0] == WEIGHT_JOB]
        epochs[0]["slots"].append({"num": 102, "kind": "normal"})
        epochs[0]["events"] += ok_events(ready, 1) + [[tag, 101, 1] for tag in taken]
        epochs[0]["events"] += ok_events(after)
    elif case == "flush_active":
        # flush in the middle of an active slot, while the next slot's weights are held
        active = new_slot(110, 3, 45, 1)
        after = new_slot(111, 2, 30, 5)
        weights += weight_lines(active, ant, layers)
        config["weight_restart"] = len(weights)
        weights += weight_lines(after, ant, layers)
        stream += symbol_lines(active["num"], active["values"])
        config["symbol_restart"] = len(stream)
        stream += symbol_lines(after["num"], after["values"])
        config["flush_beat"] = beats_per_slot // 2 + 33
        config["flush_cycles"] = 20
        epochs[0]["slots"] += [{"num": 110, "kind": "abort"}, {"num": 111, "kind": "normal"}]
        epochs[0]["events"] += ok_events(after, 1) + ok_events(active, 1) + ok_events(after)
    elif case == "reset":
        cut = new_slot(80, 2, 30, 1)
        after = new_slot(81, 2, 30, 5)
        weights += weight_lines(cut, ant, layers)
        config["weight_restart"] = len(weights)
        weights += weight_lines(after, ant, layers)
        stream += symbol_lines(cut["num"], cut["values"])
        config["symbol_restart"] = len(stream)
        stream += symbol_lines(after["num"], after["values"])
        config["reset_beat"] = beats_per_slot // 3 + 5
        epochs[0]["slots"].append({"num": 80, "kind": "normal"})
        epochs[0]["events"] = []
        epochs.append({"slots": [{"num": 81, "kind": "normal"}], "events": ok_events(after)})
    else:
        raise SystemExit(f"unknown case {case}")

    for epoch in epochs:
        epoch.setdefault("seen", [slot["num"] for slot in epoch["slots"]])

    config["weights"] = len(weights)
    config["symbols"] = len(stream)
    config["expect_beats"] = len(epochs[-1]["slots"]) * beats_per_slot
    config["expect_events"] = len(epochs[-1]["events"])
    config["max_cycles"] = 4 * (len(weights) * (1 + weight_gap // 5)
                                + config["expect_beats"] * len(epochs) * (1 + args.out_stall // 20)) + 20000

    with open("weights.txt", "w") as handle:
        for line in weights:
            handle.write(" ".join(str(x) for x in line) + "\n")
    with open("symbols.txt", "w") as handle:
        for line in stream:
            handle.write(" ".join(str(x) for x in line) + "\n")
    with open("tb_config.txt", "w") as handle:
        for name, value in config.items():
            handle.write(f"{name} {value}\n")

    arrays = {}
    for num, slot in slots.items():
        for key in ("valid", "prb_layers", "f_re", "f_im", "exponent"):
            arrays[f"s{num}_{key}"] = slot[key]
        for k, (re, im) in enumerate(slot["values"]):
            arrays[f"s{num}_re{k}"] = re
            arrays[f"s{num}_im{k}"] = im
    meta = {"ant": ant, "layers": layers, "symbols": nsym, "epochs": epochs,
            "discard": expect_discard, "framing": expect_framing, "case": case,
            "out_stall": args.out_stall}
    np.savez_compressed("scenario.npz", meta=json.dumps(meta), **arrays)


if __name__ == "__main__":
    main()
