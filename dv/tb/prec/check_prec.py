#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check_prec.py : precoder output check against numpy models
# ----------------------------------------------------------------------------
"""Compare out.txt of tb_prec with the bit-true model of the precoder
specification and with a float64 reference of x = F s."""

import json
import sys

import numpy as np

NUM_PRB = 273
SC_PER_PRB = 12
NUM_SC = NUM_PRB * SC_PER_PRB


def saturate(value):
    return np.clip(value, -32768, 32767)


def precode_symbol(data, num, k, layers):
    """Bit-true and float64 outputs of one symbol, shape (NUM_SC, ant)."""
    valid = data[f"s{num}_valid"]
    prb_layers = data[f"s{num}_prb_layers"]
    f_re = data[f"s{num}_f_re"]
    f_im = data[f"s{num}_f_im"]
    exponent = data[f"s{num}_exponent"]
    s_re = data[f"s{num}_re{k}"][:, :layers]
    s_im = data[f"s{num}_im{k}"][:, :layers]
    ant = f_re.shape[1]
    prb_of_sc = np.repeat(np.arange(NUM_PRB), SC_PER_PRB)
    sc_alloc = np.nonzero(valid[prb_of_sc])[0]
    prb = prb_of_sc[sc_alloc]

    mask = np.arange(layers)[None, :] < prb_layers[prb][:, None]
    s_re = np.where(mask, s_re, 0)[:, None, :]
    s_im = np.where(mask, s_im, 0)[:, None, :]
    fr = f_re[prb]
    fi = f_im[prb]
    e = exponent[prb][:, None]

    # Bit-true: drop 6 product bits, sum, round half up at 9 + e bits, saturate
    prod_re = fr * s_re - fi * s_im
    prod_im = fr * s_im + fi * s_re
    acc_re = np.sum(prod_re >> 6, axis=2)
    acc_im = np.sum(prod_im >> 6, axis=2)
    exact_re = saturate((acc_re + (1 << (8 + e))) >> (9 + e))
    exact_im = saturate((acc_im + (1 << (8 + e))) >> (9 + e))

    # float64: x = F s with F = f 2^-(15+e) and s = v / 4096, in units of 2^-12
    f_c = (fr + 1j * fi) * np.power(2.0, -(15 + e))[:, :, None]
    s_c = (s_re + 1j * s_im) / 4096.0
    x = np.sum(f_c * s_c, axis=2) * 4096.0
    float_re = saturate(np.floor(x.real + 0.5))
    float_im = saturate(np.floor(x.imag + 0.5))

    out_re = np.zeros((NUM_SC, ant), dtype=np.int64)
    out_im = np.zeros((NUM_SC, ant), dtype=np.int64)
    ref_re = np.zeros((NUM_SC, ant), dtype=np.int64)
    ref_im = np.zeros((NUM_SC, ant), dtype=np.int64)
    out_re[sc_alloc] = exact_re
    out_im[sc_alloc] = exact_im
    ref_re[sc_alloc] = float_re.astype(np.int64)
    ref_im[sc_alloc] = float_im.astype(np.int64)
    return out_re, out_im, ref_re, ref_im, sc_alloc


def expected_slot(data, meta, entry, stats):
    """Expected beats of one slot: re, im (beats, 16), user (beats,), last (beats,)."""
    ant, layers, nsym = meta["ant"], meta["layers"], meta["symbols"]
    groups = ant // 16
    num = entry["num"]
    res, ims, user, last = [], [], [], []
    error_from = None
    for k in range(nsym):
        out_re, out_im, ref_re, ref_im, sc_alloc = precode_symbol(data, num, k, layers)
        diff = np.maximum(np.abs(out_re - ref_re), np.abs(out_im - ref_im))
        stats["max_float_diff"] = max(stats["max_float_diff"], int(diff.max()))
        stats["float_diff_count"] += int(np.count_nonzero(diff))
        stats["samples"] += out_re.size
        stats["saturated"] += int(np.count_nonzero(np.abs(out_re) >= 32767)
                                  + np.count_nonzero(np.abs(out_im) >= 32767))
        if entry["kind"] == "frame" and k == entry["symbol"]:
            error_from = (k * NUM_SC + int(sc_alloc[entry["index"]])) * groups
        if entry["kind"] == "zero":
            error_from = 0
        res.append(out_re.reshape(NUM_SC * groups, 16))
        ims.append(out_im.reshape(NUM_SC * groups, 16))
        symbol_last = np.zeros(NUM_SC * groups, dtype=bool)
        symbol_last[-1] = True
        last.append(symbol_last)
    re = np.concatenate(res)
    im = np.concatenate(ims)
    last = np.concatenate(last)
    user = np.full(re.shape[0], num, dtype=np.int64)
    user[0] |= 1 << 8
    if error_from is not None:
        re[error_from:] = 0
        im[error_from:] = 0
        user[error_from:] |= 1 << 9
    return re, im, user, last


def parse(path):
    epochs = [{"beats": [], "events": [], "seen": []}]
    summary = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "O":
                epochs[-1]["beats"].append((words[1], int(words[2], 16), int(words[3])))
            elif words[0] == "E":
                epochs[-1]["events"].append([int(words[1]), int(words[2]), int(words[3])])
            elif words[0] == "R":
                epochs.append({"beats": [], "events": [], "seen": []})
            elif words[0] == "S":
                epochs[-1]["seen"].append(int(words[1]))
            elif words[0] in ("C", "P"):
                summary[words[0]] = [int(w) for w in words[1:]]
            elif words[0] == "A":
                summary["A"] = [int(words[1])]
            elif words[0] == "F":
                summary["F"] = [int(words[1])]
            else:
                raise SystemExit(f"check_prec: cannot parse line '{line.strip()}'")
    return epochs, summary


def decode(beats):
    count = len(beats)
    re = np.zeros((count, 16), dtype=np.int64)
    im = np.zeros((count, 16), dtype=np.int64)
    user = np.zeros(count, dtype=np.int64)
    last = np.zeros(count, dtype=bool)
    for n, (text, usr, lst) in enumerate(beats):
        raw = bytes.fromhex(text.rjust(128, "0"))[::-1]
        words = np.frombuffer(raw, dtype="<i2").reshape(16, 2)
        re[n] = words[:, 0]
        im[n] = words[:, 1]
        user[n] = usr
        last[n] = lst != 0
    return re, im, user, last


def main():
    data = np.load("scenario.npz")
    meta = json.loads(str(data["meta"]))
    epochs, summary = parse("out.txt")
    errors = []
    stats = {"max_float_diff": 0, "float_diff_count": 0, "samples": 0, "saturated": 0}
    groups = meta["ant"] // 16

    if len(epochs) != len(meta["epochs"]):
        errors.append(f"{len(epochs)} reset epochs seen, {len(meta['epochs'])} expected")
    for number, (seen, want) in enumerate(zip(epochs, meta["epochs"])):
        final = number == len(meta["epochs"]) - 1
        parts = [expected_slot(data, meta, entry, stats) for entry in want["slots"]]
        kinds = [entry["kind"] for entry in want["slots"]]
        exp_re = np.concatenate([p[0] for p in parts])
        exp_im = np.concatenate([p[1] for p in parts])
        exp_user = np.concatenate([p[2] for p in parts])
        exp_last = np.concatenate([p[3] for p in parts])
        got_re, got_im, got_user, got_last = decode(seen["beats"])
        if final and len(got_re) != len(exp_re):
            errors.append(f"epoch {number}: {len(got_re)} beats, {len(exp_re)} expected")
        if len(got_re) > len(exp_re):
            errors.append(f"epoch {number}: {len(got_re)} beats, more than {len(exp_re)}")
        count = min(len(got_re), len(exp_re))

        # An aborted slot matches up to its first error beat and is zero with error after it
        offset = 0
        for kind, part in zip(kinds, parts):
            size = part[0].shape[0]
            if kind == "abort":
                window = slice(offset, min(offset + size, count))
                flagged = np.nonzero(got_user[window] & (1 << 9))[0]
                if flagged.size == 0:
                    errors.append(f"epoch {number}: aborted slot has no error beat")
                else:
                    start = offset + int(flagged[0])
                    exp_re[start:offset + size] = 0
                    exp_im[start:offset + size] = 0
                    exp_user[start:offset + size] |= 1 << 9
                    print(f"check_prec: abort took effect at beat {start - offset} of the slot")
            offset += size

        bad = np.nonzero((got_re[:count] != exp_re[:count]).any(axis=1)
                         | (got_im[:count] != exp_im[:count]).any(axis=1)
                         | (got_user[:count] != exp_user[:count])
                         | (got_last[:count] != exp_last[:count]))[0]
        if bad.size:
            first = int(bad[0])
            sc = (first // groups) % NUM_SC
            errors.append(
                f"epoch {number}: {bad.size} beats differ, first at beat {first} (subcarrier {sc},"
                f" group {first % groups}): user {got_user[first]:#x} expected {exp_user[first]:#x},"
                f" lane 0 ({got_re[first, 0]}, {got_im[first, 0]}) expected"
                f" ({exp_re[first, 0]}, {exp_im[first, 0]})")
        if final and seen["events"] != want["events"]:
            errors.append(f"epoch {number}: events {seen['events']} expected {want['events']}")
        if final and seen["seen"] != want["seen"]:
            errors.append(f"epoch {number}: slot starts {seen['seen']} expected {want['seen']}")
        if not final and seen["seen"] != want["seen"][:len(seen["seen"])]:
            errors.append(f"epoch {number}: slot starts {seen['seen']} not a prefix of {want['seen']}")
        if not final and seen["events"] != want["events"][:len(seen["events"])]:
            errors.append(f"epoch {number}: events {seen['events']} not a prefix of {want['events']}")

    if "P" not in summary or "C" not in summary:
        errors.append("out.txt has no summary lines")
    else:
        framing, discard = summary["P"]
        if framing != meta["framing"] or discard != meta["discard"]:
            errors.append(f"framing/discard pulses {framing}/{discard}, expected "
                          f"{meta['framing']}/{meta['discard']}")
        first, last = summary["C"]
        beats = len(epochs[-1]["beats"])
        rate = beats / groups / max(1, last - first + 1)
        print(f"check_prec: output rate {rate:.4f} RE per cycle over {last - first + 1} cycles"
              f" (target {1 / groups:.4f}, output stall {meta['out_stall']}%)")
        if meta["case"] == "rate" and rate < 0.995 / groups:
            errors.append(f"output rate {rate:.4f} RE per cycle below {0.995 / groups:.4f}")

    print(f"check_prec: {stats['samples']} model samples, {stats['saturated']} saturated parts,"
          f" bit-true model against float64: {stats['float_diff_count']} differ,"
          f" largest {stats['max_float_diff']} LSB")
    if stats["max_float_diff"] > 1:
        errors.append("bit-true model is more than 1 LSB from the float64 reference")
    for error in errors:
        print("check_prec: " + error)
    if errors:
        print("TEST FAILED")
        return 1
    print("check_prec: all beats and events match")
    return 0


if __name__ == "__main__":
    sys.exit(main())
