#!/usr/bin/env python3
# ============================================================================
# check_dft.py : bit-exact check of zm_dft dumps
# ============================================================================

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from zm_model import dft, fixed, report  # noqa: E402
from zm_model.report import CheckError  # noqa: E402


def read_beats(path):
    beats = []
    for number, line in report.read_lines(path):
        words = line.split()
        if len(words) != 7:
            raise CheckError(f"{path}:{number}: expected 7 fields, found {len(words)}")
        inverse = report.hex_field(words[0], 1, path, number)
        block = report.hex_field(words[1], 9, path, number)
        last = report.hex_field(words[2], 1, path, number)
        samples = [report.hex_field(word, 8, path, number) for word in words[3:]]
        beats.append({"line": number, "inverse": inverse, "block": block, "last": last,
                      "samples": samples})
    return beats


def group_blocks(beats, path):
    blocks = []
    current = []
    for beat in beats:
        current.append(beat)
        if beat["last"]:
            blocks.append(current)
            current = []
    if current:
        raise CheckError(f"{path}: {len(current)} beats after the final last")

    result = []
    for beats_of_block in blocks:
        first = beats_of_block[0]
        prb_count = fixed.unpack_block_tag(first["block"])["prb_count"]
        size = 12 * prb_count
        if size not in dft.dft_sizes():
            raise CheckError(f"{path}:{first['line']}: prb_count {prb_count} is not a DFT size")
        if len(beats_of_block) != size // 4:
            raise CheckError(f"{path}:{first['line']}: block of {len(beats_of_block)} beats, "
                             f"size {size} needs {size // 4}")
        for beat in beats_of_block:
            if (beat["inverse"], beat["block"]) != (first["inverse"], first["block"]):
                raise CheckError(f"{path}:{beat['line']}: header changes inside a block")
        words = [word for beat in beats_of_block for word in beat["samples"]]
        parts = np.array([fixed.unpack_cplx16(word) for word in words], dtype=np.int64)
        result.append({"line": first["line"], "inverse": first["inverse"],
                       "block": first["block"], "size": size, "re": parts[:, 0],
                       "im": parts[:, 1]})
    return result


def check(result, arguments):
    inputs = group_blocks(read_beats(arguments.inputs), arguments.inputs)
    outputs = group_blocks(read_beats(arguments.outputs), arguments.outputs)
    if not inputs:
        raise CheckError(f"{arguments.inputs}: no input block")

    # blocks leave in arrival order, and only blocks begun before the resume beat may be lost
    cursor = 0
    beat_of_block = np.cumsum([0] + [block["size"] // 4 for block in inputs])
    for number, seen in enumerate(outputs):
        while cursor < len(inputs) and (inputs[cursor]["inverse"], inputs[cursor]["block"]) != \
                (seen["inverse"], seen["block"]):
            if beat_of_block[cursor] >= arguments.resume_beat:
                break
            cursor += 1
        if cursor >= len(inputs) or (inputs[cursor]["inverse"], inputs[cursor]["block"]) != \
                (seen["inverse"], seen["block"]):
            result.fail(f"output block {number} (line {seen['line']}, block "
                        f"{seen['block']:09x}) matches no pending input block")
            return
        source = inputs[cursor]
        cursor += 1
        expected_re, expected_im = dft.dft(source["re"], source["im"], bool(source["inverse"]))
        for index in range(source["size"]):
            case = (f"N={source['size']} {'IDFT' if source['inverse'] else 'DFT'} input block "
                    f"at {arguments.inputs}:{source['line']} (x[0]=({source['re'][0]},"
                    f"{source['im'][0]})) out[{index}] (re,im)")
            result.compare((int(expected_re[index]), int(expected_im[index])),
                           (int(seen["re"][index]), int(seen["im"][index])), case)
    missing = [block for position, block in enumerate(inputs[cursor:], cursor)
               if beat_of_block[position] >= arguments.resume_beat]
    if missing:
        result.fail(f"{len(missing)} input blocks have no output, the first at "
                    f"{arguments.inputs}:{missing[0]['line']}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--inputs", default="dft_in.hex")
    parser.add_argument("--outputs", default="dft_out.hex")
    parser.add_argument("--resume-beat", type=int, default=0,
                        help="input blocks that begin before this beat may be lost to a reset")
    arguments = parser.parse_args()
    return report.run("zm_dft", lambda result: check(result, arguments))


if __name__ == "__main__":
    sys.exit(main())
