# ============================================================================
# test_dltop.py : downlink top-level model, streams and case outcomes
# ============================================================================

import numpy as np
import pytest

import gen_dl_case
import gen_top_case
from zm_model import dlw, dltop, prec, records
from zm_model.memory import NUM_SUBCARRIER, NUM_SYMBOL, Memory

NUM_ANT = 32
NUM_LAYER = 8
GROUPS = NUM_ANT // 16
SLOT_BEATS = NUM_SYMBOL * NUM_SUBCARRIER * GROUPS
SETTINGS = dltop.Settings(NUM_ANT, NUM_LAYER)


def make_jobs(entries, seed=1):
    """Descriptors with their tables in a fresh memory, as the case generator writes them."""
    rng = np.random.default_rng(seed)
    memory = Memory()
    descs = []
    for index, (entry, last) in enumerate(zip(entries, gen_dl_case.last_flags(entries))):
        desc = gen_dl_case.descriptor(entry, NUM_LAYER, last, index)
        data, desc.chan_exp = gen_dl_case.channel_table(rng, entry, desc, NUM_ANT)
        memory.write(desc.chan_addr, data)
        descs.append(desc)
    return memory, descs, rng


def slot_of(rng, descs, number, **options):
    lanes = gen_dl_case.slot_lanes(rng, [desc for desc in descs if desc.slot_num == number], {})
    return lanes, dltop.slot_stream(number, lanes,
                                    [desc for desc in descs if desc.slot_num == number],
                                    **options)


def statuses(result):
    return {record.tag: record.status for record in result.completions}


def error_start(beats):
    flags = [beat.user & dltop.DLIQ_ERROR for beat in beats]
    return flags.index(dltop.DLIQ_ERROR) if any(flags) else None


TWO_JOBS = [
    {"tag": 10, "slot_num": 3, "prb_start": 0, "prb_count": 1, "num_layers": 4, "alpha": 0.5},
    {"tag": 11, "slot_num": 3, "prb_start": 5, "prb_count": 1, "num_layers": 2, "alpha": 0.5},
    {"tag": 12, "slot_num": 4, "prb_start": 2, "prb_count": 1, "num_layers": 8, "alpha": 0.5},
]


# ----------------------------------------------------------------------------
# Descriptor and record
# ----------------------------------------------------------------------------
def test_descriptor_round_trip_and_layout():
    desc = dltop.DownlinkDescriptor(tag=0xA5, slot_num=0xFE, last_in_slot=1, inv_mode=1,
                                    prb_start=270, prb_count=3, num_layers=16,
                                    neumann_factors=4, alpha_mant=0x8123, alpha_exp=-3,
                                    chan_exp=-12, layer_power=tuple(range(1, 17)),
                                    chan_addr=0x1_2345_6780)
    words = desc.words()
    assert words[0] == 0x03FEA511
    assert words[1] == 270 | 3 << 16
    assert words[2] == 16 | 4 << 24
    assert words[3] == 0x8123 | 0xFD << 16 | 0xF4 << 24
    assert words[4] == 1 | 2 << 16 and words[11] == 15 | 16 << 16
    assert words[12] == 0x2345_6780 and words[13] == 1
    assert words[14] == words[15] == 0
    assert dltop.DownlinkDescriptor.from_words(words) == desc
    assert desc.alpha() == pytest.approx(0x8123 * 2.0**-18)


def test_completion_record_layout():
    desc = dltop.DownlinkDescriptor(tag=7, slot_num=9)
    done = {"singular_count": 3, "residual_count": 2, "fallback_count": 5}
    words = dltop.completion(desc, records.INPUT_ERROR, done).words()
    assert words[0] == 0x91 | 7 << 8 | 9 << 16 | records.INPUT_ERROR << 24
    assert words[1] == 3 | 2 << 16
    assert words[2] == 5 << 16
    assert not any(words[3:])


def test_static_checks():
    assert dltop.static_status(dltop.DownlinkDescriptor(num_layers=8), 8) == records.OK
    assert dltop.static_status(dltop.DownlinkDescriptor(desc_type=0x01), 8) == records.REJ_TYPE
    assert dltop.static_status(dltop.DownlinkDescriptor(prb_start=272, prb_count=2), 8) == \
        records.REJ_PRB
    assert dltop.static_status(dltop.DownlinkDescriptor(num_layers=9), 8) == records.REJ_LAYERS
    assert dltop.static_status(dltop.DownlinkDescriptor(inv_mode=1, neumann_factors=0), 8) == \
        records.REJ_FACTORS


# ----------------------------------------------------------------------------
# Streams
# ----------------------------------------------------------------------------
def test_symbol_stream_framing():
    memory, descs, rng = make_jobs(TWO_JOBS)
    _, beats = slot_of(rng, descs, 3)
    assert len(beats) == NUM_SYMBOL * 24
    assert beats[0].user == dltop.DL_SLOT_START | 3 << 1
    assert not any(beat.user for beat in beats[1:])
    assert [index for index, beat in enumerate(beats) if beat.last] == \
        [24 * symbol + 23 for symbol in range(NUM_SYMBOL)]


def test_normal_slots():
    memory, descs, rng = make_jobs(TWO_JOBS)
    lanes, first = slot_of(rng, descs, 3)
    _, second = slot_of(rng, descs, 4)
    result = dltop.run(SETTINGS, memory, descs, first + second)
    assert statuses(result) == {10: records.OK, 11: records.OK, 12: records.OK}
    assert result.dl_errors == 0
    assert len(result.beats) == 2 * SLOT_BEATS
    beats = result.beats[:SLOT_BEATS]
    assert beats[0].user == 3 | dltop.DLIQ_SLOT_START
    assert all(beat.user == 3 for beat in beats[1:])
    assert [index for index, beat in enumerate(beats) if beat.last] == \
        [(symbol + 1) * NUM_SUBCARRIER * GROUPS - 1 for symbol in range(NUM_SYMBOL)]

    # subcarriers outside every job are zero, the allocated ones are F s
    owner = dltop.allocation([desc for desc in descs if desc.slot_num == 3])
    for subcarrier in (0, 11, 12, 59, 60, 71, 72, 3275):
        data = [beats[GROUPS * subcarrier + group].data for group in range(GROUPS)]
        assert (owner[subcarrier] < 0) == (not any(data))
    weights, _, _ = dltop.job_weights(memory, descs[1], SETTINGS)
    symbol, subcarrier = 5, 64
    x_re, x_im = prec.precode(weights[0]["f_re"], weights[0]["f_im"], weights[0]["exponent"],
                              lanes[symbol, subcarrier, :NUM_LAYER, 0],
                              lanes[symbol, subcarrier, :NUM_LAYER, 1], 2)
    position = (symbol * NUM_SUBCARRIER + subcarrier) * GROUPS
    for group in range(GROUPS):
        parts = dltop.unpack_lanes(beats[position + group].data)
        assert list(parts[:, 0]) == list(x_re[16 * group:16 * group + 16])
        assert list(parts[:, 1]) == list(x_im[16 * group:16 * group + 16])


def test_lanes_above_the_layer_count_are_ignored():
    memory, descs, rng = make_jobs(TWO_JOBS[:2])
    lanes, beats = slot_of(rng, descs, 3)
    other = lanes.copy()
    other[:, 0:12, 4:] = 1234
    other[:, 60:72, 2:] = -4321
    changed = dltop.slot_stream(3, other, descs)
    first = dltop.run(SETTINGS, memory, descs, beats, check=False)
    second = dltop.run(SETTINGS, memory, descs, changed, check=False)
    assert [beat.data for beat in first.beats] == [beat.data for beat in second.beats]


def test_early_last_fails_the_slot_from_its_subcarrier():
    memory, descs, rng = make_jobs(TWO_JOBS)
    _, first = slot_of(rng, descs, 3, early_last=(1, 5))
    _, second = slot_of(rng, descs, 4)
    result = dltop.run(SETTINGS, memory, descs, first + second)
    assert statuses(result) == {10: records.INPUT_ERROR, 11: records.INPUT_ERROR,
                                12: records.OK}
    assert result.dl_errors == 1
    assert error_start(result.beats) == (NUM_SUBCARRIER + 5) * GROUPS
    tail = result.beats[(NUM_SUBCARRIER + 5) * GROUPS:SLOT_BEATS]
    assert all(beat.data == 0 and beat.user & dltop.DLIQ_ERROR for beat in tail)
    assert error_start(result.beats[SLOT_BEATS:]) is None


def test_slot_start_inside_a_slot_keeps_the_new_slot():
    memory, descs, rng = make_jobs(TWO_JOBS)
    _, first = slot_of(rng, descs, 3, symbol_count=7)
    _, second = slot_of(rng, descs, 4)
    result = dltop.run(SETTINGS, memory, descs, first + second)
    assert statuses(result) == {10: records.INPUT_ERROR, 11: records.INPUT_ERROR,
                                12: records.OK}
    assert error_start(result.beats) == 7 * NUM_SUBCARRIER * GROUPS
    assert len(result.beats) == 2 * SLOT_BEATS
    assert result.slots_sent == [3, 4]


def test_missing_slot_and_stray_start():
    memory, descs, rng = make_jobs(TWO_JOBS)
    _, second = slot_of(rng, descs, 4)
    stray = [dltop.DlBeat(dltop.DL_SLOT_START | 1 << 1, 0, 5), dltop.DlBeat(0, 1, 6)]
    result = dltop.run(SETTINGS, memory, descs, stray + second)
    assert statuses(result) == {10: records.SLOT_MISSING, 11: records.SLOT_MISSING,
                                12: records.OK}
    assert result.dl_errors == 1
    assert result.slots_sent == [4]


def test_slot_that_never_arrives_is_a_model_error():
    memory, descs, rng = make_jobs(TWO_JOBS)
    _, first = slot_of(rng, descs, 3)
    with pytest.raises(ValueError):
        dltop.run(SETTINGS, memory, descs, first, check=False)


def test_abort_and_flush_outcomes():
    memory, descs, rng = make_jobs(TWO_JOBS)
    _, first = slot_of(rng, descs, 3)
    _, second = slot_of(rng, descs, 4)
    settings = dltop.Settings(NUM_ANT, NUM_LAYER, abort_tag=11)
    result = dltop.run(settings, memory, descs, first + second, check=False)
    assert statuses(result) == {10: records.INPUT_ERROR, 11: records.ABORTED, 12: records.OK}
    settings = dltop.Settings(NUM_ANT, NUM_LAYER, flush_slot=3)
    result = dltop.run(settings, memory, descs, first, check=False)
    assert statuses(result) == {10: records.ABORTED, 11: records.ABORTED, 12: records.ABORTED}


def test_queued_abort_fails_its_whole_slot():
    memory, descs, rng = make_jobs(TWO_JOBS)
    _, first = slot_of(rng, descs, 3)
    _, second = slot_of(rng, descs, 4)
    settings = dltop.Settings(NUM_ANT, NUM_LAYER, abort_queued=(11,))
    result = dltop.run(settings, memory, descs, first + second, check=False)
    assert statuses(result) == {10: records.INPUT_ERROR, 11: records.ABORTED, 12: records.OK}
    assert result.completions[0].tag == 11
    assert result.completions[0].singular_count == 0
    assert all(beat.user & dltop.DLIQ_ERROR and beat.data == 0
               for beat in result.beats[:SLOT_BEATS])
    assert error_start(result.beats[SLOT_BEATS:]) is None
    assert result.dl_errors == 0


def test_abort_after_weights_keeps_done_counts():
    entries = [{"tag": 30, "slot_num": 5, "prb_count": 2, "num_layers": 4, "alpha": 0.0,
                "identical_layers": [[0, 1]]},
               {"tag": 31, "slot_num": 5, "prb_start": 10, "prb_count": 1, "num_layers": 2,
                "alpha": 0.5}]
    memory, descs, rng = make_jobs(entries)
    _, beats = slot_of(rng, descs, 5)
    done = dltop.job_weights(memory, descs[0], SETTINGS)[1]
    assert done["singular_count"] > 0
    queued = dltop.run(dltop.Settings(NUM_ANT, NUM_LAYER, abort_queued=(30,)), memory, descs,
                       beats, check=False)
    written = dltop.run(dltop.Settings(NUM_ANT, NUM_LAYER, abort_queued=(30,),
                                       abort_queued_weights=True), memory, descs, beats,
                        check=False)
    assert statuses(written) == {30: records.ABORTED, 31: records.INPUT_ERROR}
    assert queued.completions[0].singular_count == 0
    assert written.completions[0].singular_count == done["singular_count"]
    assert written.beats == queued.beats


# ----------------------------------------------------------------------------
# Double precision
# ----------------------------------------------------------------------------
def test_weights_against_double_precision_rzf():
    entries = [{"tag": 20, "slot_num": 0, "prb_count": 3, "num_layers": 8, "alpha": 0.5,
                "layer_power": [1.0, 0.25, 2.0]},
               {"tag": 21, "slot_num": 0, "prb_start": 3, "prb_count": 2, "num_layers": 2,
                "inv_mode": 1, "neumann_factors": 4, "alpha": 1.0}]
    memory, descs, rng = make_jobs(entries)
    for desc in descs:
        weights, _, rows = dltop.job_weights(memory, desc, SETTINGS)
        errors = dltop.weight_errors(desc, weights, rows, NUM_ANT, NUM_LAYER)
        assert max(errors) < 2.0**-10


def test_gross_weight_error_is_caught():
    memory, descs, rng = make_jobs(TWO_JOBS[:1])
    weights, _, rows = dltop.job_weights(memory, descs[0], SETTINGS)
    weights[0]["f_re"] = weights[0]["f_re"][::-1].copy()
    errors = dltop.weight_errors(descs[0], weights, rows, NUM_ANT, NUM_LAYER)
    assert errors[0] > gen_dl_case.WEIGHT_ERROR_LIMIT


def test_samples_against_double_precision():
    memory, descs, rng = make_jobs(TWO_JOBS)
    _, first = slot_of(rng, descs, 3)
    _, second = slot_of(rng, descs, 4)
    result = dltop.run(SETTINGS, memory, descs, first + second)
    assert all(error < 2.0**-9 for _, error in result.sample_errors)


# ----------------------------------------------------------------------------
# Case files
# ----------------------------------------------------------------------------
def case_result(name, seed):
    case = gen_top_case.load_case(name)
    config = {"num_ant": NUM_ANT, "num_layer": NUM_LAYER, "dl_ring_base": 0x2_0000,
              "pivot_min": 0x0010, "resid_bound": 0x0100}
    rng = np.random.default_rng([seed, 1])
    return dltop_result(case, rng, config)


def dltop_result(case, rng, config):
    _, _, result = gen_dl_case.build_downlink(case, NUM_ANT, NUM_LAYER, rng, Memory(), config)
    return {record.tag: record for record in result.completions}, config


def test_neumann_case_has_one_fallback():
    outcome, _ = case_result("dl_neumann", 303)
    assert sum(record.fallback_count for record in outcome.values()) == 1
    assert all(record.status == records.OK for record in outcome.values())


def test_identical_users_case_counts_pivots():
    outcome, _ = case_result("dl_identical_users", 305)
    assert all(record.singular_count > 0 for record in outcome.values())


def test_missing_slot_case():
    outcome, config = case_result("dl_missing_slot", 307)
    assert [outcome[tag].status for tag in (170, 171, 172)] == \
        [records.SLOT_MISSING, records.OK, records.OK]
    assert config["expect_dl_err"] == 1
