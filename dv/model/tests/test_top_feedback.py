# ============================================================================
# test_top_feedback.py : multi-pass jobs of the top-level model
# ============================================================================

import numpy as np
import pytest

import gen_top_case
from zm_ideal import constellation, link
from zm_model import dfe, records, top
from zm_model.memory import parse_stream


def run_case(name, seed=1):
    case = gen_top_case.load_case(name)
    config, memory, beats, jobs = gen_top_case.build_case(case, "small", seed)
    return config, gen_top_case.expected(config, memory, beats, case), jobs


def statuses(result):
    return {record.tag: record.status for record in result.completions}


def record_of(result, tag):
    return next(record for record in result.completions if record.tag == tag)


def blocks_of(result, tag):
    return [block for block in result.blocks if block.tag == tag]


def check_block_set(result, desc, pass_number):
    """One final-pass block per active symbol and layer, in order."""
    blocks = blocks_of(result, desc.tag)
    assert [(block.symbol, block.layer) for block in blocks] == \
        [(s, l) for s in desc.active_symbols() for l in range(desc.num_layers)]
    assert all(block.pass_number == pass_number for block in blocks)
    for block in blocks:
        assert len(block.data) == desc.subcarriers() * desc.layer_modulation(block.layer)


def bit_errors(result, job):
    errors = 0
    for block in blocks_of(result, job.desc.tag):
        codes = np.frombuffer(block.data, dtype=np.int8)
        errors += np.count_nonzero((codes < 0) != job.bits[block.symbol, block.layer])
    return errors


# ----------------------------------------------------------------------------
# Fields
# ----------------------------------------------------------------------------
def test_delta_field():
    assert top.delta_field((0x8000, -12)) == 16
    assert top.delta_field((0x8000, 0)) == 0xFFFF
    assert top.delta_field((0xC000, -1)) == 49152
    assert top.delta_field((0xFFFF, 3)) == 0xFFFF


def test_spill_units_and_addresses():
    desc = records.UplinkDescriptor(prb_start=5, prb_count=2, granule=4, passes=2)
    assert top.spill_units(desc) == [15, 16, 17, 18, 19, 20]
    desc = records.UplinkDescriptor(prb_start=5, prb_count=2, granule=12, passes=2)
    assert top.spill_units(desc) == [15, 18]
    settings = top.Settings(32, 8, 0, 2, 1, spill_base=0x0100_0000)
    assert top.spill_addresses(desc, settings, 2) == [0x0110_0000 + 576 * 15,
                                                      0x0110_0000 + 576 * 18]


# ----------------------------------------------------------------------------
# Passes
# ----------------------------------------------------------------------------
def test_two_pass_record_and_blocks():
    config, result, jobs = run_case("two_pass_ofdm_64qam")
    job = next(iter(jobs.values()))
    check_block_set(result, job.desc, 1)
    record = record_of(result, job.desc.tag)
    assert record.status == records.OK and record.passes_done == 2
    assert all(16 <= delta <= 0xFFFF for delta in record.delta[:8])
    assert all(abs(gamma - 16384) <= 16 for gamma in record.gamma[:8])
    assert config["check_failed_words"] == 1
    assert config["stall_cycles"] == gen_top_case.FEEDBACK_STALL_CYCLES


def test_one_pass_job_is_unchanged_by_the_pass_loop():
    """multi_pass with passes = 1 gives the blocks and figures of first_pass."""
    case = gen_top_case.load_case("ofdm_16qam")
    config, memory, beats, _ = gen_top_case.build_case(case, "small", 3)
    settings = top.Settings(32, 8, config["ul_ring_base"], config["ul_ring_size"],
                            config["ul_desc_count"])
    desc = top.read_descriptor(memory, config["ul_ring_base"])
    slot = parse_stream(beats, 32)[0]
    tables = top.job_tables(memory, desc, settings)
    first, first_stats = top.first_pass(desc, settings, tables[:4], slot)
    looped, looped_stats, used = top.multi_pass(desc, settings, tables[:4], tables[4], slot,
                                                top.DeltaLanes())
    assert [block.data for block in first] == [block.data for block in looped]
    for name in ("kappa", "gamma", "sinr_log2", "singular_count", "fallback_count"):
        assert first_stats[name] == looped_stats[name]
    assert [top.delta_field(delta) for delta in used] == [top.DELTA_FIRST_PASS] * 8


ITERATION_CASE = {
    "description": "Iteration gain",
    "snr_db": -7.0,
    "adc_bits": 2,
    "gain_spread_db": 0.0,
    "descriptors": [{"tag": 1, "slot_num": 1, "last_in_slot": 1, "waveform": "dfts",
                     "prb_start": 0, "prb_count": 12, "num_layers": "all", "granule": 12,
                     "modulation": [2], "passes": 3}],
    "slots": [{"slot_num": 1}],
}


def pass_errors(seed, passes):
    """Bit errors of every pass from the model's codes, and the double-precision IB-DFE."""
    config, memory, beats, jobs = gen_top_case.build_case(ITERATION_CASE, "small", seed)
    job = jobs[0]
    settings = top.Settings(32, 8, config["ul_ring_base"], config["ul_ring_size"],
                            config["ul_desc_count"])
    desc = top.read_descriptor(memory, config["ul_ring_base"])
    slot = parse_stream(beats, 32)[0]
    tables = top.job_tables(memory, desc, settings)
    model = np.zeros(passes)

    def count(pass_number, symbol, layer, codes):
        decided = np.asarray(codes).reshape(-1) < 0
        model[pass_number] += np.count_nonzero(decided != job.bits[symbol, layer])

    top.multi_pass(desc, settings, tables[:4], tables[4], slot, top.DeltaLanes(),
                   codes_seen=count)

    first, count_re = 12 * desc.prb_start, desc.subcarriers()
    samples = slot.samples[:, first:first + count_re]
    exponents = np.repeat(slot.exponents[:, desc.prb_start:desc.prb_start + desc.prb_count],
                          12, axis=1)
    received = (samples[..., 0] + 1j * samples[..., 1]) * 2.0**exponents
    adc_gain, variance = job.receiver
    ideal_job = link.Job(num_ant=32, num_layer=desc.num_layers, prb_count=desc.prb_count,
                         bits_per_symbol=(desc.layer_modulation(0),),
                         dft_spread=bool(desc.waveform), passes=passes, granule=desc.granule)
    scale = gen_top_case.SAMPLE_SCALE
    ideal = np.zeros(passes)
    records_ = link.detect(ideal_job, received / scale, job.channel * adc_gain[None, :, None],
                           variance)
    for record in records_:
        for layer, llr in enumerate(record["llr"]):
            sent = np.stack([job.bits[symbol, layer] for symbol in range(14)])
            ideal[record["pass"]] += np.count_nonzero(constellation.hard_bits(llr) != sent)
    return model, ideal


def test_feedback_passes_track_the_double_precision_receiver():
    """Two-bit inputs at low SNR: every pass within 20% (plus 30 bits) of the IB-DFE."""
    model, ideal = pass_errors(5, 3)
    assert model[1] < model[0] and ideal[1] < ideal[0]
    assert np.all(np.abs(model - ideal) <= 0.2 * ideal + 30)


def test_layer_scales_follow_the_delta_records():
    """The final pass of a three-pass job uses s_p of its pass-1 Delta records."""
    case = gen_top_case.load_case("three_pass")
    config, memory, beats, jobs = gen_top_case.build_case(case, "small", 2)
    settings = top.Settings(32, 8, config["ul_ring_base"], config["ul_ring_size"],
                            config["ul_desc_count"])
    desc = top.read_descriptor(memory, config["ul_ring_base"])
    slot = parse_stream(beats, 32)[0]
    tables = top.job_tables(memory, desc, settings)
    lanes = top.DeltaLanes()
    _, statistics, used = top.multi_pass(desc, settings, tables[:4], tables[4], slot, lanes)
    last = desc.active_symbols()[-1]
    for layer in range(desc.num_layers):
        entry = lanes.lanes[1].entries[(desc.tag, layer)]
        assert entry["pass"] == 1 and entry["symbol"] == last
        delta = top.demap.delta_ufloat(entry["sum"], entry["count"])
        assert used[layer] == delta
        assert 512 <= dfe.layer_scale(delta) <= 0x8000
    assert statistics["singular_count"] <= 0xFFFF


# ----------------------------------------------------------------------------
# Failures and aborts
# ----------------------------------------------------------------------------
def test_spill_write_error_fails_during_the_first_pass():
    config, result, jobs = run_case("spill_write_error")
    assert statuses(result) == {130: records.AXI_ERROR, 131: records.OK}
    failed = blocks_of(result, 130)
    assert failed and all(b.erasure and b.error and b.pass_number == 1 for b in failed)
    assert record_of(result, 130).passes_done == 0
    assert record_of(result, 130).delta == [top.DELTA_FIRST_PASS] * 8
    assert all(record_of(result, 130).kappa)
    assert config["write_error_spill"] == 1 and config["expect_err_detail"] == 0x11E
    check_block_set(result, jobs[1].desc, 1)


def test_spill_write_error_outside_the_first_slot_is_refused():
    case = gen_top_case.load_case("two_pass_back_to_back")
    last = len(gen_top_case.expand(case["descriptors"])) - 1
    case["spill_write_error"] = {"descriptor": last, "granule": 0}
    config, memory, beats, _ = gen_top_case.build_case(case, "small", 1)
    with pytest.raises(ValueError, match="first slot"):
        gen_top_case.expected(config, memory, beats, case)


def test_reload_error_fails_in_the_first_feedback_pass():
    config, result, jobs = run_case("reload_error")
    assert statuses(result) == {132: records.AXI_ERROR, 133: records.OK}
    failed = blocks_of(result, 132)
    assert failed and all(b.erasure and b.error and b.pass_number == 1 for b in failed)
    assert record_of(result, 132).passes_done == 1
    # Delta of the pass-1 record, figures of its pass-1 stats record
    assert all(16 <= delta < top.DELTA_FIRST_PASS for delta in record_of(result, 132).delta)
    assert all(record_of(result, 132).kappa) and all(record_of(result, 132).sinr_log2)
    assert record_of(result, 133).passes_done == 3
    assert config["expect_err_detail"] == 0x12
    check_block_set(result, jobs[1].desc, 2)


def test_framing_error_of_a_four_pass_slot():
    config, result, jobs = run_case("feedback_region_owner")
    assert statuses(result) == {150: records.OK, 151: records.OK, 152: records.INPUT_ERROR}
    failed = blocks_of(result, 152)
    assert failed and all(b.erasure and b.error and b.pass_number == 1 for b in failed)
    record = record_of(result, 152)
    assert record.passes_done == 0 and record.delta == [top.DELTA_FIRST_PASS] * 8
    assert all(record.kappa) and all(abs(gamma - 16384) <= 16 for gamma in record.gamma)


@pytest.mark.parametrize("name", ["abort_feedback_reinversion", "abort_feedback_streaming",
                                  "abort_feedback_pass0"])
def test_abort_of_a_two_pass_job(name):
    config, result, jobs = run_case(name)
    assert statuses(result) == {100: records.ABORTED, 101: records.OK}
    assert "check_failed_words" not in config
    check_block_set(result, jobs[0].desc, 1)
    check_block_set(result, jobs[1].desc, 0)


@pytest.mark.parametrize("name", ["abort_all_feedback", "flush_feedback"])
def test_abort_all_and_flush_in_a_feedback_pass(name):
    config, result, jobs = run_case(name)
    assert result.dropped_slots == 0
    first = min(statuses(result))
    assert statuses(result)[first] == records.ABORTED
    assert statuses(result)[first + 1] == records.ABORTED
    started = blocks_of(result, first + 2)
    assert started and all(b.erasure and not b.error and b.pass_number == 1 for b in started)
    check_block_set(result, jobs[2].desc, 1)
    assert result.pass_alternatives == [(first + 2, 0, 0), (first + 2, 1, 0)]


def test_abort_after_the_next_slot_start_allows_either_first_pass():
    config, result, jobs = run_case("abort_backpressure")
    assert statuses(result) == {30: records.ABORTED, 31: records.ABORTED, 32: records.ABORTED,
                                33: records.ABORTED}
    assert result.pass_alternatives == [(33, 0, 0), (33, 1, 0)]
    assert record_of(result, 33).passes_done == 0
    assert all(b.erasure and b.pass_number == 0 for b in blocks_of(result, 32))
    check_block_set(result, jobs[3].desc, 1)

    case = gen_top_case.load_case("abort_backpressure")
    case["config"]["abort_delay"] = 14 * 2 * gen_top_case.NUM_SUBCARRIER
    with pytest.raises(SystemExit, match="abort_delay"):
        gen_top_case.build_case(case, "small", 1)


def test_abort_of_a_queued_job_during_a_feedback_pass():
    config, result, jobs = run_case("abort_queued_feedback")
    assert result.dropped_slots == 0
    assert statuses(result) == {140: records.OK, 141: records.OK, 142: records.ABORTED,
                                143: records.OK}
    aborted = blocks_of(result, 142)
    assert aborted and all(b.erasure and not b.error and b.pass_number == 0 for b in aborted)
    assert record_of(result, 142).passes_done == 0
    assert "check_failed_words" not in config and config["abort_tag"] == 142
    for index in (0, 1, 3):
        check_block_set(result, jobs[index].desc, 1)


def test_abort_during_a_re_inversion_may_report_the_pass_before():
    case = gen_top_case.load_case("sched_abort_tag_reuse")
    case["descriptors"] = [entry for entry in case["descriptors"] if entry["batch"] == 0]
    case["slots"] = case["slots"][:2]
    case["steps"] = case["steps"][:case["steps"].index("record 60 1") + 1]
    case["abort_slot_nums"] = [120]
    config, memory, beats, _ = gen_top_case.build_case(case, "small", 408)
    result = gen_top_case.expected(config, memory, beats, case)
    alternatives = [(final, record) for final, record in result.alternatives
                    if record.tag == 60]

    # figures of pass 0, Delta of pass 1, erasures in pass 2
    first = next(record for final, record in alternatives
                 if final == 1 and record.passes_done == 0)
    second = next(record for final, record in alternatives
                  if final == 2 and record.passes_done == 1 and record.kappa != first.kappa)
    assert second.delta != first.delta
    assert any(final == 2 and record.passes_done == 1 and record.kappa == first.kappa and
               record.gamma == first.gamma and record.delta == second.delta
               for final, record in alternatives)

    # every record names one final pass once
    keys = [(final, tuple(record.words())) for final, record in alternatives]
    assert len(keys) == len(set(keys))


# ----------------------------------------------------------------------------
# Reset in overlapping passes
# ----------------------------------------------------------------------------
def test_reset_overlap_cases():
    config, result, jobs = run_case("reset_overlap")
    assert statuses(result) == {26: records.OK, 27: records.OK}
    first, second = (job.desc for job in jobs.values())
    assert (first.slot_num, second.slot_num) == (34, 35)
    # a reset after 56 blocks falls inside this final pass
    assert len(blocks_of(result, 26)) == 112
    check_block_set(result, first, 1)
    check_block_set(result, second, 1)

    config, result, jobs = run_case("reset_overlap_after")
    assert statuses(result) == {26: records.OK, 27: records.OK}
    assert {job.desc.slot_num for job in jobs.values()} == {35}
    check_block_set(result, jobs[0].desc, 1)
    check_block_set(result, jobs[1].desc, 0)
