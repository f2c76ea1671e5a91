#!/usr/bin/env python3
# ============================================================================
# gen_top_case.py : top-level uplink case files from a case definition
# ============================================================================
"""Write the stimulus and expected files of one named top-level case."""

import argparse
import json
import math
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from zm_ideal import channel as channel_model  # noqa: E402
from zm_ideal import constellation, quantizer  # noqa: E402
from feedback_bound import BOUND, FIGURES, FeedbackBound  # noqa: E402
from gen_dl_case import add_downlink, write_downlink  # noqa: E402
from zm_model import inv, invariants, records, top  # noqa: E402
from zm_model.memory import (NUM_PRB, NUM_SUBCARRIER, NUM_SYMBOL, Memory,  # noqa: E402
                             slot_beats)

CASE_DIR = HERE.parent / "tests" / "cases" / "top"

# ----------------------------------------------------------------------------
# Memory map of a case
# ----------------------------------------------------------------------------
UL_RING_BASE = 0x0001_0000
DL_RING_BASE = 0x0002_0000
CPL_RING_BASE = 0x0004_0000
SPILL_BASE = 0x0100_0000
TABLE_BASE = 0x1000_0000
TABLE_ALIGN = 0x0010_0000
NOISE_OFFSET = 0x000F_F000
CPL_BYTES = 192
ERR_SLVERR = 2
ERR_SOURCE_NOISE = 3
ERR_SOURCE_RELOAD = 4
ERR_SOURCE_WRITE = 7
ERR_WRITE = 1 << 8
FEEDBACK_STALL_CYCLES = 1_500_000

SAMPLE_SCALE = 2.0**12
WAVEFORMS = {"ofdm": 0, "dfts": 1}

# Entry error of a delivered Neumann result against the exact inverse, in
# units of resid_bound (zm_inv Specification, section 11)
NEUMANN_ENTRY = 2.0

DEFAULTS = {
    "resid_bound": 0x0100,
    "pivot_min": 0x0010,
    "dl_share": 4,
}


def ring_size(count):
    size = 2
    while size < count:
        size *= 2
    return size


# ----------------------------------------------------------------------------
# Case definition
# ----------------------------------------------------------------------------
def load_case(name):
    path = CASE_DIR / f"{name}.json"
    if not path.is_file():
        raise SystemExit(f"no case definition {path}")
    return json.loads(path.read_text())


def expand(entries):
    """Descriptor entries with "repeat" unrolled, tags and PRB ranges stepped."""
    result = []
    for entry in entries:
        for step in range(entry.get("repeat", 1)):
            copy = dict(entry)
            copy.pop("repeat", None)
            if step:
                copy["tag"] = entry["tag"] + step
                copy["prb_start"] = entry.get("prb_start", 0) + step * entry.get("prb_count", 1)
            result.append(copy)
    return result


def descriptor(entry, num_layer, index):
    layers = entry.get("num_layers", "all")
    layers = num_layer if layers == "all" else int(layers)
    modulation = entry.get("modulation", [2])
    modulation = tuple(modulation[layer % len(modulation)] for layer in range(max(layers, 1)))
    mask = entry.get("symbol_mask", 0x3FFF)
    return records.UplinkDescriptor(
        desc_type=int(str(entry.get("desc_type", 1)), 0),
        tag=entry.get("tag", index),
        slot_num=entry.get("slot_num", 0),
        last_in_slot=entry.get("last_in_slot", 0),
        waveform=WAVEFORMS[entry.get("waveform", "ofdm")],
        inv_mode=entry.get("inv_mode", 0),
        prb_start=entry.get("prb_start", 0),
        prb_count=entry.get("prb_count", 1),
        num_layers=layers,
        passes=entry.get("passes", 1),
        granule=entry.get("granule", 4),
        neumann_factors=entry.get("neumann_factors", 1),
        symbol_mask=int(str(mask), 0),
        modulation=modulation,
    )


def transmitted(desc, num_layer):
    return desc.desc_type == records.DESC_UL_JOB and \
        records.static_status(desc, num_layer) == records.OK


# ----------------------------------------------------------------------------
# Fixed-point helpers
# ----------------------------------------------------------------------------
def to_ufloat(value):
    if value <= 0:
        return 0, 0
    exp = math.floor(math.log2(value))
    mant = round(value * 2.0 ** (15 - exp))
    if mant >= 1 << 16:
        mant, exp = 1 << 15, exp + 1
    return mant, exp


# ----------------------------------------------------------------------------
# Jobs and slots
# ----------------------------------------------------------------------------
class Job:
    """Transmitted symbols, channel and tables of one descriptor."""

    def __init__(self, rng, desc, num_ant, case):
        self.desc = desc
        first = 12 * desc.prb_start
        count = desc.subcarriers()
        layers = desc.num_layers
        response = channel_model.rayleigh(rng, num_ant, layers)[first:first + count]
        for left, right in case.get("identical_layers", []):
            if max(left, right) < layers:
                response[:, :, right] = response[:, :, left]
        for layer, gain_db in case.get("layer_gain_db", {}).items():
            if int(layer) < layers:
                response[:, :, int(layer)] *= 10.0 ** (gain_db / 20.0)
        response *= spread_gains(case.get("power_spread_db", 0.0), layers)[None, None, :]
        self.channel = channel_model.hold_per_granule(response, desc.granule)

        self.symbols = np.zeros((NUM_SYMBOL, count, layers), complex)
        self.bits = {}
        for symbol in desc.active_symbols():
            for layer in range(layers):
                qm = desc.layer_modulation(layer)
                bits = rng.integers(0, 2, count * qm, dtype=np.int8)
                self.bits[symbol, layer] = bits
                values = constellation.modulate(bits, qm)
                if desc.waveform:
                    values = np.fft.fft(values, norm="ortho")
                self.symbols[symbol, :, layer] = values

    def received(self):
        return np.einsum("krp,tkp->tkr", self.channel, self.symbols)


def spread_gains(spread_db, layers):
    """Amplitudes of users whose powers fall evenly in dB from 0 to -spread_db."""
    steps = np.linspace(0.0, 1.0, layers) if layers > 1 else np.zeros(1)
    return 10.0 ** (-spread_db * steps / 20.0)


def antenna_gains(rng, num_ant, case):
    spread = case.get("gain_spread_db", 6.0)
    gains = 10.0 ** (rng.uniform(-spread, spread, num_ant) / 20.0)
    for antenna in case.get("silent_antennas", []):
        gains[antenna % num_ant] = 0.0
    return gains


def quantized_slot(rng, clean, noise_var, bits):
    """Antenna spectrum after a mid-rise ADC on the 4,096-point time signal."""
    load = quantizer.optimal_load(bits)
    grid = np.zeros((NUM_SYMBOL, clean.shape[2], channel_model.FFT_SIZE), complex)
    bins = channel_model.subcarrier_bins()
    grid[:, :, bins] = np.swapaxes(clean, 1, 2)
    time = np.fft.ifft(grid, axis=-1, norm="ortho")
    time += np.sqrt(noise_var / 2.0) * (rng.standard_normal(time.shape)
                                        + 1j * rng.standard_normal(time.shape))
    sigma = np.sqrt(np.mean(np.abs(time) ** 2, axis=(0, 2)) / 2.0)
    output = quantizer.quantize(np.swapaxes(time, 0, 1), bits, load, sigma)
    spectrum = np.fft.fft(np.swapaxes(output, 0, 1), axis=-1, norm="ortho")
    gain, total = quantizer.antenna_model(bits, load, sigma, noise_var)
    return np.swapaxes(spectrum[:, :, bins], 1, 2), gain, total


def slot_samples(rng, jobs, num_ant, case, gains, noise_var):
    """Integer samples and exponents of one slot, with the receiver's view per antenna."""
    clean = np.zeros((NUM_SYMBOL, NUM_SUBCARRIER, num_ant), complex)
    for job in jobs:
        first = 12 * job.desc.prb_start
        clean[:, first:first + job.desc.subcarriers()] += job.received()
    adc_bits = case.get("adc_bits")
    if adc_bits:
        spectrum, adc_gain, variance = quantized_slot(rng, clean, noise_var, adc_bits)
    else:
        noise = np.sqrt(noise_var / 2.0) * (rng.standard_normal(clean.shape)
                                            + 1j * rng.standard_normal(clean.shape))
        spectrum = clean + noise
        adc_gain = np.ones(num_ant)
        variance = np.full(num_ant, noise_var)
    value = spectrum * (gains * SAMPLE_SCALE)[None, None, :]

    # block exponents per symbol, PRB and antenna
    peak = np.maximum(np.abs(value.real), np.abs(value.imag))
    peak = peak.reshape(NUM_SYMBOL, NUM_PRB, 12, num_ant).max(axis=2)
    exponents = np.zeros(peak.shape, dtype=np.int64)
    for _ in range(15):
        exponents += np.round(peak / 2.0**exponents) > 32767
    for antenna in case.get("saturated_antennas", []):
        exponents[:, :, antenna % num_ant] = 0
    scale = 2.0 ** np.repeat(exponents, 12, axis=1)
    samples = np.stack([np.round(value.real / scale), np.round(value.imag / scale)], axis=-1)
    samples = np.clip(samples, -32768, 32767).astype(np.int64)
    return samples, exponents, adc_gain, variance


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------
def channel_table(job, gains, adc_gain, num_ant):
    """Table bytes and chan_exp of one job, one row per granule and antenna."""
    desc = job.desc
    held = job.channel[::desc.granule] * (gains * adc_gain * SAMPLE_SCALE)[None, :, None]
    peak = max(np.abs(held.real).max(), np.abs(held.imag).max(), 1.0)
    chan_exp = max(-128, math.ceil(math.log2(peak / 32767.0)))
    entries = np.zeros((held.shape[0], num_ant, 16, 2), dtype=np.int64)
    scaled = held / 2.0**chan_exp
    entries[:, :, :desc.num_layers, 0] = np.round(scaled.real)
    entries[:, :, :desc.num_layers, 1] = np.round(scaled.imag)
    entries = np.clip(entries, -32768, 32767)
    return entries.astype("<i2").tobytes(), chan_exp


def noise_table(gains, variance):
    words = []
    for gain, value in zip(gains, variance):
        mant, exp = to_ufloat(value * (gain * SAMPLE_SCALE) ** 2)
        words.append(mant | (exp & 0xFF) << 16)
    return words


# ----------------------------------------------------------------------------
# Case assembly
# ----------------------------------------------------------------------------
def build_case(case, build, seed):
    num_ant, num_layer = top.BUILDS[build]
    rng = np.random.default_rng(seed)
    memory = Memory()
    noise_var = 10.0 ** (-case.get("snr_db", 30.0) / 10.0)

    descs = [descriptor(entry, num_layer, index)
             for index, entry in enumerate(expand(case["descriptors"]))]
    jobs = {}
    for index, desc in enumerate(descs):
        desc.chan_addr = TABLE_BASE + index * TABLE_ALIGN
        desc.noise_addr = desc.chan_addr + NOISE_OFFSET
        if transmitted(desc, num_layer):
            jobs[index] = Job(rng, desc, num_ant, case)

    # slots on the stream
    gains = antenna_gains(rng, num_ant, case)
    beats = []
    receiver = {}
    if case["slots"] and "cut_before" in case["slots"][-1]:
        raise SystemExit("the slot start that cuts a slot must follow it on the stream")
    for slot in case["slots"]:
        number = slot["slot_num"]
        bound = [jobs[index] for index, desc in enumerate(descs)
                 if index in jobs and desc.slot_num == number]
        samples, exponents, adc_gain, variance = slot_samples(rng, bound, num_ant, case, gains,
                                                              noise_var)
        for antenna in case.get("saturated_antennas", []):
            antenna %= num_ant
            samples[:, :, antenna, :] = np.where(samples[:, :, antenna, :] < 0, -32768, 32767)
        for job in bound:
            receiver.setdefault(id(job), (adc_gain, variance))
            job.receiver = receiver[id(job)]
        slot_stream = slot_beats(number, samples, exponents, num_ant)
        framing = slot.get("framing_error_beat")
        if framing is not None:
            slot_stream[framing].last ^= 1
        cut = slot.get("cut_before")
        if cut is not None:
            slot_stream = slot_stream[:cut_beat(cut, num_ant)]
        beats.extend(slot_stream)

    # tables and descriptors
    for index, desc in enumerate(descs):
        if index in jobs:
            adc_gain, variance = receiver.get(id(jobs[index]),
                                              (np.ones(num_ant), np.full(num_ant, noise_var)))
            data, desc.chan_exp = channel_table(jobs[index], gains, adc_gain, num_ant)
            memory.write(desc.chan_addr, data + bytes(-len(data) % 64))
            memory.write_words(desc.noise_addr, noise_table(gains, variance))
    size = case.get("config", {}).get("ul_ring_size", ring_size(len(descs)))
    late_memory = ring_image(case, descs, size, memory)

    error_table = case.get("error_table")
    if error_table is not None:
        desc = descs[error_table]
        low = desc.chan_addr + 64 * num_ant
        memory.error_ranges.append((low, low + 64 * num_ant - 1))
    error_noise = case.get("error_noise")
    if error_noise is not None:
        low = descs[error_noise].noise_addr
        memory.error_ranges.append((low, low + 4 * num_ant - 1))
    error_descriptor = case.get("error_descriptor")
    if error_descriptor is not None:
        low = UL_RING_BASE + (error_descriptor % size) * 64
        memory.error_ranges.append((low, low + 63))
    reload_error = case.get("reload_error")
    if reload_error is not None:
        low = spill_record(case, descs, reload_error)
        memory.error_ranges.append((low, low + top.SPILL_RECORD_BYTES - 1))

    config = {
        "num_ant": num_ant,
        "num_layer": num_layer,
        "ul_ring_base": UL_RING_BASE,
        "ul_ring_size": size,
        "dl_ring_base": DL_RING_BASE,
        "dl_ring_size": 2,
        "cpl_ring_base": CPL_RING_BASE,
        "cpl_ring_size": ring_size(len(descs) + 1),
        "spill_base": SPILL_BASE,
        "resid_bound": DEFAULTS["resid_bound"],
        "pivot_min": DEFAULTS["pivot_min"],
        "dl_share": DEFAULTS["dl_share"],
        "ul_desc_count": len(descs),
        "slots": len(case["slots"]),
        "watchdog_cycles": 2 * len(beats) + case.get("watchdog_margin", 2_000_000),
    }
    if any("cut_before" in slot for slot in case["slots"]):
        config["stream_beats"] = len(beats)
    config.update(case.get("config", {}))
    config.update(post_settings(case, len(descs), beats, num_ant))
    if error_noise is not None:
        config["expect_err_detail"] = ERR_SLVERR | ERR_SOURCE_NOISE << 2
        config["expect_err_addr"] = descs[error_noise].noise_addr & 0xFFFF_FFFF
    if error_descriptor is not None:
        config["ul_ring_error"] = 1
    if reload_error is not None:
        config["expect_err_detail"] = ERR_SLVERR | ERR_SOURCE_RELOAD << 2
        config["expect_err_addr"] = spill_record(case, descs, reload_error) & 0xFFFF_FFFF
    spill_error = case.get("spill_write_error")
    if spill_error is not None:
        low = spill_record(case, descs, spill_error)
        config["write_error_low"] = low
        config["write_error_high"] = low + top.SPILL_RECORD_BYTES - 1
        config["write_error_spill"] = 1
        config["expect_err_detail"] = ERR_SLVERR | ERR_SOURCE_WRITE << 2 | ERR_WRITE
        config["expect_err_addr"] = low & 0xFFFF_FFFF
    feedback(config, case, descs, num_layer)
    check_next_slot_bound(case, descs, num_layer, num_ant)
    if "cpl_error_entry" in case:
        low = CPL_RING_BASE + case["cpl_error_entry"] * CPL_BYTES
        config["write_error_low"] = low
        config["write_error_high"] = low + CPL_BYTES - 1
    config["model_ring"] = {index: desc.words() for index, desc in enumerate(descs)
                            if index >= size}
    config["model_late_memory"] = late_memory
    return config, memory, beats, jobs


def cut_beat(cut, num_ant):
    """Index in its slot of the first beat that a slot start cuts off."""
    groups = num_ant // 16
    if not 0 <= cut["group"] < groups or not 0 <= cut["subcarrier"] < NUM_SUBCARRIER:
        raise SystemExit(f"cut_before {cut} lies outside a slot of {num_ant} antennas")
    index = (cut["symbol"] * groups + cut["group"]) * NUM_SUBCARRIER + cut["subcarrier"]
    if not 0 < index < NUM_SYMBOL * groups * NUM_SUBCARRIER:
        raise SystemExit(f"cut_before {cut} lies outside a slot of {num_ant} antennas")
    return index


def spill_record(case, descs, where):
    """Address of one granule's spill record, {"descriptor": i, "granule": g}.

    Slot sets go to the case's slots in stream order, 0, 1, 2 and again 0,
    which holds while every slot of the case is accepted in turn.
    """
    desc = descs[where["descriptor"]]
    numbers = []
    for slot in case["slots"]:
        if slot["slot_num"] not in numbers:
            numbers.append(slot["slot_num"])
    spill_set = numbers.index(desc.slot_num) % top.SPILL_SETS
    unit = top.spill_units(desc)[where["granule"]]
    return SPILL_BASE + spill_set * top.SPILL_SET_BYTES + top.SPILL_RECORD_BYTES * unit


def feedback(config, case, descs, num_layer):
    """Settings of a case with feedback passes.

    The first LLR block of a job leaves only in its final pass, so the stall
    limit is raised. Records of failed jobs are compared in full unless an
    abort or flush makes the failing pass depend on timing.
    """
    if all(desc.passes <= 1 for desc in descs if transmitted(desc, num_layer)):
        return
    config["stall_cycles"] = FEEDBACK_STALL_CYCLES
    timed = ("abort_after_blocks", "flush_after_blocks", "abort_at_slot_start",
             "flush_at_slot_start")
    if not any(key in case.get("config", {}) for key in timed):
        config["check_failed_words"] = 1


def check_next_slot_bound(case, descs, num_layer, num_ant):
    """The premise of next_slot_bound, an abort placed by final-pass blocks.

    The first final-pass block of a slot whose jobs all have two or more
    passes leaves only after the slot's first pass, which ends with its last
    symbol, so the start of the slot behind it on the stream has been
    accepted by then. An abort placed by cycle after that slot start must
    come before the slot's last beat can have been taken, so that it reaches
    the slot's jobs before their first pass has ended.
    """
    if not case.get("next_slot_bound"):
        return
    position = case.get("flush_slot", case.get("abort_all_slot"))
    timed = ("abort_after_blocks", "flush_after_blocks")
    placed = case.get("config", {}).get("abort_at_slot_start")
    if placed is not None and position is not None and placed == position + 1:
        slot_beats = NUM_SYMBOL * (num_ant // 16) * NUM_SUBCARRIER
        if case["config"].get("abort_delay", 0) >= slot_beats:
            raise SystemExit(f"next_slot_bound needs an abort_delay below {slot_beats} cycles")
        return
    if position is None or not any(key in case.get("config", {}) for key in timed):
        raise SystemExit("next_slot_bound needs a flush or abort of all placed by block count")
    if position + 1 >= len(case["slots"]):
        raise SystemExit("next_slot_bound needs a slot behind the aborted one")
    number = case["slots"][position]["slot_num"]
    if any(desc.passes < 2 for desc in descs
           if transmitted(desc, num_layer) and desc.slot_num == number):
        raise SystemExit("next_slot_bound needs every job of the aborted slot to have feedback "
                         "passes")


def ring_image(case, descs, size, memory):
    """Ring entries in memory, and those that wrap onto taken entries apart.

    A descriptor past the end of the ring overwrites an entry of the first
    batch, so it is written only when its mid-stream batch is posted.
    """
    stages = [post_stage(entry) for entry in expand(case["descriptors"])]
    late_memory = Memory()
    for index, desc in enumerate(descs):
        addr = UL_RING_BASE + (index % size) * 64
        if index < size:
            memory.write_words(addr, desc.words())
            continue
        if stages[index] != "mid" or stages[index - size] != "first":
            raise SystemExit("only a mid-stream descriptor may wrap onto a first-batch entry")
        late_memory.write_words(addr, desc.words())
    return late_memory


# ----------------------------------------------------------------------------
# Descriptor posting
# ----------------------------------------------------------------------------
POST_ORDER = {"first": 0, "mid": 1, "late": 2}
SLOT_START_MARGIN = 1000


def post_stage(entry):
    if entry.get("late"):
        return "late"
    return "mid" if entry.get("mid") else "first"


def post_settings(case, count, beats, num_ant):
    """Testbench keys of the descriptor batches and the model's fetch points."""
    if "steps" in case:
        return step_settings(case)
    stages = [post_stage(entry) for entry in expand(case["descriptors"])]
    ranks = [POST_ORDER[stage] for stage in stages]
    if ranks != sorted(ranks):
        raise SystemExit("descriptors must be listed first, mid, late")
    first, mid, late = (stages.count(stage) for stage in ("first", "mid", "late"))
    config = case.get("config", {})
    keys = {}
    if late:
        keys["ul_desc_late"] = late
    late_before = None
    if "flush_slot" in case:
        late_before = case["flush_slot"] + 2 if config.get("desc_after_flush") else None
    mid_before = 0
    if mid:
        after = config.get("desc_after_beats")
        if after is None:
            raise SystemExit("descriptors posted mid-stream need desc_after_beats")
        starts = [index for index, beat in enumerate(beats) if beat.user >> 64 & 1]
        mid_before = sum(start < after for start in starts)
        following = [start for start in starts if start >= after]
        if following and following[0] - after < SLOT_START_MARGIN:
            raise SystemExit("descriptors posted too close to the next slot start")
        keys["ul_desc_first"] = first
    keys["model_posts"] = [(first, 0), (mid, mid_before), (late, late_before)]
    return keys


# ----------------------------------------------------------------------------
# Timed steps
# ----------------------------------------------------------------------------
STEP_ARGUMENTS = {"post": 1, "taken": 1, "slot": 1, "drain": 0, "beats": 2, "start": 2,
                  "delay": 1, "abort": 1, "record": 2, "before": 2, "hold": 2, "resume": 2,
                  "paused": 2}
PAUSE_STEPS = ("hold", "resume", "paused")


def pause_step(command, values):
    """Slots started and cycles waited by a step of a paused stream.

    A hold sends the first beats of a slot, so the model counts it as that
    slot's step, and a resume waits out the pause.
    """
    if command == "hold":
        return 1, 0
    if command == "resume":
        return 0, values[1]
    return 0, 0


def step_value(word, rng):
    low, _, high = word.partition(":")
    return int(rng.integers(int(low), int(high) + 1)) if high else int(low)


def step_settings(case):
    """Steps of the testbench and the model's fetch and abort points.

    A post or taken step names a descriptor batch, which the testbench turns
    into the ring count up to the end of that batch. A value LO:HI is drawn
    from the seed. The model takes a batch, and applies an abort, before the
    first slot step that follows it, unless abort_slot_nums names the slots
    whose jobs the aborts reach while they run.
    """
    rng = np.random.default_rng(case.get("step_seed", 0))
    batches = [entry.get("batch", 0) for entry in expand(case["descriptors"])]
    if batches != sorted(batches):
        raise SystemExit("descriptors must be listed in batch order")
    ends = {batch: sum(1 for value in batches if value <= batch) for batch in batches}
    lines = []
    posts = {}
    abort_tag = None
    slots_before = 0
    delays = 0
    abort_after_posts = None
    for step in case["steps"]:
        words = step.split()
        command = words[0]
        if command not in STEP_ARGUMENTS or len(words) != STEP_ARGUMENTS[command] + 1:
            raise SystemExit(f"step '{step}' cannot be parsed")
        values = [step_value(word, rng) for word in words[1:]]
        if command in ("post", "taken"):
            if values[0] not in ends:
                raise SystemExit(f"step '{step}' names no batch")
            if command == "post":
                posts[values[0]] = slots_before
            values[0] = ends[values[0]]
        elif command == "slot":
            slots_before += 1
        elif command == "abort":
            if "abort_slot_nums" not in case:
                case["abort_slot"] = slots_before
                abort_after_posts = len(posts)
            abort_tag = values[0]
        elif command in ("delay", "start"):
            delays += values[-1]
        elif command in PAUSE_STEPS:
            started, waited = pause_step(command, values)
            slots_before += started
            delays += waited
        lines.append(" ".join([command] + [str(value) for value in values]))
    if sorted(posts) != sorted(set(batches)):
        raise SystemExit("every descriptor batch needs one post step")
    model_posts = []
    for batch in sorted(posts):
        before = posts[batch] if posts[batch] < slots_before else None
        model_posts.append((batches.count(batch), before))
    keys = {"model_posts": model_posts, "model_steps": lines, "step_delays": delays}
    if abort_tag is not None:
        keys["abort_tag"] = abort_tag
        keys["abort_in_steps"] = 1
    if abort_after_posts is not None:
        keys["model_abort_after_posts"] = abort_after_posts
    return keys


def expected(config, memory, beats, case, figures=None):
    settings = top.Settings(config["num_ant"], config["num_layer"], config["ul_ring_base"],
                            config["ul_ring_size"], config["ul_desc_count"],
                            config["pivot_min"], config["resid_bound"],
                            config.get("abort_tag"), config.get("ul_desc_late", 0),
                            posts=tuple(config.pop("model_posts")),
                            flush_slot=case.get("flush_slot"),
                            ring_words=config.pop("model_ring"),
                            abort_slot=case.get("abort_slot"),
                            spill_base=config["spill_base"],
                            spill_write_error=spill_write_range(config),
                            abort_all_slot=case.get("abort_all_slot"),
                            next_slot_bound=bool(case.get("next_slot_bound")),
                            figures_seen=figures,
                            abort_slot_nums=case.get("abort_slot_nums"),
                            abort_after_posts=config.pop("model_abort_after_posts", None))
    return top.run(settings, memory, beats)


def spill_write_range(config):
    """The write error range when it lies in the spill region, for the model."""
    low = config.get("write_error_low")
    if low is None or not config.get("write_error_spill"):
        return None
    return low, config["write_error_high"]


def write_case(out, config, memory, beats, result):
    out.mkdir(parents=True, exist_ok=True)
    steps = config.pop("model_steps", None)
    if steps is not None:
        (out / "steps.txt").write_text("".join(line + "\n" for line in steps))
        config["watchdog_cycles"] += config.pop("step_delays")
    late_memory = config.pop("model_late_memory")
    if result.alternatives:
        config["cpl_alternatives"] = len(result.alternatives)
        (out / "expect_cpl_alt.txt").write_text("".join(
            f"{final} " + " ".join(f"{word:08x}" for word in record.words()) + "\n"
            for final, record in result.alternatives))
    if result.pass_alternatives:
        config["pass_alternatives"] = len(result.pass_alternatives)
        (out / "expect_pass_alt.txt").write_text("".join(
            f"{tag} {pass_number} {passes_done}\n"
            for tag, pass_number, passes_done in result.pass_alternatives))
    if late_memory.beats:
        (out / "memory_late.txt").write_text("\n".join(late_memory.lines()) + "\n")
    lines = [f"{key} {value}" for key, value in config.items()]
    for low, high in memory.error_ranges:
        lines.append(f"error_range {low:x} {high:x}")
    (out / "config.txt").write_text("\n".join(lines) + "\n")
    (out / "memory.txt").write_text("\n".join(memory.lines()) + "\n")
    with open(out / "ul_stream.txt", "w") as handle:
        for beat in beats:
            handle.write(beat.line() + "\n")
    (out / "expect_llr.txt").write_text("".join(block.line() + "\n" for block in result.blocks))
    (out / "expect_cpl.txt").write_text("".join(
        " ".join(f"{word:08x}" for word in record.words()) + "\n" for record in result.completions))


# ----------------------------------------------------------------------------
# Neumann results against the exact inverse
# ----------------------------------------------------------------------------
class NeumannRecorder:
    """Keeps every Neumann-mode inversion of the model runs of a case."""

    def __init__(self):
        self.calls = []
        self.invert = inv.invert

    def __call__(self, request, size=16, pivot_min=0x0100, resid_bound=(0x8000, -5)):
        result = self.invert(request, size, pivot_min, resid_bound)
        if request.get("inv_mode", 0):
            self.calls.append((request, size, resid_bound, result))
        return result


def check_neumann_results(calls):
    """Fail the generation when a delivered Neumann result is outside its bound."""
    delivered = fallen = 0
    worst = 0.0
    for request, size, bound, result in calls:
        if result["fallback"]:
            fallen += 1
            continue
        delivered += 1
        matrix = inv.request_matrix(request, size)
        reference = np.linalg.inv(matrix)
        norm = np.sqrt(np.outer(np.diag(reference).real, np.diag(reference).real))
        value = np.array([[inv.delivered_value(result, p, q) for q in range(matrix.shape[0])]
                          for p in range(matrix.shape[0])])
        limit = bound[0] * 2.0 ** (bound[1] - 15)
        worst = max(worst, float(np.max(np.abs(value - reference) / norm)) / limit)
    if calls:
        print(f"Neumann inversions: {delivered} delivered, worst entry error {worst:.2f} "
              f"resid_bound, {fallen} fallen back")
    if worst > NEUMANN_ENTRY:
        raise SystemExit("a delivered Neumann result is outside its entry-error bound")


# ----------------------------------------------------------------------------
# Feedback figures against double precision
# ----------------------------------------------------------------------------
# s_p of a layer at rho near 1, Delta_p at most 2^-6
NEAR_ONE_SCALE = 0x1000


class PassObservers:
    """Hands the figures of every pass to each of the model's observers."""

    def __init__(self, *observers):
        self.observers = [observer for observer in observers if observer is not None]

    def __call__(self, *figures):
        for observer in self.observers:
            observer(*figures)


def write_feedback_bound(case, bound, path):
    """Figures of every feedback pass against double precision, for the post check.

    The layers of near_one_layers must reach rho near 1 in a feedback pass
    of every multi-pass job, or the case does not test what it states.
    """
    if bound is None:
        return
    if not bound.rows:
        raise SystemExit("feedback_bound is set on a case without feedback passes")
    for tag in sorted({row[0] for row in bound.rows}):
        for layer in case["feedback_bound"].get("near_one_layers", []):
            scales = [row[3] for row in bound.rows if row[0] == tag and row[2] == layer]
            if not scales or min(scales) > NEAR_ONE_SCALE:
                raise SystemExit(f"layer {layer} of tag {tag} does not reach rho near 1 "
                                 f"(s_p {min(scales, default=None)})")
    lines = [f"bound {BOUND:.9f}"]
    for tag, pass_number, layer, scale, errors in bound.rows:
        lines.append(f"figure {tag} {pass_number} {layer} {scale} "
                     + " ".join(f"{errors[name]:.9e}" for name in FIGURES))
    path.write_text("".join(line + "\n" for line in lines))
    worst = bound.worst()
    print("Feedback passes against double precision, worst "
          + ", ".join(f"{name} {100 * value:.2f}%" for name, value in worst.items()))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True)
    parser.add_argument("--build", choices=sorted(top.BUILDS), default="small")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--set", action="append", default=[], metavar="KEY=VALUE",
                        help="testbench setting of the case, such as abort_delay=500")
    args = parser.parse_args()

    case = load_case(args.case)
    case.setdefault("step_seed", args.seed)
    recorder = NeumannRecorder()
    inv.invert = recorder
    for item in args.set:
        key, _, value = item.partition("=")
        section = case["downlink"] if key.startswith("dl_") and "downlink" in case else case
        section.setdefault("config", {})[key] = int(value, 0)
    config, memory, beats, _ = build_case(case, args.build, args.seed)
    figures = invariants.PassFigures(config["num_layer"])
    bound = FeedbackBound(config["num_layer"]) if "feedback_bound" in case else None
    result = expected(config, memory, beats, case, PassObservers(figures, bound))
    config["expect_drop_slots"] = result.dropped_slots
    downlink = add_downlink(case, args.seed, config, memory)
    write_case(args.out, config, memory, beats, result)
    write_downlink(args.out, downlink)
    inv.invert = recorder.invert
    check_neumann_results(recorder.calls)
    figures.write(args.out / "invariants.txt")
    write_feedback_bound(case, bound, args.out / "feedback_bound.txt")
    print(f"{args.case} {args.build} seed {args.seed}: {len(result.blocks)} LLR blocks, "
          f"{len(result.completions)} completions, {len(beats)} stream beats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
