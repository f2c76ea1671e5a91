# ============================================================================
# top.py : transaction-level model of the uplink first pass
# ============================================================================

import dataclasses

import numpy as np

from . import demap, dfe, dft, gram, inv, mf, records
from .memory import Memory, parse_stream
from .records import UplinkDescriptor

BUILDS = {"large": (64, 16), "small": (32, 8)}
DESC_BYTES = 64
DIAG_ONE = (0x8000, 0)
SCALE_ONE = 0x8000

# Delta of a job whose last pass is the first, 1.0 clamped to unsigned Q0.16
DELTA_FIRST_PASS = 0xFFFF


@dataclasses.dataclass
class Block:
    tag: int
    symbol: int
    layer: int
    pass_number: int
    erasure: int
    error: int
    data: bytes

    def line(self):
        return (f"{self.tag} {self.symbol} {self.layer} {self.pass_number} {self.erasure} "
                f"{self.error} {len(self.data)} {self.data.hex()}")


@dataclasses.dataclass
class Settings:
    num_ant: int
    num_layer: int
    ul_ring_base: int
    ul_ring_size: int
    ul_desc_count: int
    pivot_min: int = 0x0010
    resid_bound: int = 0x0100
    abort_tag: int = None
    ul_desc_late: int = 0
    posts: tuple = None
    flush_slot: int = None
    ring_words: dict = None
    abort_slot: int = None

    def post_points(self):
        """(descriptor count, index of the slot it is fetched before) in ring order."""
        if self.posts is not None:
            return list(self.posts)
        return [(self.ul_desc_count - self.ul_desc_late, 0), (self.ul_desc_late, None)]

    def resid_bound_ufloat(self):
        return inv.ufl(self.resid_bound, 16) if self.resid_bound else (0, 0)


@dataclasses.dataclass
class Result:
    blocks: list
    completions: list
    dropped_slots: int = 0
    input_errors: int = 0


# ----------------------------------------------------------------------------
# Descriptors
# ----------------------------------------------------------------------------
def signed8(value):
    return value - 0x100 if value & 0x80 else value


def read_descriptor(memory, addr):
    words = memory.read_words(addr, 16)
    modulation_bits = words[4] | words[5] << 32
    return UplinkDescriptor(
        desc_type=words[0] & 0xFF,
        tag=words[0] >> 8 & 0xFF,
        slot_num=words[0] >> 16 & 0xFF,
        last_in_slot=words[0] >> 24 & 1,
        waveform=words[0] >> 25 & 1,
        inv_mode=words[0] >> 26 & 1,
        prb_start=words[1] & 0x1FF,
        prb_count=words[1] >> 16 & 0x1FF,
        num_layers=words[2] & 0x1F,
        passes=words[2] >> 8 & 0x7,
        granule=words[2] >> 16 & 0xF,
        neumann_factors=words[2] >> 24 & 0x7,
        symbol_mask=words[3] & 0x3FFF,
        chan_exp=signed8(words[3] >> 16 & 0xFF),
        modulation=tuple(modulation_bits >> (4 * layer) & 0xF for layer in range(16)),
        chan_addr=words[6] | words[7] << 32,
        noise_addr=words[8] | words[9] << 32,
    )


# ----------------------------------------------------------------------------
# Tables
# ----------------------------------------------------------------------------
def table_lengths(desc, num_ant):
    granules = desc.subcarriers() // desc.granule
    return granules, granules * num_ant * 64, num_ant * 4


def read_noise(memory, desc, num_ant):
    words = memory.read_words(desc.noise_addr, num_ant)
    return [(word & 0xFFFF, signed8(word >> 16 & 0xFF)) for word in words]


def read_channel(memory, desc, num_ant):
    """Table entries as (granules, NUM_ANT, 16) real and imaginary parts."""
    granules, length, _ = table_lengths(desc, num_ant)
    raw = np.frombuffer(memory.read(desc.chan_addr, length), dtype="<i2").astype(np.int64)
    raw = raw.reshape(granules, num_ant, 16, 2)
    return raw[..., 0], raw[..., 1]


def table_error(memory, desc, num_ant):
    _, chan_length, noise_length = table_lengths(desc, num_ant)
    return memory.fails(desc.chan_addr, chan_length) or \
        memory.fails(desc.noise_addr, noise_length)


# ----------------------------------------------------------------------------
# Weights of one job
# ----------------------------------------------------------------------------
def job_weights(memory, desc, settings):
    """Channel store entries, exp_C and the first-pass inverse of every granule."""
    num_ant, num_layer = settings.num_ant, settings.num_layer
    weights, e_max = gram.antenna_weights(read_noise(memory, desc, num_ant))
    h_re, h_im = read_channel(memory, desc, num_ant)
    granules = h_re.shape[0]
    c_re = np.zeros((granules, num_ant, num_layer), dtype=np.int64)
    c_im = np.zeros_like(c_re)
    inverses = []
    for index in range(granules):
        g_re, g_im, exp_g, row_re, row_im = gram.granule_gram(
            h_re[index], h_im[index], desc.num_layers, num_layer, desc.chan_exp, weights, e_max)
        c_re[index] = row_re[:, :num_layer]
        c_im[index] = row_im[:, :num_layer]
        request = {
            "num_layers": desc.num_layers,
            "gram_exp": int(exp_g),
            "diag_mant": DIAG_ONE[0],
            "diag_exp": DIAG_ONE[1],
            "layer_scale": [SCALE_ONE] * num_layer,
            "gram": [[(int(g_re[p, q]), int(g_im[p, q])) for q in range(num_layer)]
                     for p in range(num_layer)],
            "inv_mode": desc.inv_mode,
            "neumann_factors": desc.neumann_factors,
        }
        inverses.append(inv.invert(request, num_layer, settings.pivot_min,
                                   settings.resid_bound_ufloat()))
    return c_re, c_im, gram.store_exponent(e_max, desc.chan_exp), inverses


# ----------------------------------------------------------------------------
# LLR blocks
# ----------------------------------------------------------------------------
def llr_bytes(codes):
    return (np.asarray(codes, dtype=np.int64).reshape(-1) & 0xFF).astype(np.uint8).tobytes()


def erasure_blocks(desc, error):
    blocks = []
    for symbol in desc.active_symbols():
        for layer in range(desc.num_layers):
            length = desc.subcarriers() * desc.layer_modulation(layer)
            blocks.append(Block(desc.tag, symbol, layer, desc.passes - 1, 1, int(error),
                                bytes(length)))
    return blocks


def equalized_symbol(desc, weights, statistics, slot, symbol):
    """Demapper input of one symbol: samples and weights per layer, after the IDFT."""
    c_re, c_im, exp_c, inverses = weights
    first = 12 * desc.prb_start
    count = desc.subcarriers()
    samples = slot.samples[symbol, first:first + count]
    exponents = slot.exponents[symbol, desc.prb_start:desc.prb_start + desc.prb_count]
    m_re, m_im, exp_mf = mf.matched_filter(c_re, c_im, exp_c, samples[..., 0], samples[..., 1],
                                           exponents, desc.granule, first)
    equalized = dfe.equalize(desc, inverses, statistics, m_re, m_im, exp_mf)
    if desc.waveform:
        for layer in range(statistics["layers"]):
            equalized["re"][:, layer], equalized["im"][:, layer] = dft.dft(
                equalized["re"][:, layer], equalized["im"][:, layer], inverse=True)
    return equalized


def first_pass(desc, settings, weights, slot):
    """LLR blocks and figures of a single-pass job on one received slot."""
    statistics = dfe.job_statistics(desc, weights[3], settings.num_layer)
    statistics["fallback_count"] = min(sum(result["fallback"] for result in weights[3]), 0xFFFF)
    blocks = []
    for symbol in desc.active_symbols():
        equalized = equalized_symbol(desc, weights, statistics, slot, symbol)
        for layer in range(desc.num_layers):
            codes = demap.llr_codes(equalized["re"][:, layer], equalized["im"][:, layer],
                                    equalized["weight_mant"][:, layer],
                                    equalized["weight_exp"][:, layer],
                                    desc.layer_modulation(layer))
            blocks.append(Block(desc.tag, symbol, layer, 0, 0, 0, llr_bytes(codes)))
    return blocks, statistics


def completion(desc, status, statistics=None, num_layer=16):
    record = records.Completion(desc.tag, desc.slot_num, status)
    if desc.desc_type == records.DESC_UL_JOB and status == records.OK:
        record.passes_done = desc.passes
        record.singular_count = statistics["singular_count"]
        record.residual_count = statistics["residual_count"]
        record.fallback_count = statistics["fallback_count"]
        record.delta = [DELTA_FIRST_PASS] * statistics["layers"] + \
            [0] * (num_layer - statistics["layers"])
        record.kappa = statistics["kappa"]
        record.gamma = statistics["gamma"]
        record.sinr_log2 = statistics["sinr_log2"]
    return record


# ----------------------------------------------------------------------------
# Whole uplink
# ----------------------------------------------------------------------------
QUEUE_JOBS = 96
SLOT_ENTRIES = 4


def buffer_holders(queued):
    """Slot numbers holding the two slot buffers, taken in queue order."""
    holders = []
    for desc in queued:
        if desc.slot_num not in holders:
            holders.append(desc.slot_num)
    return holders[:2]


def queue_full(desc, queued):
    """The queue cannot take a job, or the job needs a fifth slot entry."""
    if len(queued) >= QUEUE_JOBS:
        return True
    numbers = {job.slot_num for job in queued}
    return desc.slot_num not in numbers and len(numbers) >= SLOT_ENTRIES


def follows(number, previous):
    return previous is not None and number == (previous + 1) % 256


def newer(number, newest):
    return newest is None or records.older(newest, number)


def run(settings, memory, beats):
    """LLR blocks and completion records of a posted ring and an antenna stream.

    Descriptors are posted in batches, each before the slot start of a given
    stream position or after the last slot, and are taken in ring order while
    the queue has room. Entries that wrap onto taken ones come from
    ring_words. A job that abort_tag names while it runs, and every job of a
    flushed slot, keeps its normal blocks here, and the scoreboard accepts
    any tail of them as erasures.
    """
    blocks = []
    completions = []
    queued = []
    waiting = []
    weights = {}
    result = Result(blocks, completions)
    state = {"newest": None}

    def ring_descriptor(index):
        if settings.ring_words and index in settings.ring_words:
            scratch = Memory()
            scratch.write_words(0, settings.ring_words[index])
            return read_descriptor(scratch, 0)
        addr = settings.ul_ring_base + (index % settings.ul_ring_size) * DESC_BYTES
        return read_descriptor(memory, addr)

    # descriptor intake and validation, stopped by a full queue
    def intake():
        while waiting:
            desc = ring_descriptor(waiting[0])
            status = records.static_status(desc, settings.num_layer)
            if status == records.OK:
                status = records.queue_status(desc, queued, state["newest"])
            if status == records.OK and queue_full(desc, queued):
                return
            waiting.pop(0)
            if status != records.OK:
                completions.append(completion(desc, status))
                continue
            queued.append(desc)
            if desc.desc_type != records.DESC_UL_JOB:
                continue
            if desc.passes != 1:
                raise NotImplementedError("feedback passes are not modelled")
            if table_error(memory, desc, settings.num_ant):
                weights[id(desc)] = None
            else:
                weights[id(desc)] = job_weights(memory, desc, settings)

    posts = []
    first = 0
    for count, before in settings.post_points():
        posts.append((first, first + count, before))
        first += count

    def post_due(position):
        for low, high, before in posts:
            if before is not None and before == position:
                waiting.extend(range(low, high))
        intake()

    def fail_job(desc, status, error):
        if desc.desc_type == records.DESC_UL_JOB:
            blocks.extend(erasure_blocks(desc, error))
        completions.append(completion(desc, status))

    # a newer newest number retires every queued job of an older slot
    def advance(number):
        state["newest"] = number
        for desc in [job for job in queued if records.older(job.slot_num, number)]:
            queued.remove(desc)
            fail_job(desc, records.SLOT_MISSING, error=True)

    # slots in stream order
    previous = None
    flushed = False
    slots = parse_stream(beats, settings.num_ant)
    for position, slot in enumerate(slots):
        post_due(position)

        # an abort that reaches a job while it is still queued
        if position == settings.abort_slot:
            for desc in [job for job in queued if job.tag == settings.abort_tag]:
                queued.remove(desc)
                fail_job(desc, records.ABORTED, error=False)
            intake()
        number = slot.slot_num
        follower = follows(number, previous)
        previous = number
        bound = [job for job in queued if job.slot_num == number]

        # a dropped start that follows its predecessor by one and is newer
        # than the newest number closes the gap
        if not bound:
            result.dropped_slots += 1
            if follower and newer(number, state["newest"]):
                advance(number)
                intake()
            continue

        # both buffers taken by newer slots
        holders = buffer_holders(queued)
        if number not in holders and len(holders) == 2 and \
                all(records.older(number, holder) for holder in holders):
            result.dropped_slots += 1
            for desc in bound:
                queued.remove(desc)
                fail_job(desc, records.SLOT_MISSING, error=True)
            intake()
            continue

        if newer(number, state["newest"]):
            advance(number)

        if slot.corrupt:
            result.input_errors += 1
        aborted = position == settings.flush_slot
        for desc in bound:
            queued.remove(desc)
            if desc.desc_type != records.DESC_UL_JOB:
                status = records.INPUT_ERROR if slot.corrupt else records.OK
                completions.append(completion(desc, records.ABORTED if aborted else status))
            elif slot.corrupt:
                fail_job(desc, records.INPUT_ERROR, error=True)
            elif weights[id(desc)] is None:
                fail_job(desc, records.AXI_ERROR, error=True)
            else:
                job_blocks, statistics = first_pass(desc, settings, weights[id(desc)], slot)
                blocks.extend(job_blocks)
                if aborted or desc.tag == settings.abort_tag:
                    completions.append(completion(desc, records.ABORTED))
                else:
                    completions.append(completion(desc, records.OK, statistics,
                                                  settings.num_layer))

        # a flush empties the queue
        if aborted:
            flushed = True
            for desc in list(queued):
                queued.remove(desc)
                fail_job(desc, records.ABORTED, error=False)
        intake()
    if settings.flush_slot is not None and not flushed:
        raise ValueError("the flush falls in no accepted slot")

    # descriptors posted after the last slot
    held = len(queued)
    post_due(len(slots))
    for low, high, before in posts:
        if before is None or before > len(slots):
            waiting.extend(range(low, high))
    intake()
    if waiting:
        raise ValueError("descriptors are left in the ring at the end of the stream")
    if len(queued) > held:
        raise ValueError("a descriptor posted after the last slot must be rejected")
    return result
