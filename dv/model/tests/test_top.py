# ============================================================================
# test_top.py : uplink first-pass model, records and case outcomes
# ============================================================================

import numpy as np
import pytest
import scipy.linalg

import gen_top_case
import measure_sinr_top
from zm_ideal import constellation
from zm_model import dft, inv, records, top
from zm_model.memory import Memory, SlotInput, parse_stream, slot_beats


# ----------------------------------------------------------------------------
# Descriptors and records
# ----------------------------------------------------------------------------
def test_descriptor_round_trip():
    desc = records.UplinkDescriptor(tag=0xA5, slot_num=0xFE, last_in_slot=1, waveform=1,
                                    inv_mode=1, prb_start=272, prb_count=511, num_layers=16,
                                    passes=4, granule=12, neumann_factors=3,
                                    symbol_mask=0x2AAA, chan_exp=-7,
                                    modulation=tuple([2, 4, 6, 8] * 4),
                                    chan_addr=0x1234_5678_9ABC_DEC0, noise_addr=0xFFFF_0040)
    memory = Memory()
    memory.write_words(0x400, desc.words())
    assert top.read_descriptor(memory, 0x400) == desc


@pytest.mark.parametrize("change,status", [
    ({"desc_type": 0x03}, records.REJ_TYPE),
    ({"prb_start": 272, "prb_count": 2}, records.REJ_PRB),
    ({"prb_count": 0}, records.REJ_PRB),
    ({"waveform": 1, "prb_count": 7}, records.REJ_PRB),
    ({"waveform": 1, "prb_count": 272}, records.REJ_PRB),
    ({"num_layers": 9}, records.REJ_LAYERS),
    ({"passes": 0}, records.REJ_PASSES),
    ({"granule": 8}, records.REJ_GRANULE),
    ({"modulation": (2, 2, 2, 2, 2, 2, 2, 10)}, records.REJ_MOD),
    ({"inv_mode": 1, "neumann_factors": 5}, records.REJ_FACTORS),
    ({"granule": 8, "passes": 7}, records.REJ_PASSES),
    ({"waveform": 1, "prb_count": 270}, records.OK),
    ({"desc_type": 0x02, "prb_count": 0}, records.OK),
])
def test_static_checks(change, status):
    fields = {"num_layers": 8, "modulation": (2,) * 8}
    fields.update(change)
    assert records.static_status(records.UplinkDescriptor(**fields), 8) == status


def test_queue_checks():
    first = records.UplinkDescriptor(tag=1, slot_num=5, prb_start=10, prb_count=4)
    assert records.queue_status(records.UplinkDescriptor(tag=1, slot_num=5, prb_start=40),
                                [first], None) == records.REJ_DUPLICATE
    assert records.queue_status(records.UplinkDescriptor(tag=2, slot_num=5, prb_start=13),
                                [first], None) == records.REJ_OVERLAP
    assert records.queue_status(records.UplinkDescriptor(tag=2, slot_num=6, prb_start=13),
                                [first], None) == records.OK
    last = records.UplinkDescriptor(tag=3, slot_num=5, prb_start=20, last_in_slot=1)
    assert records.queue_status(records.UplinkDescriptor(tag=4, slot_num=5, prb_start=30),
                                [first, last], None) == records.REJ_LAST
    full = [records.UplinkDescriptor(tag=t, slot_num=7, prb_start=t) for t in range(32)]
    assert records.queue_status(records.UplinkDescriptor(tag=40, slot_num=7, prb_start=100),
                                full, None) == records.REJ_JOB_COUNT
    assert records.queue_status(records.UplinkDescriptor(tag=9, slot_num=250), [], 3) == \
        records.REJ_SLOT_DONE
    assert records.queue_status(records.UplinkDescriptor(tag=9, slot_num=4), [], 3) == \
        records.OK
    assert records.queue_status(records.UplinkDescriptor(tag=9, slot_num=3), [], 3) == \
        records.REJ_SLOT_DONE


def test_completion_words():
    record = records.Completion(tag=7, slot_num=9, status=records.OK, singular_count=2,
                                residual_count=70000, passes_done=1,
                                kappa=[0x1001, 0x1002], gamma=[0x4000], sinr_log2=[-5, 300])
    words = record.words()
    assert len(words) == 48
    assert words[0] == 0x00090781
    assert words[1] == 0xFFFF0002
    assert words[2] == 1
    assert words[12] == 0x10021001
    assert words[20] == 0x4000
    assert words[28] == 0x012CFFFB
    assert not any(words[36:])


# ----------------------------------------------------------------------------
# Arithmetic against numpy and scipy
# ----------------------------------------------------------------------------
def small_job(seed, granule=4, prb_count=2, waveform=0, snr_db=30.0):
    """Memory with the tables of one job and its double-precision channel."""
    rng = np.random.default_rng(seed)
    num_ant, num_layer = top.BUILDS["small"]
    desc = records.UplinkDescriptor(tag=1, prb_count=prb_count, num_layers=num_layer,
                                    granule=granule, waveform=waveform,
                                    modulation=(2,) * num_layer, chan_addr=0x10000,
                                    noise_addr=0x80000)
    job = gen_top_case.Job(rng, desc, num_ant, {})
    gains = 10.0 ** (rng.uniform(-6, 6, num_ant) / 20.0)
    memory = Memory()
    variance = np.full(num_ant, 10.0 ** (-snr_db / 10.0))
    data, desc.chan_exp = gen_top_case.channel_table(job, gains, np.ones(num_ant), num_ant)
    memory.write(desc.chan_addr, data)
    memory.write_words(desc.noise_addr, gen_top_case.noise_table(gains, variance))
    return memory, desc, top.Settings(num_ant, num_layer, 0, 2, 0)


def test_inverse_against_scipy():
    memory, desc, settings = small_job(11)
    h_re, h_im = top.read_channel(memory, desc, settings.num_ant)
    noise = top.read_noise(memory, desc, settings.num_ant)
    variance = np.array([m * 2.0 ** (e - 15) for m, e in noise])
    _, _, _, inverses = top.job_weights(memory, desc, settings)
    layers = settings.num_layer
    for index, result in enumerate(inverses):
        h = (h_re[index] + 1j * h_im[index])[:, :layers] * 2.0**desc.chan_exp
        exact = scipy.linalg.inv(h.conj().T @ (h / variance[:, None]) + np.eye(layers))
        seen = np.array([[inv.delivered_value(result, p, q) for q in range(layers)]
                         for p in range(layers)])
        scale = np.sqrt(np.outer(np.diag(exact).real, np.diag(exact).real))
        assert np.max(np.abs(seen - exact) / scale) < 2.0**-8
        assert np.allclose(np.diag(seen).real, np.diag(exact).real, rtol=2.0**-9)
        assert result["singular_count"] == 0 and result["ill_conditioned"] == 0


@pytest.mark.parametrize("size", [12, 1500, 3240])
def test_idft_against_numpy(size):
    rng = np.random.default_rng(size)
    re = np.round(rng.normal(0, 2000, size)).astype(np.int64)
    im = np.round(rng.normal(0, 2000, size)).astype(np.int64)
    out_re, out_im = dft.dft(re, im, inverse=True)
    exact = np.fft.ifft(re + 1j * im, norm="ortho")
    sigma = np.sqrt(np.mean(np.concatenate([re, im]).astype(float) ** 2))
    stages = sum(1 for radix in dft.slot_radices(size) if radix > 1)
    error = np.concatenate([out_re - exact.real, out_im - exact.imag])
    assert np.max(np.abs(error)) <= 2 + (stages + 2) * sigma / 512
    assert np.sqrt(np.mean(error**2)) <= 0.5 + (stages + 2) * sigma / 2048


@pytest.mark.parametrize("waveform", [0, 1])
@pytest.mark.parametrize("snr_db", [20.0, 30.0])
def test_first_pass_sinr_agrees_with_double_precision(waveform, snr_db):
    results = [measure_sinr_top.draw(seed, "small", snr_db, 2, 4, 4, waveform)
               for seed in range(3)]
    table = measure_sinr_top.summarize(results)
    for kind in ("reported", "measured"):
        assert abs(table[kind]["mean_difference_db"]) < 0.3
        assert abs(table[kind]["worst_difference_db"]) < 1.0


# ----------------------------------------------------------------------------
# Case outcomes
# ----------------------------------------------------------------------------
def run_case(name):
    case = gen_top_case.load_case(name)
    config, memory, beats, jobs = gen_top_case.build_case(case, "small", 1)
    return config, gen_top_case.expected(config, memory, beats, case), jobs


def statuses(result):
    return {record.tag: record.status for record in result.completions}


def check_block_set(result, descs):
    """One block per active symbol and layer, in order, of the job's full length."""
    for desc in descs:
        blocks = [block for block in result.blocks if block.tag == desc.tag]
        order = [(block.symbol, block.layer) for block in blocks]
        assert order == [(s, l) for s in desc.active_symbols() for l in range(desc.num_layers)]
        for block in blocks:
            assert len(block.data) == desc.subcarriers() * desc.layer_modulation(block.layer)


def test_ofdm_decisions_are_error_free():
    config, result, jobs = run_case("ofdm_16qam")
    job = next(iter(jobs.values()))
    check_block_set(result, [job.desc])
    assert statuses(result) == {17: records.OK}
    for block in result.blocks:
        codes = np.frombuffer(block.data, dtype=np.int8)
        assert np.array_equal((codes < 0).astype(np.int8), job.bits[block.symbol, block.layer])
    record = result.completions[0]
    assert all(abs(gamma - 16384) <= 16 for gamma in record.gamma)


def test_slot_binding_outcomes():
    config, result, jobs = run_case("slot_no_job")
    assert result.dropped_slots == 1 and statuses(result) == {21: records.OK}

    config, result, jobs = run_case("job_no_slot")
    assert statuses(result) == {100: records.SLOT_MISSING, 101: records.OK}
    missing = [block for block in result.blocks if block.tag == 100]
    assert missing and all(block.erasure and block.error and not any(block.data)
                           for block in missing)
    check_block_set(result, [job.desc for job in jobs.values()])

    config, result, jobs = run_case("empty_slot")
    assert result.dropped_slots == 0
    assert statuses(result) == {210: records.OK, 211: records.OK}

    config, result, jobs = run_case("slot_done")
    assert config["ul_desc_late"] == 2
    assert statuses(result) == {251: records.OK, 252: records.REJ_SLOT_DONE,
                                253: records.REJ_SLOT_DONE}


def test_scheduler_rule_outcomes():
    config, result, jobs = run_case("late_descriptor")
    assert config["ul_desc_first"] == 2
    assert statuses(result) == {170: records.OK, 171: records.OK, 172: records.REJ_SLOT_DONE,
                                173: records.REJ_SLOT_DONE, 174: records.OK}

    config, result, jobs = run_case("buffers_taken")
    assert result.dropped_slots == 1
    assert statuses(result) == {180: records.OK, 181: records.OK, 182: records.SLOT_MISSING}
    assert all(block.erasure and block.error for block in result.blocks if block.tag == 182)
    check_block_set(result, [job.desc for job in jobs.values()])

    config, result, jobs = run_case("corrupt_slot_number")
    assert result.dropped_slots == 1
    assert statuses(result) == {190: records.OK, 191: records.OK}


def test_flush_and_late_table_outcomes():
    config, result, jobs = run_case("flush")
    assert result.dropped_slots == 1
    assert statuses(result) == {160: records.ABORTED, 161: records.ABORTED,
                                162: records.ABORTED, 163: records.OK}
    flushed = [block for block in result.blocks if block.tag == 162]
    assert flushed and all(block.erasure and not block.error for block in flushed)
    assert not any(block.erasure for block in result.blocks if block.tag != 162)
    check_block_set(result, [job.desc for job in jobs.values()])

    config, result, jobs = run_case("tables_late")
    assert config["ul_desc_first"] == 1
    assert statuses(result) == {140: records.OK, 141: records.OK, 142: records.OK}


def test_failure_outcomes():
    config, result, jobs = run_case("framing_error")
    assert statuses(result) == {230: records.INPUT_ERROR, 231: records.OK}
    assert all(block.erasure and block.error for block in result.blocks if block.tag == 230)

    config, result, jobs = run_case("table_error")
    assert statuses(result) == {220: records.OK, 221: records.AXI_ERROR}
    assert all(block.erasure and block.error for block in result.blocks if block.tag == 221)
    assert not any(block.erasure for block in result.blocks if block.tag == 220)
    check_block_set(result, [job.desc for job in jobs.values()])


def ideal_codes(config, memory, beats):
    """LLR codes of every block from the case's integer inputs, in double precision."""
    num_ant = config["num_ant"]
    slot = parse_stream(beats, num_ant)[0]
    desc = top.read_descriptor(memory, config["ul_ring_base"])
    h_re, h_im = top.read_channel(memory, desc, num_ant)
    h = (h_re + 1j * h_im)[:, :, :desc.num_layers] * 2.0**desc.chan_exp
    variance = np.array([m * 2.0 ** (e - 15) for m, e in top.read_noise(memory, desc, num_ant)])
    weighted = h / variance[None, :, None]
    x = np.linalg.inv(np.einsum("gap,gaq->gpq", h.conj(), weighted) + np.eye(desc.num_layers))
    x_diag = np.real(np.diagonal(x, axis1=1, axis2=2))
    first, count = 12 * desc.prb_start, desc.subcarriers()
    granule = np.arange(count) // desc.granule

    codes = {}
    for symbol in desc.active_symbols():
        samples = slot.samples[symbol, first:first + count]
        exponents = slot.exponents[symbol, desc.prb_start:desc.prb_start + desc.prb_count]
        y = (samples[..., 0] + 1j * samples[..., 1]) * 2.0 ** np.repeat(exponents, 12, axis=0)
        matched = np.einsum("kap,ka->kp", weighted[granule].conj(), y)
        z = np.einsum("kpq,kq->kp", x[granule], matched)
        if desc.waveform:
            z = np.fft.ifft(z / np.mean(1 - x_diag, axis=0), axis=0, norm="ortho")
            nu = np.broadcast_to(np.mean(x_diag / (1 - x_diag), axis=0), z.shape)
        else:
            z = z / (1 - x_diag[granule])
            nu = (x_diag / (1 - x_diag))[granule]
        for layer in range(desc.num_layers):
            llr = constellation.maxlog_llr(z[:, layer], nu[:, layer],
                                           desc.layer_modulation(layer)).reshape(-1)
            codes[symbol, layer] = np.clip(np.round(4 * llr), -127, 127)
    return codes


@pytest.mark.parametrize("name", ["ofdm_low_snr", "dfts_low_snr"])
def test_llr_codes_against_double_precision(name):
    case = gen_top_case.load_case(name)
    config, memory, beats, _ = gen_top_case.build_case(case, "small", 1)
    result = gen_top_case.expected(config, memory, beats, case)
    ideal = ideal_codes(config, memory, beats)
    assert len(result.blocks) == len(ideal)
    for block in result.blocks:
        codes = np.frombuffer(block.data, dtype=np.int8).astype(np.int64)
        assert np.max(np.abs(codes - ideal[block.symbol, block.layer])) <= 1


# ----------------------------------------------------------------------------
# Stream gap rule
# ----------------------------------------------------------------------------
GAP_TABLES = 0x100_0000


def gap_run(monkeypatch, queued, stream, later=()):
    """Outcome of slot starts against queued descriptors, without arithmetic.

    Job tables read SLVERR, so every job that binds a slot fails as
    AXI_ERROR and one that is retired first fails as SLOT_MISSING. A
    descriptor given as (slot, tag) is a job, and as (slot, tag, "empty") an
    empty-slot descriptor. The later descriptors are posted before the last
    slot start.
    """
    descs = []
    for index, entry in enumerate(list(queued) + list(later)):
        slot_num, tag = entry[:2]
        kind = records.DESC_UL_EMPTY if entry[2:] == ("empty",) else records.DESC_UL_JOB
        descs.append(records.UplinkDescriptor(
            desc_type=kind, tag=tag, slot_num=slot_num, last_in_slot=1, num_layers=2,
            modulation=(2, 2), symbol_mask=0x0003, chan_addr=GAP_TABLES + index * 0x10000,
            noise_addr=GAP_TABLES + index * 0x10000 + 0x8000))
    memory = Memory()
    memory.error_ranges.append((GAP_TABLES, GAP_TABLES + 0xFF_FFFF))
    num_ant, num_layer = top.BUILDS["small"]
    slots = [SlotInput(number, None, None, complete=True) for number in stream]
    monkeypatch.setattr(top, "parse_stream", lambda beats, count: slots)
    posts = ((len(queued), 0), (len(later), len(stream) - 1))
    settings = top.Settings(num_ant, num_layer, 0, 256, len(descs), posts=posts,
                            ring_words=dict(enumerate(desc.words() for desc in descs)))
    return top.run(settings, memory, [])


def test_follows_and_newer():
    assert top.follows(15, 14) and top.follows(0, 255)
    assert not top.follows(16, 14) and not top.follows(14, 14) and not top.follows(5, None)
    assert top.newer(15, 9) and top.newer(1, 255) and top.newer(7, None)
    assert not top.newer(9, 9) and not top.newer(8, 9) and not top.newer(137, 9)


def test_second_consecutive_dropped_start_retires_the_queue(monkeypatch):
    queued = [(9, 1, "empty"), (10, 2), (11, 3), (12, 4)]
    result = gap_run(monkeypatch, queued, [9, 14])
    assert result.dropped_slots == 1
    assert statuses(result) == {1: records.OK}

    result = gap_run(monkeypatch, queued, [9, 14, 15])
    assert result.dropped_slots == 2
    assert statuses(result) == {1: records.OK, 2: records.SLOT_MISSING,
                                3: records.SLOT_MISSING, 4: records.SLOT_MISSING}
    assert len(result.blocks) == 3 * 2 * 2
    assert all(block.erasure and block.error and not any(block.data) for block in result.blocks)


def test_dropped_start_that_does_not_follow_changes_nothing(monkeypatch):
    queued = [(9, 1, "empty"), (10, 2), (11, 3, "empty")]
    result = gap_run(monkeypatch, queued, [9, 14, 16, 11])
    assert result.dropped_slots == 2
    assert statuses(result) == {1: records.OK, 2: records.SLOT_MISSING, 3: records.OK}

    # a repeated number never follows its predecessor
    result = gap_run(monkeypatch, queued, [9, 9, 11])
    assert statuses(result) == {1: records.OK, 2: records.SLOT_MISSING, 3: records.OK}


def test_first_start_after_reset_has_no_predecessor(monkeypatch):
    result = gap_run(monkeypatch, [(10, 2), (11, 3, "empty")], [12, 11])
    assert result.dropped_slots == 1
    assert statuses(result) == {2: records.SLOT_MISSING, 3: records.OK}

    result = gap_run(monkeypatch, [(30, 2, "empty"), (32, 3, "empty")], [31, 30, 32])
    assert statuses(result) == {2: records.OK, 3: records.OK}


def test_gap_rule_sets_the_newest_number(monkeypatch):
    later = [(41, 5), (42, 6), (43, 7, "empty")]
    result = gap_run(monkeypatch, [(40, 1, "empty")], [40, 41, 42, 43], later)
    assert result.dropped_slots == 2
    assert statuses(result) == {1: records.OK, 5: records.REJ_SLOT_DONE,
                                6: records.REJ_SLOT_DONE, 7: records.OK}

    # across the wrap of the slot number
    result = gap_run(monkeypatch, [(255, 1, "empty"), (1, 2, "empty")], [255, 0, 1], [(0, 3)])
    assert statuses(result) == {1: records.OK, 2: records.OK, 3: records.REJ_SLOT_DONE}


def test_rule_ignores_a_start_dropped_for_want_of_a_buffer(monkeypatch):
    queued = [(6, 1, "empty"), (7, 2, "empty"), (5, 3)]
    result = gap_run(monkeypatch, queued, [4, 5, 6, 7])
    assert result.dropped_slots == 2
    assert statuses(result) == {1: records.OK, 2: records.OK, 3: records.SLOT_MISSING}


def test_full_queue_holds_the_ring_until_the_gap_closes(monkeypatch):
    queued = [(9, 1, "empty"), (10, 2), (11, 3), (12, 4)]
    later = [(13, 5), (16, 6, "empty")]
    result = gap_run(monkeypatch, queued, [9, 14, 15, 16], later)
    assert statuses(result) == {1: records.OK, 2: records.SLOT_MISSING, 3: records.SLOT_MISSING,
                                4: records.SLOT_MISSING, 5: records.REJ_SLOT_DONE,
                                6: records.OK}

    # a fifth slot waits in the ring while four slots are queued
    assert top.queue_full(records.UplinkDescriptor(slot_num=14),
                          [records.UplinkDescriptor(slot_num=n) for n in (10, 11, 12, 13)])
    assert not top.queue_full(records.UplinkDescriptor(slot_num=13),
                              [records.UplinkDescriptor(slot_num=n) for n in (10, 11, 12, 13)])
    assert top.queue_full(records.UplinkDescriptor(slot_num=10),
                          [records.UplinkDescriptor(slot_num=10, tag=t) for t in range(96)])


def test_gap_and_idle_slot_cases():
    config, result, jobs = run_case("stream_gap")
    assert result.dropped_slots == 2 and config["ul_desc_first"] == 4
    assert statuses(result) == {120: records.OK, 121: records.SLOT_MISSING,
                                122: records.SLOT_MISSING, 123: records.SLOT_MISSING,
                                124: records.SLOT_MISSING, 125: records.OK, 126: records.OK}
    check_block_set(result, [job.desc for job in jobs.values()])

    config, result, jobs = run_case("skipped_slots")
    assert result.dropped_slots == 0
    assert statuses(result) == {136: records.SLOT_MISSING, 137: records.SLOT_MISSING,
                                138: records.OK}

    config, result, jobs = run_case("idle_slots")
    assert result.dropped_slots == 2
    assert statuses(result) == {130: records.OK, 131: records.REJ_SLOT_DONE,
                                132: records.REJ_SLOT_DONE, 133: records.OK}


def test_ring_and_queued_abort_cases():
    config, result, jobs = run_case("ul_ring_wrap")
    assert config["ul_ring_size"] == 4 and config["ul_desc_first"] == 3
    assert set(statuses(result).values()) == {records.OK} and len(result.completions) == 6
    check_block_set(result, [job.desc for job in jobs.values()])

    config, result, jobs = run_case("abort_queued")
    assert statuses(result) == {245: records.OK, 246: records.ABORTED, 247: records.OK}
    aborted = [block for block in result.blocks if block.tag == 246]
    assert aborted and all(block.erasure and not block.error and not any(block.data)
                           for block in aborted)
    check_block_set(result, [job.desc for job in jobs.values()])

    config, result, jobs = run_case("abort_empties_slot")
    assert result.dropped_slots == 1
    assert statuses(result) == {250: records.OK, 251: records.ABORTED, 252: records.OK}
    assert all(block.erasure and not block.error for block in result.blocks if block.tag == 251)

    config, result, jobs = run_case("noise_error")
    assert statuses(result) == {225: records.AXI_ERROR, 226: records.OK}
    assert config["expect_err_detail"] == 0x0E

    config, result, jobs = run_case("cpl_ring_wrap")
    assert [record.status for record in result.completions] == [
        records.REJ_LAYERS, records.REJ_GRANULE, records.REJ_MOD, records.REJ_PRB,
        records.OK, records.OK, records.OK]


@pytest.mark.parametrize("name", ["abort_queued_paused", "abort_queued_paused_two_pass"])
def test_abort_of_a_queued_job_while_its_slot_is_not_on_the_stream(name):
    config, result, jobs = run_case(name)
    assert config["abort_in_steps"] == 1 and config["abort_tag"] == 21
    assert statuses(result) == {20: records.OK, 21: records.ABORTED}
    aborted = [block for block in result.blocks if block.tag == 21]
    assert aborted and all(block.erasure and not block.error and not any(block.data)
                           for block in aborted)
    check_block_set(result, [job.desc for job in jobs.values()])


# ----------------------------------------------------------------------------
# Slot start inside a slot
# ----------------------------------------------------------------------------
def decisions(block):
    return (np.frombuffer(block.data, dtype=np.int8) < 0).astype(np.int8)


@pytest.mark.parametrize("name,symbol,group,subcarrier", [
    ("slot_start_inside", 3, 1, 1500),
    ("slot_start_inside_boundary", 9, 1, 0),
])
def test_slot_start_inside_a_slot(name, symbol, group, subcarrier):
    config, result, jobs = run_case(name)
    cut, runs = jobs.values()
    per_slot = 14 * 2 * 3276
    assert config["stream_beats"] == (2 * symbol + group) * 3276 + subcarrier + per_slot
    assert result.dropped_slots == 0 and result.input_errors == 1
    assert statuses(result) == {cut.desc.tag: records.INPUT_ERROR, runs.desc.tag: records.OK}
    check_block_set(result, [cut.desc, runs.desc])
    for block in result.blocks:
        job = cut if block.tag == cut.desc.tag else runs
        if block.tag == cut.desc.tag and block.symbol >= symbol:
            assert block.erasure and block.error and not any(block.data)
        else:
            assert not block.erasure and not block.error
            assert np.array_equal(decisions(block), job.bits[block.symbol, block.layer])


def test_slot_start_ends_the_open_slot():
    num_ant = 32
    zeros = (np.zeros((14, 3276, num_ant, 2), np.int64), np.zeros((14, 273, num_ant), np.int64))
    first = slot_beats(5, *zeros, num_ant)
    second = slot_beats(6, *zeros, num_ant)
    third = slot_beats(7, *zeros, num_ant)

    # a start in group 0 of symbol 2, and a tlast error on the start of slot 7
    third[0].last = 1
    beats = first[:4 * 3276 + 17] + second[:100] + third + slot_beats(8, *zeros, num_ant)
    slots = parse_stream(beats, num_ant)
    assert [slot.slot_num for slot in slots] == [5, 6, 7, 8]
    assert [slot.corrupt for slot in slots] == [True, True, True, False]
    assert [slot.error_symbol for slot in slots] == [2, 0, 0, None]
    assert slots[3].complete

    # a start after a tlast error finds the slot already ended
    first[50].last = 1
    slots = parse_stream(first[:3276] + second, num_ant)
    assert [slot.error_symbol for slot in slots] == [0, None]
    assert slots[1].complete and not slots[1].corrupt
