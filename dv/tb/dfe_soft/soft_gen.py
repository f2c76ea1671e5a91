#!/usr/bin/env python3
# ============================================================================
# soft_gen.py : zm_dfe soft return test vectors and expected rows
# ============================================================================
"""Write the soft blocks, the commands of both lanes, the testbench settings
and the expected slot-store rows and records of one test into the current
folder.

The expected rows follow the zm_dfe specification, section 8.6: the means of
an OFDM block are the frequency-domain values themselves, and those of a
DFT-spread block pass through the bit-true forward transform of zm_dft.
"""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "dfe"))

import dfe_ref as dfe  # noqa: E402
from zm_model import dft as dft_model  # noqa: E402

DFT_PRBS = sorted(size // 12 for size in dft_model.dft_sizes())


def layer_count(value, layers):
    return 1 if value == 0 else min(value, layers)


def pack_soft_beat(means, variances, block):
    return dfe.pack([(dfe.array([dfe.cplx(re, im) for re, im in means], 32), 128),
                     (dfe.array(variances, 16), 64), (block, 33)])


def row_address(buffer, symbol, subcarrier):
    return dfe.pack([(buffer, 1), (symbol, 4), (subcarrier, 12)])


def draw_command(rng, args, lane, prb_count=None, waveform=None):
    if prb_count is None:
        if rng.integers(100) < args.dfts:
            choices = [p for p in DFT_PRBS if args.min_prb <= p <= args.max_prb]
            prb_count = int(rng.choice(choices))
            waveform = dfe.WAVE_DFTS
        else:
            prb_count = int(rng.integers(args.min_prb, args.max_prb + 1))
            waveform = dfe.WAVE_OFDM
    if args.full_layers:
        num_layers = args.layers
    elif args.max_layers:
        num_layers = int(rng.integers(1, args.max_layers + 1))
    else:
        num_layers = int(rng.choice([0, args.layers + 3] + list(range(1, args.layers + 1))))
    return {
        "tag": int(rng.integers(256)),
        "buffer": int(rng.integers(2)),
        "symbol": int(rng.integers(14)),
        "pass": 0 if lane == 0 else int(rng.integers(1, 3)),
        "final_pass": 0,
        "erasure": int(rng.integers(100) < args.erasure),
        "waveform": waveform,
        "num_layers": num_layers,
        "granule": int(rng.choice([4, 12])),
        "prb_start": int(rng.integers(0, 273 - prb_count + 1)),
        "prb_count": prb_count,
        "modulation": [int(rng.integers(4)) * 2 + 2 for _ in range(dfe.MAX_LAYER)],
    }


def command_blocks(rng, cmd, layers):
    """Soft beats of every layer block and the expected rows of the command."""
    active = layer_count(cmd["num_layers"], layers)
    count = 12 * cmd["prb_count"]
    beats = []
    freq = []
    for p in range(active):
        re = rng.integers(-6000, 6001, count)
        im = rng.integers(-6000, 6001, count)
        block = dfe.pack_block(cmd, p)
        for t in range(count // 4):
            means = list(zip(re[4 * t:4 * t + 4], im[4 * t:4 * t + 4]))
            variances = [int(v) for v in rng.integers(0, 1 << 14, 4)]
            beats.append((pack_soft_beat(means, variances, block), t == count // 4 - 1))
        if cmd["waveform"] == dfe.WAVE_DFTS and not cmd["erasure"]:
            re, im = dft_model.dft(re, im, inverse=False)
        freq.append((re, im))
    rows = []
    if not cmd["erasure"]:
        for n in range(count):
            values = [(int(freq[p][0][n]), int(freq[p][1][n])) if p < active else (0, 0)
                      for p in range(dfe.MAX_LAYER)]
            word = dfe.array([dfe.cplx(re, im) for re, im in values], 32)
            address = row_address(cmd["buffer"], cmd["symbol"], 12 * cmd["prb_start"] + n)
            rows.append((address, word))
    blocks = [beats[i * (count // 4):(i + 1) * (count // 4)] for i in range(active)]
    return blocks, rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--layers", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cmds", type=int, default=12, help="commands per lane")
    parser.add_argument("--lanes", type=int, default=2)
    parser.add_argument("--min-prb", type=int, default=1)
    parser.add_argument("--max-prb", type=int, default=12)
    parser.add_argument("--dfts", type=int, default=50, help="percent DFT-spread commands")
    parser.add_argument("--erasure", type=int, default=15, help="percent erasure commands")
    parser.add_argument("--full-layers", action="store_true", help="every command has L layers")
    parser.add_argument("--max-layers", type=int, default=0,
                        help="commands of 1 to this many layers")
    parser.add_argument("--full-dfts", action="store_true",
                        help="lane 1 starts with a 270-PRB DFT-spread command")
    parser.add_argument("--gap", type=int, default=20)
    parser.add_argument("--stall", type=int, default=30)
    parser.add_argument("--gnt-stall", type=int, default=30)
    parser.add_argument("--reset-at", type=int, default=0)
    parser.add_argument("--max-cycles", type=int, default=400000)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    commands = [[], []]
    lane_blocks = [[], []]
    expected = [[], []]
    for lane in range(args.lanes):
        for index in range(args.cmds):
            if lane == 1 and index == 0 and args.full_dfts:
                cmd = draw_command(rng, args, lane, 270, dfe.WAVE_DFTS)
                cmd["erasure"] = 0
            else:
                cmd = draw_command(rng, args, lane)
            blocks, rows = command_blocks(rng, cmd, args.layers)
            commands[lane].append(cmd)
            lane_blocks[lane].append(blocks)
            expected[lane].append({"done": dfe.pack_done(cmd), "erasure": cmd["erasure"],
                                   "rows": [[a, f"{w:x}"] for a, w in rows]})

    # Whole blocks of both lanes, each lane in its command order
    queues = [[block for blocks in lane_blocks[lane] for block in blocks] for lane in range(2)]
    beats = []
    while queues[0] or queues[1]:
        lane = int(rng.integers(2)) if queues[0] and queues[1] else (0 if queues[0] else 1)
        beats += queues[lane].pop(0)

    def write(name, words):
        pathlib.Path(name).write_text("".join(f"{word:x}\n" for word in words))

    write("soft.hex", [(int(last) << 225) | word for word, last in beats])
    write("cmds0.hex", [dfe.pack_eq_cmd(cmd) for cmd in commands[0]])
    write("cmds1.hex", [dfe.pack_eq_cmd(cmd) for cmd in commands[1]])
    settings = {
        "beats": len(beats),
        "cmds0": len(commands[0]),
        "cmds1": len(commands[1]),
        "dones": len(commands[0]) + len(commands[1]),
        "gap": args.gap,
        "stall": args.stall,
        "gnt_stall": args.gnt_stall,
        "reset_at": args.reset_at,
        "max_cycles": args.max_cycles,
    }
    pathlib.Path("tb_config.txt").write_text(
        "".join(f"{name} {value}\n" for name, value in settings.items()))
    pathlib.Path("expected.json").write_text(json.dumps(expected))


if __name__ == "__main__":
    main()
