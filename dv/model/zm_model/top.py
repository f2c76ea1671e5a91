# ============================================================================
# top.py : transaction-level model of the uplink passes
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
DELTA_ONE = (0x8000, 0)
SPILL_SET_BYTES = 1 << 19
SPILL_RECORD_BYTES = 576
SPILL_SETS = 3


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
    spill_base: int = 0
    spill_write_error: tuple = None
    abort_all_slot: int = None
    next_slot_bound: bool = False
    figures_seen: object = None
    abort_slot_nums: tuple = None
    abort_after_posts: int = None

    def aborts(self, desc):
        """The abort names this job, and only the jobs of abort_slot_nums when given."""
        return desc.tag == self.abort_tag and (self.abort_slot_nums is None
                                               or desc.slot_num in self.abort_slot_nums)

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
    alternatives: list = dataclasses.field(default_factory=list)
    pass_alternatives: list = dataclasses.field(default_factory=list)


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
    return job_tables(memory, desc, settings)[:4]


def job_tables(memory, desc, settings):
    """As job_weights, followed by the inverter request of every granule."""
    num_ant, num_layer = settings.num_ant, settings.num_layer
    weights, e_max = gram.antenna_weights(read_noise(memory, desc, num_ant))
    h_re, h_im = read_channel(memory, desc, num_ant)
    granules = h_re.shape[0]
    c_re = np.zeros((granules, num_ant, num_layer), dtype=np.int64)
    c_im = np.zeros_like(c_re)
    inverses = []
    requests = []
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
        requests.append(request)
        inverses.append(inv.invert(request, num_layer, settings.pivot_min,
                                   settings.resid_bound_ufloat()))
    return c_re, c_im, gram.store_exponent(e_max, desc.chan_exp), inverses, requests


# ----------------------------------------------------------------------------
# LLR blocks
# ----------------------------------------------------------------------------
def llr_bytes(codes):
    return (np.asarray(codes, dtype=np.int64).reshape(-1) & 0xFF).astype(np.uint8).tobytes()


def erasure_blocks(desc, error, pass_number=0):
    """Erasures of every block of a job, sent in the pass that became its final pass."""
    blocks = []
    for symbol in desc.active_symbols():
        for layer in range(desc.num_layers):
            length = desc.subcarriers() * desc.layer_modulation(layer)
            blocks.append(Block(desc.tag, symbol, layer, pass_number, 1, int(error),
                                bytes(length)))
    return blocks


def framing_blocks(desc, settings, weights, slot):
    """Blocks of a single-pass job whose slot has a framing error.

    Blocks of the symbols before the error are those of a normal run, since
    the ones in flight complete, and the scoreboard takes any tail of them
    as erasures. From the error's symbol on every block is an erasure.
    """
    normal, _ = first_pass(desc, settings, weights, slot)
    erased = erasure_blocks(desc, error=True)
    return [block if block.symbol < slot.error_symbol else erasure
            for block, erasure in zip(normal, erased)]


def matched_symbol(desc, weights, slot, symbol):
    """mf field (m_re, m_im, exp_mf) of the job's REs on one symbol."""
    c_re, c_im, exp_c = weights[:3]
    first = 12 * desc.prb_start
    count = desc.subcarriers()
    samples = slot.samples[symbol, first:first + count]
    exponents = slot.exponents[symbol, desc.prb_start:desc.prb_start + desc.prb_count]
    return mf.matched_filter(c_re, c_im, exp_c, samples[..., 0], samples[..., 1],
                             exponents, desc.granule, first)


def transform_layers(desc, equalized, layers):
    """IDFT of the DFT-spread layers before the demapper."""
    if desc.waveform:
        for layer in range(layers):
            equalized["re"][:, layer], equalized["im"][:, layer] = dft.dft(
                equalized["re"][:, layer], equalized["im"][:, layer], inverse=True)
    return equalized


def equalized_symbol(desc, weights, statistics, slot, symbol):
    """Demapper input of one symbol: samples and weights per layer, after the IDFT."""
    m_re, m_im, exp_mf = matched_symbol(desc, weights, slot, symbol)
    equalized = dfe.equalize(desc, weights[3], statistics, m_re, m_im, exp_mf)
    return transform_layers(desc, equalized, statistics["layers"])


def first_pass_figures(desc, settings, weights):
    """weight_stats figures of the first pass."""
    statistics = dfe.job_statistics(desc, weights[3], settings.num_layer)
    statistics["fallback_count"] = min(sum(result["fallback"] for result in weights[3]), 0xFFFF)
    return statistics


def first_pass(desc, settings, weights, slot):
    """LLR blocks and figures of a single-pass job on one received slot."""
    statistics = first_pass_figures(desc, settings, weights)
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


# ----------------------------------------------------------------------------
# Feedback passes
# ----------------------------------------------------------------------------
class DeltaLanes:
    """The Delta_p tables of both demapper lanes, kept from reset to reset."""

    def __init__(self):
        self.lanes = (demap.DeltaTable(), demap.DeltaTable())

    def update(self, pass_number, tag, layer, symbol, variance):
        lane = self.lanes[1 if pass_number else 0]
        return lane.update(tag, layer, pass_number, symbol, int(np.sum(variance)),
                           len(variance))


def delta_field(delta):
    """fix(Delta_p, 16) limited to 65,535, the completion's unsigned Q0.16."""
    return min(dfe.rnd(delta[0], -(delta[1] + 1)), 0xFFFF)


def soft_field(desc, codes, qm):
    """Soft means of one block as the next pass reads them, and the variances."""
    mean_re, mean_im, variance = demap.soft_symbols(codes, qm)
    if desc.waveform:
        mean_re, mean_im = dft.dft(mean_re, mean_im, inverse=False)
    return np.asarray(mean_re), np.asarray(mean_im), variance


def pass_requests(requests, scales):
    return [dict(request, layer_scale=list(scales)) for request in requests]


def sum_counts(total, statistics):
    for name in ("singular_count", "residual_count", "fallback_count"):
        total[name] = min(total.get(name, 0) + statistics[name], 0xFFFF)
    return total


def multi_pass(desc, settings, weights, requests, slot, deltas, stop_pass=None,
               codes_seen=None, figures_seen=None):
    """Passes 0 to passes - 1 of one job on one received slot.

    Returns the LLR blocks of the final pass, its statistics with the counts
    summed over the passes, and the Delta of every layer with which the
    final pass was equalized. With stop_pass set, the passes from stop_pass
    on are not run, for a job that fails before them, and the Delta returned
    is the one that the job record of pass stop_pass carries. codes_seen, when given,
    is called with the pass, symbol, layer and LLR codes of every block, also
    of the passes whose codes only feed the soft symbols. figures_seen, when
    given, is called with the job, pass, inverter requests, results and
    figures of every pass.
    """
    num_layer = settings.num_layer
    layers = max(1, min(desc.num_layers, num_layer))
    final = desc.passes - 1
    symbols = desc.active_symbols()
    count = desc.subcarriers()
    matched = {symbol: matched_symbol(desc, weights, slot, symbol) for symbol in symbols}
    soft = {}
    delta = [DELTA_ONE] * layers
    totals = {}
    blocks = []
    statistics = None
    last = stop_pass if stop_pass is not None else desc.passes
    for pass_number in range(last):
        if pass_number == 0:
            scales = [dfe.SCALE_ONE] * num_layer
            inverses = weights[3]
            statistics = dfe.job_statistics(desc, inverses, num_layer)
            statistics["fallback_count"] = min(sum(result["fallback"] for result in inverses),
                                               0xFFFF)
        else:
            scales = dfe.layer_scales(delta, layers, num_layer)
            inverses = [inv.invert(request, num_layer, settings.pivot_min,
                                   settings.resid_bound_ufloat())
                        for request in pass_requests(requests, scales)]
            statistics = dfe.feedback_statistics(desc, inverses,
                                                 pass_requests(requests, scales), scales,
                                                 num_layer)
        if figures_seen is not None:
            request_set = requests if pass_number == 0 else pass_requests(requests, scales)
            figures_seen(desc, pass_number, request_set, inverses, statistics)
        sum_counts(totals, statistics)
        used = list(delta)
        next_soft = {}
        for symbol in symbols:
            m_re, m_im, exp_mf = matched[symbol]
            if pass_number == 0:
                equalized = dfe.equalize(desc, inverses, statistics, m_re, m_im, exp_mf)
            else:
                b_re, b_im = soft[symbol]
                equalized = dfe.feedback_equalize(desc, inverses, requests, statistics, scales,
                                                  m_re, m_im, exp_mf, b_re, b_im)
            transform_layers(desc, equalized, layers)
            mean_re = np.zeros((count, num_layer), dtype=np.int64)
            mean_im = np.zeros_like(mean_re)
            for layer in range(desc.num_layers):
                qm = desc.layer_modulation(layer)
                codes = demap.llr_codes(equalized["re"][:, layer], equalized["im"][:, layer],
                                        equalized["weight_mant"][:, layer],
                                        equalized["weight_exp"][:, layer], qm)
                if codes_seen is not None:
                    codes_seen(pass_number, symbol, layer, codes)
                if pass_number == final:
                    blocks.append(Block(desc.tag, symbol, layer, pass_number, 0, 0,
                                        llr_bytes(codes)))
                    continue
                mean_re[:, layer], mean_im[:, layer], variance = soft_field(desc, codes, qm)
                record = deltas.update(pass_number, desc.tag, layer, symbol, variance)
                if symbol == symbols[-1]:
                    delta[layer] = record
            next_soft[symbol] = (mean_re, mean_im)
        soft = next_soft
    statistics = dict(statistics, **totals)
    if stop_pass is not None:
        used = list(delta)
    return blocks, statistics, used


def completion(desc, status, statistics=None, num_layer=16, delta=None, passes_done=0):
    """Completion record. A failed job without figures carries only passes_done."""
    record = records.Completion(desc.tag, desc.slot_num, status)
    if desc.desc_type != records.DESC_UL_JOB:
        return record
    record.passes_done = desc.passes if status == records.OK else passes_done
    if statistics is not None:
        record.singular_count = statistics["singular_count"]
        record.residual_count = statistics["residual_count"]
        record.fallback_count = statistics["fallback_count"]
        if delta is None:
            fields = [DELTA_FIRST_PASS] * statistics["layers"]
        else:
            fields = [delta_field(value) for value in delta]
        record.delta = fields + [0] * (num_layer - statistics["layers"])
        record.kappa = statistics["kappa"]
        record.gamma = statistics["gamma"]
        record.sinr_log2 = statistics["sinr_log2"]
    return record


def aborted_records(desc, settings, weights, requests, slot):
    """Records that a job aborted while it runs may give, with the final pass of each.

    An abort during pass j before the final pass moves the job's erasures to
    pass j + 1, and one that falls between passes j and j + 1 takes pass j + 1
    as its final pass. Both give the figures of pass j, the Delta with which
    pass j was equalized and the passes that had ended before the abort. An
    abort during the final pass keeps that pass and its figures.

    An abort during the re-inversion of pass j >= 1 can also let the record
    leave before the fb_weight_stats of pass j arrives (zm_sched Specification,
    section 8.3). Such a record carries the figures of pass j - 1, the last
    pass whose weights were complete, with the Delta of pass j, whose
    fb_weight_job was sent. An abort in pass j ahead of that fb_weight_job
    gives the figures and Delta of pass j - 1 with the final pass of pass j.
    """
    last = desc.passes - 1

    # figures of pass k - 1 and the Delta of the job record of pass k
    runs = {}

    def run(stop):
        if stop not in runs:
            _, statistics, used = multi_pass(desc, settings, weights, requests, slot,
                                             DeltaLanes(), stop_pass=stop)
            runs[stop] = (statistics, used)
        return runs[stop]

    candidates = []

    def add(final, statistics, used, passes_done):
        record = completion(desc, records.ABORTED, statistics, settings.num_layer, used,
                            passes_done)
        if all(final != other or record.words() != kept.words() for other, kept in candidates):
            candidates.append((final, record))

    for pass_number in range(desc.passes):
        statistics, _ = run(pass_number + 1)
        used = run(pass_number)[1] if pass_number else None
        final = min(pass_number + 1, last)
        ended = [pass_number] if pass_number == last else [pass_number, pass_number + 1]
        for passes_done in ended:
            add(final, statistics, used, passes_done)
    for pass_number in range(1, desc.passes):
        final = min(pass_number + 1, last)
        statistics, used = run(pass_number)
        add(final, statistics, used, pass_number)
        add(final, statistics, run(pass_number - 1)[1] if pass_number > 1 else None, pass_number)
    return candidates


# ----------------------------------------------------------------------------
# Gram spill
# ----------------------------------------------------------------------------
def spill_units(desc):
    """Granule units u of the job's spill records, in ascending order."""
    if desc.granule == 12:
        return [3 * (desc.prb_start + g) for g in range(desc.prb_count)]
    return [3 * desc.prb_start + g for g in range(3 * desc.prb_count)]


def spill_addresses(desc, settings, spill_set):
    base = settings.spill_base + spill_set * SPILL_SET_BYTES
    return [base + SPILL_RECORD_BYTES * unit for unit in spill_units(desc)]


def spill_write_fails(desc, settings, spill_set):
    if settings.spill_write_error is None:
        return False
    low, high = settings.spill_write_error
    return any(addr <= high and low <= addr + SPILL_RECORD_BYTES - 1
               for addr in spill_addresses(desc, settings, spill_set))


def reload_fails(memory, desc, settings, spill_set):
    return any(memory.fails(addr, SPILL_RECORD_BYTES)
               for addr in spill_addresses(desc, settings, spill_set))


def reloaded_requests(memory, desc, settings, spill_set, requests):
    """Inverter requests of pass 1, a record read with an error unpacked from zero data."""
    reloaded = []
    for addr, request in zip(spill_addresses(desc, settings, spill_set), requests):
        if memory.fails(addr, SPILL_RECORD_BYTES):
            zero = [[(0, 0)] * settings.num_layer for _ in range(settings.num_layer)]
            request = dict(request, gram=zero, gram_exp=0)
        reloaded.append(request)
    return reloaded


def reload_error_figures(desc, settings, weights, requests, delta):
    """fb_weight_stats figures of pass 1 from the reloaded requests, counts of both passes."""
    num_layer = settings.num_layer
    layers = max(1, min(desc.num_layers, num_layer))
    totals = sum_counts({}, first_pass_figures(desc, settings, weights))
    scales = dfe.layer_scales(delta, layers, num_layer)
    scaled = pass_requests(requests, scales)
    inverses = [inv.invert(request, num_layer, settings.pivot_min,
                           settings.resid_bound_ufloat())
                for request in scaled]
    statistics = dfe.feedback_statistics(desc, inverses, scaled, scales, num_layer)
    return dict(statistics, **sum_counts(totals, statistics))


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
    any tail of them as erasures. With next_slot_bound set, the abort or
    flush comes after the start of the following slot was accepted, and
    that slot's jobs fail in their first pass.
    """
    blocks = []
    completions = []
    queued = []
    waiting = []
    weights = {}
    result = Result(blocks, completions)
    state = {"newest": None, "spill_set": 0}
    deltas = DeltaLanes()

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
            if table_error(memory, desc, settings.num_ant):
                weights[id(desc)] = None
            else:
                weights[id(desc)] = job_tables(memory, desc, settings)

    posts = []
    first = 0
    for count, before in settings.post_points():
        posts.append((first, first + count, before))
        first += count

    # an abort that reaches a job while it is still queued, after the batches
    # posted ahead of it at the same stream position
    abort_done = []

    def abort_queued():
        if abort_done:
            return
        abort_done.append(True)
        intake()
        # The tables of a queued job may be read before its slot arrives, so the
        # record carries its first-pass figures, or zero when they were not ready.
        for desc in [job for job in queued if settings.aborts(job)]:
            queued.remove(desc)
            fail_job(desc, records.ABORTED, error=False, statistics=figures_of(desc))
        intake()

    def post_due(position):
        for batch, (low, high, before) in enumerate(posts):
            if before is not None and before == position:
                if position == settings.abort_slot and settings.abort_after_posts is not None \
                        and batch >= settings.abort_after_posts:
                    abort_queued()
                waiting.extend(range(low, high))
        intake()

    def fail_job(desc, status, error, pass_number=0, passes_done=0, statistics=None,
                 delta=None):
        if desc.desc_type == records.DESC_UL_JOB:
            blocks.extend(erasure_blocks(desc, error, pass_number))
        completions.append(completion(desc, status, statistics, settings.num_layer, delta,
                                      passes_done))

    # first-pass figures, which a job without a table error receives
    def figures_of(desc):
        if weights[id(desc)] is None:
            return None
        return first_pass_figures(desc, settings, weights[id(desc)])

    # a newer newest number retires every queued job of an older slot
    def advance(number):
        state["newest"] = number
        for desc in [job for job in queued if records.older(job.slot_num, number)]:
            queued.remove(desc)
            fail_job(desc, records.SLOT_MISSING, error=True)

    # slots in stream order
    previous = None
    flushed = False
    started = None
    slots = parse_stream(beats, settings.num_ant)
    for position, slot in enumerate(slots):
        post_due(position)
        if position == started:
            previous = slot.slot_num
            continue

        if position == settings.abort_slot:
            abort_queued()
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
        aborted = position in (settings.flush_slot, settings.abort_all_slot)
        spill_set = state["spill_set"]
        state["spill_set"] = (spill_set + 1) % SPILL_SETS
        for desc in bound:
            queued.remove(desc)
            if desc.desc_type != records.DESC_UL_JOB:
                status = records.INPUT_ERROR if slot.corrupt else records.OK
                completions.append(completion(desc, records.ABORTED if aborted else status))
            elif slot.corrupt and desc.passes == 1 and weights[id(desc)] is not None:
                blocks.extend(framing_blocks(desc, settings, weights[id(desc)][:4], slot))
                completions.append(completion(
                    desc, records.INPUT_ERROR,
                    first_pass_figures(desc, settings, weights[id(desc)]), settings.num_layer))
            elif slot.corrupt:
                # the slot fails its jobs during their first pass
                fail_job(desc, records.INPUT_ERROR, error=True,
                         pass_number=min(1, desc.passes - 1),
                         statistics=figures_of(desc))
            elif weights[id(desc)] is None:
                fail_job(desc, records.AXI_ERROR, error=True)
            elif desc.passes > 1 and spill_write_fails(desc, settings, spill_set):
                # The first slot of the stream is bound, and its pass 0 begun, while its
                # tables are still read, so the error fails the job during pass 0. Elsewhere
                # the pass depends on timing that the model does not follow.
                if position != 0:
                    raise ValueError("a spill write error is placed in the first slot only")
                fail_job(desc, records.AXI_ERROR, error=True, pass_number=1,
                         statistics=figures_of(desc))
            elif desc.passes > 1 and reload_fails(memory, desc, settings, spill_set):
                # pass 0 runs, and the reload of pass 1 fails the job
                _, _, sent = multi_pass(desc, settings, weights[id(desc)][:4],
                                        weights[id(desc)][4], slot, deltas, stop_pass=1)
                reloaded = reloaded_requests(memory, desc, settings, spill_set,
                                             weights[id(desc)][4])
                statistics = reload_error_figures(desc, settings, weights[id(desc)], reloaded,
                                                  sent)
                fail_job(desc, records.AXI_ERROR, error=True,
                         pass_number=min(2, desc.passes - 1), passes_done=1,
                         statistics=statistics, delta=sent)
            else:
                if desc.passes == 1:
                    job_blocks, statistics = first_pass(desc, settings, weights[id(desc)][:4],
                                                        slot)
                    used = None
                else:
                    job_blocks, statistics, used = multi_pass(
                        desc, settings, weights[id(desc)][:4], weights[id(desc)][4], slot,
                        deltas, figures_seen=settings.figures_seen)
                blocks.extend(job_blocks)
                if settings.aborts(desc) and settings.abort_slot_nums is not None:
                    candidates = aborted_records(desc, settings, weights[id(desc)][:4],
                                                 weights[id(desc)][4], slot)
                    result.alternatives.extend(candidates)
                    completions.append(candidates[0][1])
                elif aborted or settings.aborts(desc):
                    completions.append(completion(desc, records.ABORTED))
                else:
                    completions.append(completion(desc, records.OK, statistics,
                                                  settings.num_layer, used))

        # The next slot was accepted before the abort, which reaches its jobs
        # before or during their first pass. A job with feedback passes then
        # sends its erasures in pass 0 or pass 1, with passes_done 0 for both.
        if aborted and settings.next_slot_bound:
            started = position + 1
            number = slots[started].slot_num
            if not any(job.slot_num == number for job in queued):
                raise ValueError("the slot accepted before the abort has no queued job")
            for desc in [job for job in queued if job.slot_num == number]:
                queued.remove(desc)
                fail_job(desc, records.ABORTED, error=False,
                         pass_number=min(1, desc.passes - 1))
                if desc.desc_type == records.DESC_UL_JOB and desc.passes > 1 \
                        and desc.active_symbols():
                    result.pass_alternatives.extend([(desc.tag, 0, 0), (desc.tag, 1, 0)])
            if newer(number, state["newest"]):
                advance(number)
            state["spill_set"] = (state["spill_set"] + 1) % SPILL_SETS

        # a flush empties the queue
        if aborted:
            flushed = True
            for desc in list(queued):
                queued.remove(desc)
                fail_job(desc, records.ABORTED, error=False)
        intake()
    if settings.flush_slot is not None and not flushed:
        raise ValueError("the flush falls in no accepted slot")

    # an abort placed behind the start of the last slot reaches the queue at the end
    if settings.abort_slot == len(slots):
        abort_queued()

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
