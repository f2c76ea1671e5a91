#!/usr/bin/env python3
# ============================================================================
# check_demap.py : bit-exact check of zm_demap dumps
# ============================================================================

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from zm_model import demap, report  # noqa: E402
from zm_model.report import CheckError  # noqa: E402

LANES = ("lane0.txt", "lane1.txt")
HEADER = ("tag", "symbol", "layer", "pass", "final", "erasure", "mod", "prb")
LLR_PER_BEAT = 64


# ----------------------------------------------------------------------------
# Stimulus and model
# ----------------------------------------------------------------------------
def read_lane(path):
    """Complete blocks of one lane per epoch; a block cut by a reset is dropped."""
    epochs = [[]]
    current = None
    for number, line in report.read_lines(path):
        fields = report.int_fields(line, 26, path, number)
        header = dict(zip(HEADER, fields[2:10]))
        if header["mod"] not in demap.CONSTANTS:
            raise CheckError(f"{path}:{number}: modulation {header['mod']} is not 2, 4, 6 or 8")
        if current is None:
            current = {"line": number, "header": header, "samples": []}
        elif current["header"] != header:
            raise CheckError(f"{path}:{number}: block header changes inside a block")
        current["samples"].extend(fields[10 + 4 * k:14 + 4 * k] for k in range(4))
        if len(current["samples"]) == 12 * header["prb"]:
            epochs[-1].append(current)
            current = None
        if fields[1] == 1:
            epochs.append([])
            current = None
    if current is not None:
        raise CheckError(f"{path}: the last block is incomplete")
    return epochs


def model_lane(epochs):
    for blocks in epochs:
        table = demap.DeltaTable()
        for block in blocks:
            header = block["header"]
            samples = np.array(block["samples"], dtype=np.int64)
            block["codes"] = demap.llr_codes(samples[:, 0], samples[:, 1], samples[:, 3],
                                             samples[:, 2], header["mod"],
                                             bool(header["erasure"]))
            if header["final"]:
                continue
            mean_re, mean_im, variance = demap.soft_symbols(block["codes"], header["mod"])
            block["soft"] = (mean_re, mean_im, variance)
            block["delta"] = table.update(header["tag"], header["layer"], header["pass"],
                                          header["symbol"], int(variance.sum()), len(samples))


# ----------------------------------------------------------------------------
# Dumps
# ----------------------------------------------------------------------------
def read_blocks(path, fixed_fields, per_line, last_field):
    """Lines grouped into blocks by the last flag."""
    blocks = []
    current = []
    for number, line in report.read_lines(path):
        fields = report.int_fields(line, fixed_fields + per_line, path, number)
        current.append((number, fields))
        if fields[last_field]:
            blocks.append(current)
            current = []
    if current:
        raise CheckError(f"{path}: {len(current)} lines after the final last")
    return blocks


def interleave(expected_by_lane, seen, same_header, name, result, complete):
    """Match seen items to the heads of the two lane queues, in order."""
    heads = [0, 0]
    pairs = []
    for item in seen:
        options = [lane for lane in (0, 1) if heads[lane] < len(expected_by_lane[lane])
                   and same_header(expected_by_lane[lane][heads[lane]], item)]
        if not options:
            result.fail(f"{name}: {describe(item)} matches neither lane's next block")
            return pairs
        lane = options[0]
        pairs.append((lane, expected_by_lane[lane][heads[lane]], item))
        heads[lane] += 1
    if complete:
        for lane in (0, 1):
            left = len(expected_by_lane[lane]) - heads[lane]
            if left:
                result.fail(f"{name}: lane {lane} has {left} blocks that never left, the first "
                            f"from {LANES[lane]}:{expected_by_lane[lane][heads[lane]]['line']}")
    return pairs


def describe(item):
    return "item " + " ".join(str(value) for value in item["key"])


def block_key(header):
    return (header["tag"], header["symbol"], header["layer"], header["pass"])


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def check_llr(result, lanes, epoch, complete, blocks):
    expected = [[block for block in lanes[lane][epoch] if block["header"]["final"]]
                for lane in (0, 1)]
    seen = [block for block in blocks if block[0][1][0] == epoch]
    items = [{"key": tuple(block[0][1][1:6]), "beats": block} for block in seen]
    pairs = interleave(expected, items,
                       lambda block, item: block_key(block["header"]) + (
                           block["header"]["erasure"],) == item["key"],
                       f"llr.txt epoch {epoch}", result, complete)
    for lane, block, item in pairs:
        header = block["header"]
        qm = header["mod"]
        flat = block["codes"].reshape(-1)
        beats = -(-flat.size // LLR_PER_BEAT)
        if len(item["beats"]) != beats:
            result.fail(f"llr.txt:{item['beats'][0][0]}: block of {len(item['beats'])} beats, "
                        f"expected {beats}")
            continue
        for index, (number, fields) in enumerate(item["beats"]):
            words = flat[index * LLR_PER_BEAT:(index + 1) * LLR_PER_BEAT]
            keep = len(words)
            result.compare((0, int(index == beats - 1), keep), (fields[6], fields[7], fields[8]),
                           f"llr.txt:{number} (error, last, keep_count)")
            codes = list(words) + [0] * (LLR_PER_BEAT - keep)
            for byte in range(LLR_PER_BEAT):
                position = index * LLR_PER_BEAT + byte
                if position < flat.size:
                    sample, bit = divmod(position, qm)
                    re, im, exp, mant = block["samples"][sample]
                    case = (f"llr.txt:{number} byte {byte}: lane {lane} block from "
                            f"{LANES[lane]}:{block['line']} Qm={qm} erasure="
                            f"{header['erasure']} sample {sample} y=({re},{im}) "
                            f"w=(mant {mant}, exp {exp}) bit b{bit} code")
                else:
                    case = f"llr.txt:{number} byte {byte} outside keep"
                result.compare(int(codes[byte]), fields[9 + byte], case)


def check_soft(result, lanes, epoch, complete, blocks):
    expected = [[block for block in lanes[lane][epoch] if not block["header"]["final"]]
                for lane in (0, 1)]
    seen = [block for block in blocks if block[0][1][0] == epoch]
    items = [{"key": tuple(block[0][1][2:6]), "beats": block} for block in seen]
    pairs = interleave(expected, items,
                       lambda block, item: block_key(block["header"]) == item["key"],
                       f"soft.txt epoch {epoch}", result, complete)
    for lane, block, item in pairs:
        mean_re, mean_im, variance = block["soft"]
        beats = len(mean_re) // 4
        if len(item["beats"]) != beats:
            result.fail(f"soft.txt:{item['beats'][0][0]}: block of {len(item['beats'])} beats, "
                        f"expected {beats}")
            continue
        for index, (number, fields) in enumerate(item["beats"]):
            result.compare((lane, int(index == beats - 1)), (fields[1], fields[6]),
                           f"soft.txt:{number} (lane, last)")
            for k in range(4):
                sample = 4 * index + k
                codes = " ".join(str(int(code)) for code in block["codes"][sample])
                re, im, exp, mant = block["samples"][sample]
                case = (f"soft.txt:{number} lane {lane} block from {LANES[lane]}:{block['line']} "
                        f"Qm={block['header']['mod']} sample {sample} y=({re},{im}) "
                        f"w=(mant {mant}, exp {exp}) codes [{codes}] (mean re, mean im, var)")
                result.compare((int(mean_re[sample]), int(mean_im[sample]),
                                int(variance[sample])),
                               tuple(fields[7 + 3 * k:10 + 3 * k]), case)


def check_delta(result, lanes, epoch, complete, records):
    expected = [[block for block in lanes[lane][epoch] if not block["header"]["final"]]
                for lane in (0, 1)]
    items = [{"key": tuple(fields[1:5]), "line": number, "value": (fields[6], fields[5])}
             for number, fields in records if fields[0] == epoch]
    pairs = interleave(expected, items,
                       lambda block, item: block_key(block["header"]) == item["key"],
                       f"delta.txt epoch {epoch}", result, complete)
    for lane, block, item in pairs:
        result.compare(tuple(int(value) for value in block["delta"]), item["value"],
                       f"delta.txt:{item['line']} lane {lane} record of block from "
                       f"{LANES[lane]}:{block['line']} (mant, exp)")


def check(result, folder):
    lanes = [read_lane(str(folder / name)) for name in LANES]
    if not any(lanes[0]) and not any(lanes[1]):
        raise CheckError("no complete input block in lane0.txt or lane1.txt")
    for epochs in lanes:
        model_lane(epochs)
    epoch_count = max(len(lanes[0]), len(lanes[1]))
    for epochs in lanes:
        epochs.extend([] for _ in range(epoch_count - len(epochs)))

    llr_blocks = read_blocks(str(folder / "llr.txt"), 9, LLR_PER_BEAT, 7)
    soft_blocks = read_blocks(str(folder / "soft.txt"), 7, 12, 6)
    records = [(number, report.int_fields(line, 7, str(folder / "delta.txt"), number))
               for number, line in report.read_lines(str(folder / "delta.txt"))]
    for epoch in range(epoch_count):
        # blocks still in flight at a reset are dropped, so only the last epoch must be whole
        complete = epoch == epoch_count - 1
        check_llr(result, lanes, epoch, complete, llr_blocks)
        check_soft(result, lanes, epoch, complete, soft_blocks)
        check_delta(result, lanes, epoch, complete, records)
    stray = {fields[0] for _, fields in records} | \
            {block[0][1][0] for block in llr_blocks + soft_blocks}
    stray = sorted(epoch for epoch in stray if not 0 <= epoch < epoch_count)
    if stray:
        result.fail(f"output in epochs {stray} that the stimulus does not have")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--folder", default=".")
    arguments = parser.parse_args()
    return report.run("zm_demap", lambda result: check(result, pathlib.Path(arguments.folder)))


if __name__ == "__main__":
    sys.exit(main())
