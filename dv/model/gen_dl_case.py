# ============================================================================
# gen_dl_case.py : downlink part of a top-level case
# ============================================================================
"""Downlink descriptors, tables, symbol stream and expected output of a case.

gen_top_case.py calls build_downlink when a case definition has a
"downlink" section. The section holds "jobs" (descriptor fields, with
"alpha" and "layer_power" as real numbers, "gain" for the channel,
"power_spread_db" for user powers falling evenly in dB over the layers and
"identical_layers" for users with equal channels), "slots" in stream order,
"abort_all_jobs" for the descriptors that CTRL.ABORT_ALL ends before any slot
start, "abort_queued_tags" for the jobs that CTRL.ABORT_TAG ends before their
slot start, queued or with their weights written, and optional "config" keys
of the testbench.
"""

import math

import numpy as np

from zm_ideal import constellation
from zm_model import dlw, dltop
from zm_model.memory import NUM_SUBCARRIER, NUM_SYMBOL

DL_TABLE_BASE = 0x2000_0000
DL_TABLE_ALIGN = 0x0020_0000
SYMBOL_SCALE = 2.0**12

# Loose limits of the double-precision check, which catch a gross model error
WEIGHT_ERROR_LIMIT = 2.0**-6
SAMPLE_ERROR_LIMIT = 2.0**-5


def to_ufloat(value):
    if value <= 0:
        return 0, 0
    exp = math.floor(math.log2(value))
    mant = round(value * 2.0 ** (15 - exp))
    if mant >= 1 << 16:
        mant, exp = 1 << 15, exp + 1
    return mant, exp


def last_flags(entries):
    """last_in_slot on the last listed job of each slot unless given."""
    last = {}
    for index, entry in enumerate(entries):
        last[entry["slot_num"]] = index
    return [entry.get("last_in_slot", int(last[entry["slot_num"]] == index))
            for index, entry in enumerate(entries)]


def descriptor(entry, num_layer, last_in_slot, index):
    layers = entry.get("num_layers", "all")
    layers = num_layer if layers == "all" else int(layers)
    powers = entry.get("layer_power", [1.0])
    powers = [min(0xFFFF, round(powers[layer % len(powers)] * 2.0**14))
              for layer in range(max(layers, 1))]
    mant, exp = to_ufloat(entry.get("alpha", 0.0))
    return dltop.DownlinkDescriptor(
        tag=entry["tag"], slot_num=entry["slot_num"], last_in_slot=last_in_slot,
        inv_mode=entry.get("inv_mode", 0), prb_start=entry.get("prb_start", 0),
        prb_count=entry.get("prb_count", 1), num_layers=layers,
        neumann_factors=entry.get("neumann_factors", 1), alpha_mant=mant, alpha_exp=exp,
        layer_power=tuple(powers + [0] * (dlw.LANES - len(powers))),
        chan_addr=DL_TABLE_BASE + index * DL_TABLE_ALIGN)


def channel_table(rng, entry, desc, num_ant):
    """Table bytes and chan_exp of one job, with random values in unused lanes."""
    layers = desc.num_layers
    shape = (desc.prb_count, layers, num_ant)
    gain = entry.get("gain", 1.0)
    value = gain * np.sqrt(0.5) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    steps = np.linspace(0.0, 1.0, layers) if layers > 1 else np.zeros(1)
    value *= 10.0 ** (-entry.get("power_spread_db", 0.0) * steps / 20.0)[None, :, None]
    for left, right in entry.get("identical_layers", []):
        if max(left, right) < layers:
            value[:, right] = value[:, left]
    for prb, layer, scale in entry.get("near_identical", []):
        # a second user almost on the first, which leaves A badly conditioned
        noise = rng.standard_normal(num_ant) + 1j * rng.standard_normal(num_ant)
        value[prb, layer] = value[prb, 0] + scale * gain * np.sqrt(0.5) * noise
    peak = max(np.abs(value.real).max(), np.abs(value.imag).max(), 2.0**-100)
    chan_exp = max(-128, math.ceil(math.log2(peak / 32767.0)))
    entries = rng.integers(-32768, 32768, (desc.prb_count, num_ant, dlw.LANES, 2))
    scaled = np.swapaxes(value, 1, 2) / 2.0**chan_exp
    entries[:, :, :layers, 0] = np.clip(np.round(scaled.real), -32768, 32767)
    entries[:, :, :layers, 1] = np.clip(np.round(scaled.imag), -32768, 32767)
    return entries.astype("<i2").tobytes(), chan_exp


def slot_lanes(rng, descs, modulation):
    """Layer lanes of every subcarrier of one slot, garbage above each job's layers."""
    lanes = rng.integers(-32768, 32768, (NUM_SYMBOL, NUM_SUBCARRIER, dlw.LANES, 2))
    for desc in descs:
        first = 12 * desc.prb_start
        count = 12 * desc.prb_count
        qm = modulation.get(desc.tag, 2)
        bits = rng.integers(0, 2, NUM_SYMBOL * count * desc.num_layers * qm, dtype=np.int8)
        points = constellation.modulate(bits, qm).reshape(NUM_SYMBOL, count, desc.num_layers)
        lanes[:, first:first + count, :desc.num_layers, 0] = np.round(points.real * SYMBOL_SCALE)
        lanes[:, first:first + count, :desc.num_layers, 1] = np.round(points.imag * SYMBOL_SCALE)
    return lanes


def stream(rng, slots, descs, modulation, num_ant):
    beats = []
    for slot in slots:
        number = slot["slot_num"]
        if "stray_beats" in slot:
            # a start with no job, dropped up to the next slot start
            for k in range(slot["stray_beats"]):
                user = dltop.DL_SLOT_START | (number & 0xFF) << 1 if k == 0 else 0
                beats.append(dltop.DlBeat(user, 0, int(rng.integers(0, 1 << 62))))
            continue
        slot_descs = [desc for desc in descs if desc.slot_num == number]
        lanes = slot_lanes(rng, slot_descs, modulation)
        beats += dltop.slot_stream(number, lanes, slot_descs, slot.get("symbols", NUM_SYMBOL),
                                   slot.get("early_last"))
    return beats


def build_downlink(case, num_ant, num_layer, rng, memory, config):
    """Write the downlink tables and ring into memory and return (descs, beats, result)."""
    section = case["downlink"]
    entries = section["jobs"]
    lasts = last_flags(entries)
    descs = []
    modulation = {}
    for index, (entry, last) in enumerate(zip(entries, lasts)):
        desc = descriptor(entry, num_layer, last, index)
        data, desc.chan_exp = channel_table(rng, entry, desc, num_ant)
        memory.write(desc.chan_addr, data)
        descs.append(desc)
        modulation[desc.tag] = entry.get("modulation", 2)
    for index, desc in enumerate(descs):
        memory.write_words(config["dl_ring_base"] + index * dltop.DESC_BYTES, desc.words())
    beats = stream(rng, section["slots"], descs, modulation, num_ant)
    error_job = section.get("error_job")
    if error_job is not None:
        desc = descs[error_job["job"]]
        low = desc.chan_addr + 64 * num_ant * error_job["prb"]
        memory.error_ranges.append((low, low + 64 * num_ant - 1))

    extra = dict(section.get("config", {}))
    settings = dltop.Settings(num_ant, num_layer, config["pivot_min"], config["resid_bound"],
                              abort_tag=extra.get("dl_abort_tag"),
                              flush_slot=section.get("flush_slot"),
                              flush_before_slot=section.get("flush_before_slot"),
                              late_jobs=section.get("late_jobs", 0),
                              abort_all_jobs=section.get("abort_all_jobs"),
                              abort_queued=tuple(section.get("abort_queued_tags", [])),
                              abort_queued_weights=extra.get("dl_mid_after_reads", -1) >= 0)
    result = dltop.run(settings, memory, descs, beats)
    check_double_precision(result)

    config["dl_desc_count"] = len(descs)
    config["dl_first_jobs"] = first_jobs(section["slots"], descs)
    config["dl_ring_size"] = max(2, 1 << max(1, len(descs) - 1).bit_length())
    config["dl_in_beats"] = len(beats)
    config["dliq_beats"] = len(result.beats)
    config.update(extra)
    if "dl_abort_tag" in extra:
        config["dl_tail_slot"] = next(desc.slot_num for desc in descs
                                      if desc.tag == extra["dl_abort_tag"])
    elif "flush_slot" in section:
        config["dl_tail_slot"] = section["flush_slot"]
    elif "flush_before_slot" not in section and "abort_all_jobs" not in section \
            and "abort_queued_tags" not in section and error_job is None:
        config["expect_dl_err"] = int(result.dl_errors > 0)
    if section.get("late_jobs"):
        config["dl_desc_late"] = section["late_jobs"]
    if "abort_all_jobs" in section:
        config["dl_abort_all_jobs"] = section["abort_all_jobs"]
    return descs, beats, result


def add_downlink(case, build_seed, config, memory):
    """Downlink part of a case next to its uplink part, or None without one.

    The downlink draws from its own generator, so adding it leaves the uplink
    stimulus of the case unchanged.
    """
    if "downlink" not in case:
        return None
    rng = np.random.default_rng([build_seed, 1])
    _, beats, result = build_downlink(case, config["num_ant"], config["num_layer"], rng, memory,
                                      config)
    records = config["ul_desc_count"] + config["dl_desc_count"]
    config["cpl_ring_size"] = max(config["cpl_ring_size"], 1 << records.bit_length())
    config["watchdog_cycles"] += 4 * len(result.beats) + len(beats)
    return beats, result


def first_jobs(slots, descs):
    """Descriptors in ring order up to the last job of the first slot sent with jobs."""
    for slot in slots:
        indices = [index for index, desc in enumerate(descs) if desc.slot_num == slot["slot_num"]]
        if indices and "stray_beats" not in slot:
            return max(indices) + 1
    return len(descs)


def check_double_precision(result):
    """Fail the generation when the bit-true chain is far from double precision."""
    weights = [error for _, _, error in result.weight_errors if error is not None]
    samples = [error for _, error in result.sample_errors if error is not None]
    worst_weight = max(weights, default=0.0)
    worst_sample = max(samples, default=0.0)
    print(f"downlink: {len(weights)} PRBs, largest relative F error {worst_weight:.2e}, "
          f"largest relative sample error {worst_sample:.2e}")
    if worst_weight > WEIGHT_ERROR_LIMIT or worst_sample > SAMPLE_ERROR_LIMIT:
        raise SystemExit("the bit-true downlink is far from the double-precision RZF precoder")


def write_downlink(out, downlink):
    """Stream files and the downlink completion records after the uplink ones."""
    if downlink is None:
        return
    beats, result = downlink
    with open(out / "expect_cpl.txt", "a") as handle:
        for record in result.completions:
            handle.write(" ".join(f"{word:08x}" for word in record.words()) + "\n")
    (out / "dl_stream.txt").write_text("".join(beat.line() + "\n" for beat in beats))
    (out / "expect_dliq.txt").write_text("".join(beat.line() + "\n" for beat in result.beats))
