#!/usr/bin/env python3
# ============================================================================
# gen_full_load.py : case files of the back-to-back throughput run
# ============================================================================
"""Write the memory image, ring and block framing of back-to-back loaded slots.

The antenna samples are drawn by the testbench (ul_slots.txt), so the LLR
values are not predicted. The files give the framing of every LLR block and
word 0 of every completion record, which the throughput test checks.

A definition with a "pace" section has its slots sent at the air-interface
pace, with each slot's descriptors posted during the slot before. A
"downlink" section adds one downlink job to every slot, whose symbols the
testbench draws at the same pace, or without a pace from the start of the
uplink slot, and whose output values are not predicted.
"""

import argparse
import json
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from zm_ideal import channel as channel_model  # noqa: E402
from zm_model import dltop, records, top  # noqa: E402
from zm_model.memory import Memory  # noqa: E402

import gen_dl_case  # noqa: E402
import gen_top_case  # noqa: E402

CASE_DIR = HERE.parent / "tests" / "cases" / "top"

# ----------------------------------------------------------------------------
# Memory map
# ----------------------------------------------------------------------------
TABLE_BASE = 0x1000_0000
TABLE_STRIDE = 0x0040_0000
NOISE_BASE = 0x2000_0000
NOISE_STRIDE = 0x0000_1000
DL_TABLE_BASE = 0x3000_0000
DL_TABLE_LIMIT = 0x0020_0000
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


def downlink_descriptors(case, num_ant, num_layer, slots, rng, memory):
    """One downlink job per slot on one shared channel table, tags stepped by one."""
    entry = case["downlink"]
    descs = []
    for slot in range(slots):
        copy = dict(entry, tag=entry["tag"] + slot, slot_num=slot)
        desc = gen_dl_case.descriptor(copy, num_layer, 1, 0)
        desc.chan_addr = DL_TABLE_BASE
        status = dltop.static_status(desc, num_layer)
        if status != records.OK:
            raise SystemExit(f"downlink tag {desc.tag}: rejected with status 0x{status:02x}")
        descs.append(desc)
    data, chan_exp = gen_dl_case.channel_table(rng, entry, descs[0], num_ant)
    if len(data) > DL_TABLE_LIMIT:
        raise SystemExit(f"downlink channel table of {len(data)} bytes exceeds its region")
    memory.write(DL_TABLE_BASE, data + bytes(-len(data) % 64))
    for desc in descs:
        desc.chan_exp = chan_exp
    return descs


def pace_settings(case, slots, jobs_per_slot):
    """Testbench keys of a paced run, or none for a run at the full input rate."""
    pace = case.get("pace")
    if pace is None:
        return {}
    slot_cycles = pace["slot_cycles"]
    if pace["first_symbol_cycles"] + (SLOT_SYMBOLS - 1) * pace["symbol_cycles"] != slot_cycles:
        raise SystemExit("the symbol periods do not add up to the slot period")
    return {
        "pace_slot_cycles": slot_cycles,
        "pace_symbol_cycles": pace["symbol_cycles"],
        "pace_first_symbol_cycles": pace["first_symbol_cycles"],
        "ul_jobs_per_slot": jobs_per_slot,
        "watchdog_cycles": (slots + 3) * slot_cycles + 2_000_000,
    }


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

    # downlink from its own generator, so the uplink tables stay as they were
    dl_descs = []
    if "downlink" in case:
        dl_rng = np.random.default_rng([seed, 1])
        dl_descs = downlink_descriptors(case, num_ant, num_layer, slots, dl_rng, memory)
    dl_size = gen_top_case.ring_size(len(dl_descs))
    for index, desc in enumerate(dl_descs):
        memory.write_words(gen_top_case.DL_RING_BASE + index * dltop.DESC_BYTES, desc.words())

    slot_beats = SLOT_SYMBOLS * (num_ant // 16) * SLOT_BEATS_PER_GROUP
    config = {
        "num_ant": num_ant,
        "num_layer": num_layer,
        "ul_ring_base": gen_top_case.UL_RING_BASE,
        "ul_ring_size": size,
        "dl_ring_base": gen_top_case.DL_RING_BASE,
        "dl_ring_size": dl_size,
        "cpl_ring_base": gen_top_case.CPL_RING_BASE,
        "cpl_ring_size": gen_top_case.ring_size(len(descs) + len(dl_descs) + 1),
        "spill_base": gen_top_case.SPILL_BASE,
        "resid_bound": gen_top_case.DEFAULTS["resid_bound"],
        "pivot_min": gen_top_case.DEFAULTS["pivot_min"],
        "dl_share": gen_top_case.DEFAULTS["dl_share"],
        "ul_desc_count": len(descs),
        "slots": slots,
        "watchdog_cycles": 2 * slots * slot_beats + 2_000_000,
        "expect_drop_slots": 0,
    }
    if dl_descs:
        config["dl_desc_count"] = len(dl_descs)
        config["dl_symbol_beats"] = 12 * case["downlink"]["prb_count"]
    config.update(pace_settings(case, slots, len(case["slot_jobs"])))
    config.update(case.get("config", {}))
    return config, memory, descs, dl_descs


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


def completion_lines(descs, record_type):
    """Word 0 of the record of every job with status OK, the other words zero."""
    for desc in descs:
        word = record_type | desc.tag << 8 | desc.slot_num << 16 | records.OK << 24
        yield " ".join([f"{word:08x}"] + ["00000000"] * 47)


def write(out, config, memory, descs, dl_descs):
    out.mkdir(parents=True, exist_ok=True)
    (out / "config.txt").write_text("".join(f"{key} {value}\n" for key, value in config.items()))
    (out / "memory.txt").write_text("\n".join(memory.lines()) + "\n")
    (out / "ul_slots.txt").write_text("".join(f"{slot}\n" for slot in range(config["slots"])))
    (out / "expect_frame.txt").write_text("".join(line + "\n" for line in frame_lines(descs)))
    lines = list(completion_lines(descs, records.DESC_UL_CPL))
    lines += completion_lines(dl_descs, dltop.DESC_DL_CPL)
    (out / "expect_cpl.txt").write_text("".join(line + "\n" for line in lines))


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
    config, memory, descs, dl_descs = build(case, args.build, args.seed, slots)
    write(args.out, config, memory, descs, dl_descs)
    blocks = sum(1 for _ in frame_lines(descs))
    print(f"{args.case} {args.build} seed {args.seed}: {slots} slots, {len(descs)} uplink and "
          f"{len(dl_descs)} downlink jobs, {blocks} LLR blocks, {len(memory.beats)} memory beats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
