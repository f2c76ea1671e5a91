# ============================================================================
# dltop.py : transaction-level model of the downlink path
# ============================================================================
"""Downlink jobs of zm_top from the descriptor ring to m_axis_dliq.

The weights of a job come from the bit-true zm_gram, zm_inv and zm_dlw
models, the antenna samples from the zm_prec model. The slot handling follows
the Interface Specification, section 6, and the zm_prec specification,
section 5. Every posted job is taken to have its weights before its slot
start reaches the engine, which the testbench ensures by waiting for the
downlink ring to be taken before it sends the symbol stream.
"""

import dataclasses

import numpy as np

from . import dlw, inv, prec, records
from .memory import NUM_PRB, NUM_SUBCARRIER, NUM_SYMBOL

DESC_DL_JOB = 0x11
DESC_DL_CPL = 0x91
DESC_BYTES = 64
LANES = 16

# m_axis_dliq_tuser and s_axis_dl_tuser fields
DLIQ_SLOT_START = 1 << 8
DLIQ_ERROR = 1 << 9
DL_SLOT_START = 1


# ----------------------------------------------------------------------------
# Descriptor, section 9.4
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class DownlinkDescriptor:
    desc_type: int = DESC_DL_JOB
    tag: int = 0
    slot_num: int = 0
    last_in_slot: int = 1
    inv_mode: int = 0
    prb_start: int = 0
    prb_count: int = 1
    num_layers: int = 1
    neumann_factors: int = 1
    alpha_mant: int = 0
    alpha_exp: int = 0
    chan_exp: int = 0
    layer_power: tuple = (1 << 14,) * LANES
    chan_addr: int = 0

    def words(self):
        words = [0] * 16
        words[0] = (self.desc_type & 0xFF) | (self.tag & 0xFF) << 8 | \
            (self.slot_num & 0xFF) << 16 | (self.last_in_slot & 1) << 24 | \
            (self.inv_mode & 1) << 25
        words[1] = (self.prb_start & 0x1FF) | (self.prb_count & 0x1FF) << 16
        words[2] = (self.num_layers & 0x1F) | (self.neumann_factors & 0x7) << 24
        words[3] = (self.alpha_mant & 0xFFFF) | (self.alpha_exp & 0xFF) << 16 | \
            (self.chan_exp & 0xFF) << 24
        for layer, power in enumerate(self.layer_power[:LANES]):
            words[4 + layer // 2] |= (power & 0xFFFF) << (16 * (layer % 2))
        words[12] = self.chan_addr & 0xFFFFFFFF
        words[13] = self.chan_addr >> 32
        return words

    @classmethod
    def from_words(cls, words):
        power = []
        for layer in range(LANES):
            power.append(words[4 + layer // 2] >> (16 * (layer % 2)) & 0xFFFF)
        return cls(desc_type=words[0] & 0xFF, tag=words[0] >> 8 & 0xFF,
                   slot_num=words[0] >> 16 & 0xFF, last_in_slot=words[0] >> 24 & 1,
                   inv_mode=words[0] >> 25 & 1, prb_start=words[1] & 0x1FF,
                   prb_count=words[1] >> 16 & 0x1FF, num_layers=words[2] & 0x1F,
                   neumann_factors=words[2] >> 24 & 0x7, alpha_mant=words[3] & 0xFFFF,
                   alpha_exp=dlw.signed(words[3] >> 16 & 0xFF, 8),
                   chan_exp=dlw.signed(words[3] >> 24 & 0xFF, 8), layer_power=tuple(power),
                   chan_addr=words[12] | words[13] << 32)

    def job(self):
        """The dlw_job_t record that the scheduler hands to zm_dlw."""
        return dlw.Job(tag=self.tag, slot_num=self.slot_num, last_in_slot=self.last_in_slot,
                       inv_mode=self.inv_mode, neumann_factors=self.neumann_factors,
                       prb_start=self.prb_start, prb_count=self.prb_count,
                       num_layers=self.num_layers, alpha=(self.alpha_mant, self.alpha_exp),
                       chan_exp=self.chan_exp, layer_power=list(self.layer_power),
                       chan_addr=self.chan_addr)

    def alpha(self):
        return self.alpha_mant * 2.0 ** (self.alpha_exp - 15)


def static_status(desc, num_layer):
    """Checks of section 9.3 that apply to a downlink descriptor when it is fetched."""
    if desc.desc_type != DESC_DL_JOB:
        return records.REJ_TYPE
    if desc.prb_count < 1 or desc.prb_start + desc.prb_count > NUM_PRB:
        return records.REJ_PRB
    if not 1 <= desc.num_layers <= num_layer:
        return records.REJ_LAYERS
    if desc.inv_mode and not 1 <= desc.neumann_factors <= 4:
        return records.REJ_FACTORS
    return records.OK


def completion(desc, status, done=None):
    """Downlink completion record, section 9.5. Only the counts are filled."""
    done = done or {}
    return records.Completion(desc.tag, desc.slot_num, status,
                              singular_count=done.get("singular_count", 0),
                              residual_count=done.get("residual_count", 0),
                              passes_done=0, fallback_count=done.get("fallback_count", 0),
                              desc_type=DESC_DL_CPL)


# ----------------------------------------------------------------------------
# Streams
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class DlBeat:
    user: int
    last: int
    data: int

    def line(self):
        return f"{self.user:04x} {self.last} {self.data:0128x}"


def pack_lanes(parts):
    """Beats of int16 pairs (..., 16, 2) as 512-bit integers, lane 0 lowest."""
    parts = np.asarray(parts, dtype=np.int64) & 0xFFFF
    words = (parts[..., 0] | parts[..., 1] << 16).astype("<u4")
    flat = words.reshape(-1, LANES)
    raw = flat.tobytes()
    return [int.from_bytes(raw[64 * i:64 * i + 64], "little") for i in range(flat.shape[0])]


def unpack_lanes(word):
    raw = np.frombuffer(int(word).to_bytes(64, "little"), dtype="<i2").reshape(LANES, 2)
    return raw.astype(np.int64)


def allocation(descs):
    """Job index of every subcarrier of a slot, -1 where no job is."""
    owner = np.full(NUM_SUBCARRIER, -1, dtype=np.int64)
    for index, desc in enumerate(descs):
        owner[12 * desc.prb_start:12 * (desc.prb_start + desc.prb_count)] = index
    return owner


def slot_stream(slot_num, symbols, descs, symbol_count=NUM_SYMBOL, early_last=None):
    """s_axis_dl beats of one slot.

    symbols holds the lanes of every subcarrier, (14, 3276, 16, 2) int16.
    Only the first symbol_count symbols are sent. early_last = (symbol, k)
    sets tlast on the k-th allocated RE of that symbol, a framing error.
    """
    allocated = np.flatnonzero(allocation(descs) >= 0)
    beats = []
    for symbol in range(symbol_count):
        words = pack_lanes(symbols[symbol, allocated])
        for k, word in enumerate(words):
            last = int(k == len(words) - 1)
            if early_last is not None and tuple(early_last) == (symbol, k):
                last = 1
            user = DL_SLOT_START | (slot_num & 0xFF) << 1 if symbol == 0 and k == 0 else 0
            beats.append(DlBeat(user, last, word))
    return beats


# ----------------------------------------------------------------------------
# Weights of a job
# ----------------------------------------------------------------------------
def table_rows(memory, desc, num_ant):
    data = memory.read(desc.chan_addr, 64 * num_ant * desc.prb_count)
    return [int.from_bytes(data[64 * i:64 * i + 64], "little")
            for i in range(num_ant * desc.prb_count)]


def job_weights(memory, desc, settings):
    """Weight rows of every PRB and the done record of zm_dlw for one job."""
    rows = table_rows(memory, desc, settings.num_ant)
    _, done, weights = dlw.job_beats(desc.job(), rows, settings.num_ant, settings.num_layer,
                                     pivot_min=settings.pivot_min,
                                     resid_bound=settings.resid_bound_ufloat())
    return weights, done, rows


# ----------------------------------------------------------------------------
# Double-precision check
# ----------------------------------------------------------------------------
def table_channel(rows, desc, num_ant, num_layer):
    """H (layers, antennas) of every PRB in absolute units, from the table rows."""
    layers = dlw.active_layers(desc.num_layers, num_layer)
    channels = []
    for n in range(desc.prb_count):
        lanes = np.array([unpack_lanes(word) for word in rows[n * num_ant:(n + 1) * num_ant]])
        value = (lanes[:, :layers, 0] + 1j * lanes[:, :layers, 1]) * 2.0 ** desc.chan_exp
        channels.append(value.T)
    return channels


def reference_weights(channel, desc, fallback, num_layer):
    """Double-precision F of one PRB, in the job's inversion mode.

    A Neumann result that the engine replaced by the exact inverse is
    compared with the exact inverse.
    """
    from zm_ideal import precoder

    layers = channel.shape[0]
    matrix = precoder.regularized_matrix(channel, desc.alpha())
    if desc.inv_mode and not fallback:
        inverse, _ = precoder.neumann_product(matrix, desc.neumann_factors)
    else:
        inverse = np.linalg.inv(matrix)
    weights = precoder.regularized_zf(channel, desc.alpha(), inverse)
    powers = np.asarray(desc.layer_power[:layers], dtype=float) / 2.0**14
    return precoder.normalize(weights, powers)


def relative_frobenius(value, reference):
    return float(np.linalg.norm(value - reference) / max(np.linalg.norm(reference), 1e-30))


def weight_errors(desc, weights, rows, num_ant, num_layer):
    """Relative Frobenius error of the bit-true F against double precision, per PRB.

    PRBs with a clamped pivot are left out, because their exact inverse does
    not exist (None in the list).
    """
    errors = []
    layers = dlw.active_layers(desc.num_layers, num_layer)
    for channel, prb in zip(table_channel(rows, desc, num_ant, num_layer), weights):
        if prb["result"]["singular_count"]:
            errors.append(None)
            continue
        reference = reference_weights(channel, desc, prb["result"]["fallback"], num_layer)
        errors.append(relative_frobenius(dlw.weight_value(prb)[:, :layers], reference))
    return errors


# ----------------------------------------------------------------------------
# Slot outcome
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class Settings:
    num_ant: int
    num_layer: int
    pivot_min: int = 0x0010
    resid_bound: int = 0x0100
    abort_tag: int = None
    flush_slot: int = None
    flush_before_slot: int = None
    late_jobs: int = 0
    abort_all_jobs: int = None
    abort_queued: tuple = ()
    abort_queued_weights: bool = False

    def resid_bound_ufloat(self):
        return inv.ufl(self.resid_bound, 16) if self.resid_bound else (0, 0)


@dataclasses.dataclass
class Result:
    beats: list
    completions: list
    dl_errors: int = 0
    slots_sent: list = dataclasses.field(default_factory=list)
    weight_errors: list = dataclasses.field(default_factory=list)
    sample_errors: list = dataclasses.field(default_factory=list)


def precode_slot(jobs, lanes, settings):
    """Antenna samples (14, 3276, NUM_ANT, 2) of one slot from its layer lanes."""
    out = np.zeros((NUM_SYMBOL, NUM_SUBCARRIER, settings.num_ant, 2), dtype=np.int64)
    for desc, weights in jobs:
        layers = dlw.active_layers(desc.num_layers, settings.num_layer)
        for n, prb in enumerate(weights):
            first = 12 * (desc.prb_start + n)
            s = lanes[:, first:first + 12, :settings.num_layer]
            x_re, x_im = prec.precode(prb["f_re"], prb["f_im"], prb["exponent"],
                                      s[..., 0], s[..., 1], layers)
            out[:, first:first + 12, :, 0] = x_re
            out[:, first:first + 12, :, 1] = x_im
    return out


def sample_error(jobs, lanes, out, settings):
    """Relative error of the slot's samples against F s in double precision.

    F is the double-precision RZF of each PRB from the table, so this bounds
    the whole chain. PRBs with a clamped pivot are left out.
    """
    total = 0.0
    reference_total = 0.0
    for desc, weights, rows in jobs:
        layers = dlw.active_layers(desc.num_layers, settings.num_layer)
        channels = table_channel(rows, desc, settings.num_ant, settings.num_layer)
        for n, prb in enumerate(weights):
            if prb["result"]["singular_count"]:
                continue
            first = 12 * (desc.prb_start + n)
            s = lanes[:, first:first + 12, :layers]
            symbols = (s[..., 0] + 1j * s[..., 1]) / 2.0**12
            reference = reference_weights(channels[n], desc, prb["result"]["fallback"],
                                          settings.num_layer)
            expected = np.einsum("al,tkl->tka", reference, symbols)
            seen = (out[:, first:first + 12, :, 0] + 1j * out[:, first:first + 12, :, 1])
            total += float(np.sum(np.abs(seen / 2.0**12 - expected) ** 2))
            reference_total += float(np.sum(np.abs(expected) ** 2))
    if reference_total == 0.0:
        return None
    return float(np.sqrt(total / reference_total))


def output_beats(slot_num, out, error_from, num_ant):
    """m_axis_dliq beats of one slot. Positions from error_from on are zero with error."""
    groups = num_ant // 16
    parts = out.reshape(NUM_SYMBOL, NUM_SUBCARRIER, groups, 16, 2).copy()
    positions = NUM_SYMBOL * NUM_SUBCARRIER * groups
    if error_from is not None:
        flat = parts.reshape(positions, 16, 2)
        flat[error_from:] = 0
    words = pack_lanes(parts)
    beats = []
    per_symbol = NUM_SUBCARRIER * groups
    for position, word in enumerate(words):
        user = slot_num & 0xFF
        if position == 0:
            user |= DLIQ_SLOT_START
        if error_from is not None and position >= error_from:
            user |= DLIQ_ERROR
        beats.append(DlBeat(user, int(position % per_symbol == per_symbol - 1), word))
    return beats


def run(settings, memory, descs, beats, check=True):
    """m_axis_dliq beats and downlink completion records of a posted ring and a stream.

    descs are the descriptors in ring order, beats the s_axis_dl stream. A job
    named by abort_tag, and every job of the slot flush_slot, keeps its normal
    samples here, and the scoreboard accepts a tail of zeros with error in
    that slot. A flush before the slot start flush_before_slot (in stream
    order) finds every held job with its weights in progress. The last
    late_jobs descriptors are posted after the flush. With abort_all_jobs
    set, CTRL.ABORT_ALL ends the first abort_all_jobs descriptors as ABORTED
    before any slot start, and the others are posted after it. The jobs named
    by abort_queued are aborted by tag before their slot start, so each ends as
    ABORTED and its whole slot is sent as zeros with error. Such a job carries
    zero counts when it is aborted while queued, and the counts of its done
    record with abort_queued_weights, when its weights are written before the
    abort (zm_sched_dl specification, section 8.2). A job whose channel table
    read fails sends its whole slot as zeros with error. With check set, the
    double-precision errors are collected.
    """
    result = Result([], [])
    live = {}
    held = []
    tables = {}
    failed = set()
    flushing = settings.flush_slot is not None or settings.flush_before_slot is not None
    early = len(descs) - settings.late_jobs if flushing else len(descs)

    def admit(batch):
        for desc in batch:
            status = static_status(desc, settings.num_layer)
            if status != records.OK:
                result.completions.append(completion(desc, status))
                continue
            weights, done, rows = job_weights(memory, desc, settings)
            tables[id(desc)] = (weights, done, rows)
            if memory.fails(desc.chan_addr, 64 * settings.num_ant * desc.prb_count):
                failed.add(id(desc))
            elif check:
                result.weight_errors += [(desc.tag, n, error) for n, error in
                                         enumerate(weight_errors(desc, weights, rows,
                                                                 settings.num_ant,
                                                                 settings.num_layer))]
            live.setdefault(desc.slot_num, []).append(desc)
            if desc.slot_num not in held:
                held.append(desc.slot_num)

    def end(desc, status, counts=True):
        result.completions.append(completion(desc, status,
                                             tables[id(desc)][1] if counts else None))

    def flush_all(counts):
        for slot in list(held):
            held.remove(slot)
            for desc in live.pop(slot):
                end(desc, records.ABORTED, counts)
        admit(descs[early:])

    if settings.abort_all_jobs is None:
        admit(descs[:early])
    else:
        admit(descs[:settings.abort_all_jobs])
        for slot in list(held):
            held.remove(slot)
            for desc in live.pop(slot):
                end(desc, records.ABORTED, counts=False)
        admit(descs[settings.abort_all_jobs:early])

    # aborted by tag before the slot start, Interface Specification section 13.1
    aborted_slots = {}
    for slot in list(held):
        for desc in [desc for desc in live[slot] if desc.tag in settings.abort_queued]:
            live[slot] = [other for other in live[slot] if other is not desc]
            end(desc, records.ABORTED, counts=settings.abort_queued_weights)
            aborted_slots.setdefault(slot, []).append(desc)
        if not live[slot]:
            held.remove(slot)
            live.pop(slot)
    starts = 0

    groups = settings.num_ant // 16
    index = 0
    normal_end = False
    while index < len(beats):
        beat = beats[index]
        if not beat.user & DL_SLOT_START:
            # a stray beat after a slot that ended normally is a framing error
            if normal_end:
                result.dl_errors += 1
            normal_end = False
            index += 1
            continue
        number = beat.user >> 1 & 0xFF
        if starts == settings.flush_before_slot:
            # weights in progress, so the records carry no counts
            flush_all(counts=False)
        starts += 1
        for slot in [slot for slot in held if records.older(slot, number)]:
            held.remove(slot)
            for desc in live.pop(slot):
                end(desc, records.AXI_ERROR if id(desc) in failed else records.SLOT_MISSING)
        if number not in held:
            result.dl_errors += 1
            normal_end = False
            index += 1
            while index < len(beats) and not beats[index].user & DL_SLOT_START:
                index += 1
            continue

        # accepted slot, its REs in ascending subcarrier order per symbol
        held.remove(number)
        slot_descs = live.pop(number)
        # the host still sends the REs of an aborted job
        owner = allocation(slot_descs + aborted_slots.get(number, []))
        allocated = np.flatnonzero(owner >= 0)
        lanes = np.zeros((NUM_SYMBOL, NUM_SUBCARRIER, LANES, 2), dtype=np.int64)
        error_from = None
        for symbol in range(NUM_SYMBOL):
            for k, subcarrier in enumerate(allocated):
                if index >= len(beats):
                    raise ValueError(f"downlink slot {number} ends inside symbol {symbol}")
                head = beats[index]
                first = symbol == 0 and k == 0
                if head.user & DL_SLOT_START and not first:
                    error_from = (symbol * NUM_SUBCARRIER + subcarrier) * groups
                    break
                if head.last != int(k == len(allocated) - 1):
                    error_from = (symbol * NUM_SUBCARRIER + subcarrier) * groups
                    index += 1
                    while index < len(beats) and not beats[index].user & DL_SLOT_START:
                        index += 1
                    break
                lanes[symbol, subcarrier] = unpack_lanes(head.data)
                index += 1
            if error_from is not None:
                break
        if error_from is not None:
            result.dl_errors += 1
        failure = any(id(desc) in failed for desc in slot_descs)
        if failure or number in aborted_slots:
            error_from = 0

        jobs = [(desc, tables[id(desc)][0]) for desc in slot_descs]
        out = precode_slot(jobs, lanes, settings)
        if check and not failure:
            result.sample_errors.append(
                (number, sample_error([(desc, tables[id(desc)][0], tables[id(desc)][2])
                                       for desc in slot_descs], lanes, out, settings)))
        result.beats += output_beats(number, out, error_from, settings.num_ant)
        result.slots_sent.append(number)

        aborted = any(desc.tag == settings.abort_tag for desc in slot_descs) \
            or number in aborted_slots
        flush = number == settings.flush_slot
        for desc in slot_descs:
            if flush or desc.tag == settings.abort_tag:
                end(desc, records.ABORTED)
            elif id(desc) in failed:
                end(desc, records.AXI_ERROR)
            elif error_from is not None or aborted:
                end(desc, records.INPUT_ERROR)
            else:
                end(desc, records.OK)
        normal_end = error_from is None and not aborted and not flush

        # a flush aborts every other job as well
        if flush:
            flush_all(counts=True)

    if held:
        raise ValueError(f"downlink slots {held} have jobs but never arrive")
    return result
