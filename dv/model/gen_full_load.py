#!/usr/bin/env python3
# ============================================================================
# gen_full_load.py : case files of the back-to-back throughput run
# ============================================================================
"""Write the memory image, ring and block framing of back-to-back loaded slots.

The antenna samples are drawn by the testbench (ul_slots.txt), so the LLR
values are not predicted. The files give the framing of every LLR block and
word 0 of every completion record, which the throughput test checks.
"""

import argparse
import json
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from zm_ideal import channel as channel_model  # noqa: E402
from zm_model import records, top  # noqa: E402
from zm_model.memory import Memory  # noqa: E402

import gen_top_case  # noqa: E402

CASE_DIR = HERE.parent / "tests" / "cases" / "top"

# ----------------------------------------------------------------------------
# Memory map
# ----------------------------------------------------------------------------
TABLE_BASE = 0x1000_0000
TABLE_STRIDE = 0x0040_0000
NOISE_BASE = 0x2000_0000
NOISE_STRIDE = 0x0000_1000
SLOT_BEATS_PER_GROUP = 3276
SLOT_SYMBOLS = 14


class Channel:
    """The fields of a job that gen_top_case.channel_table reads."""

    def __init__(self, desc, channel):
        self.desc = desc
        self.channel = channel


def slot_descriptors(case, num_layer, slots):
    """Descriptors of every slot, the template's tags stepped by its length."""
    template = case["slot_jobs"]
    descs = []
    for slot in range(slots):
        for index, entry in enumerate(template):
            copy = dict(entry)
            copy["tag"] = entry["tag"] + slot * len(template)
            copy["slot_num"] = slot
            desc = gen_top_case.descriptor(copy, num_layer, index)
            desc.chan_addr = TABLE_BASE + index * TABLE_STRIDE
            desc.noise_addr = NOISE_BASE + index * NOISE_STRIDE
            descs.append(desc)
    return descs


def build(case, build_name, seed, slots):
    num_ant, num_layer = top.BUILDS[build_name]
    rng = np.random.default_rng(seed)
    noise_var = 10.0 ** (-case.get("snr_db", 30.0) / 10.0)
    gains = gen_top_case.antenna_gains(rng, num_ant, case)
    descs = slot_descriptors(case, num_layer, slots)
    for desc in descs:
        status = records.static_status(desc, num_layer)
        if status != records.OK:
            raise SystemExit(f"tag {desc.tag}: descriptor rejected with status 0x{status:02x}")

    # one channel and noise table per template job, shared by every slot
    memory = Memory()
    template = descs[:len(case["slot_jobs"])]
    for desc in template:
        first = 12 * desc.prb_start
        response = channel_model.rayleigh(rng, num_ant, desc.num_layers)
        held = channel_model.hold_per_granule(response[first:first + desc.subcarriers()],
                                              desc.granule)
        data, chan_exp = gen_top_case.channel_table(Channel(desc, held), gains,
                                                    np.ones(num_ant), num_ant)
        if len(data) > TABLE_STRIDE:
            raise SystemExit(f"channel table of {len(data)} bytes exceeds its stride")
        memory.write(desc.chan_addr, data + bytes(-len(data) % 64))
        memory.write_words(desc.noise_addr,
                           gen_top_case.noise_table(gains, np.full(num_ant, noise_var)))
        for other in descs:
            if other.chan_addr == desc.chan_addr:
                other.chan_exp = chan_exp

    size = gen_top_case.ring_size(len(descs))
    for index, desc in enumerate(descs):
        memory.write_words(gen_top_case.UL_RING_BASE + (index % size) * 64, desc.words())

    slot_beats = SLOT_SYMBOLS * (num_ant // 16) * SLOT_BEATS_PER_GROUP
    config = {
        "num_ant": num_ant,
        "num_layer": num_layer,
        "ul_ring_base": gen_top_case.UL_RING_BASE,
        "ul_ring_size": size,
        "dl_ring_base": gen_top_case.DL_RING_BASE,
        "dl_ring_size": 2,
        "cpl_ring_base": gen_top_case.CPL_RING_BASE,
        "cpl_ring_size": gen_top_case.ring_size(len(descs) + 1),
        "spill_base": gen_top_case.SPILL_BASE,
        "resid_bound": gen_top_case.DEFAULTS["resid_bound"],
        "pivot_min": gen_top_case.DEFAULTS["pivot_min"],
        "dl_share": gen_top_case.DEFAULTS["dl_share"],
        "ul_desc_count": len(descs),
        "slots": slots,
        "watchdog_cycles": 2 * slots * slot_beats + 2_000_000,
        "expect_drop_slots": 0,
    }
    config.update(case.get("config", {}))
    return config, memory, descs


# ----------------------------------------------------------------------------
# Files
# ----------------------------------------------------------------------------
def frame_lines(descs):
    """One line per LLR block: slot tag symbol layer pass erasure error nbytes."""
    for desc in descs:
        for symbol in desc.active_symbols():
            for layer in range(desc.num_layers):
                nbytes = desc.subcarriers() * desc.layer_modulation(layer)
                yield f"{desc.slot_num} {desc.tag} {symbol} {layer} {desc.passes - 1} 0 0 {nbytes}"


def completion_lines(descs):
    """Word 0 of the record of every job with status OK, the other words zero."""
    for desc in descs:
        word = records.DESC_UL_CPL | desc.tag << 8 | desc.slot_num << 16 | records.OK << 24
        yield " ".join([f"{word:08x}"] + ["00000000"] * 47)


def write(out, config, memory, descs):
    out.mkdir(parents=True, exist_ok=True)
    (out / "config.txt").write_text("".join(f"{key} {value}\n" for key, value in config.items()))
    (out / "memory.txt").write_text("\n".join(memory.lines()) + "\n")
    (out / "ul_slots.txt").write_text("".join(f"{slot}\n" for slot in range(config["slots"])))
    (out / "expect_frame.txt").write_text("".join(line + "\n" for line in frame_lines(descs)))
    (out / "expect_cpl.txt").write_text("".join(line + "\n" for line in completion_lines(descs)))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--case", default="full_load")
    parser.add_argument("--build", choices=sorted(top.BUILDS), default="large")
    parser.add_argument("--slots", type=int, help="slot count, the definition's by default")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    args = parser.parse_args()

    path = CASE_DIR / f"{args.case}.json"
    if not path.is_file():
        raise SystemExit(f"no case definition {path}")
    case = json.loads(path.read_text())
    slots = args.slots if args.slots is not None else case["slot_count"]
    if not 1 <= slots <= 16:
        raise SystemExit("the slot count must be 1 to 16")
    config, memory, descs = build(case, args.build, args.seed, slots)
    write(args.out, config, memory, descs)
    blocks = sum(1 for _ in frame_lines(descs))
    print(f"{args.case} {args.build} seed {args.seed}: {slots} slots, {len(descs)} jobs, "
          f"{blocks} LLR blocks, {len(memory.beats)} memory beats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
