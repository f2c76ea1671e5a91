# ============================================================================
# test_dlw.py : downlink weight model against double precision
# ============================================================================

import numpy as np
import pytest

from zm_ideal import precoder
from zm_model import dlw, inv, prec

ACCURACY = 2.0**-10
BUILDS = [(64, 16), (32, 8)]


# ----------------------------------------------------------------------------
# Channels and jobs
# ----------------------------------------------------------------------------
def rayleigh(rng, layers, antennas):
    shape = (layers, antennas)
    return np.sqrt(0.5) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def table_exponent(channels):
    peak = max(max(np.abs(h.real).max(), np.abs(h.imag).max()) for h in channels)
    return int(np.ceil(np.log2(max(peak, 2.0**-100) / 32767.0)))


def table_rows(channel, chan_exp, garbage=None):
    """512-bit rows of one PRB, with lanes above the layers from garbage when given."""
    layers, antennas = channel.shape
    scaled = channel.T / 2.0**chan_exp
    h_re = np.zeros((antennas, dlw.LANES), dtype=np.int64)
    h_im = np.zeros((antennas, dlw.LANES), dtype=np.int64)
    h_re[:, :layers] = np.clip(np.round(scaled.real), -32768, 32767)
    h_im[:, :layers] = np.clip(np.round(scaled.imag), -32768, 32767)
    if garbage is not None:
        h_re[:, layers:] = garbage.integers(-32768, 32768, (antennas, dlw.LANES - layers))
        h_im[:, layers:] = garbage.integers(-32768, 32768, (antennas, dlw.LANES - layers))
    return [dlw.pack_row(h_re[a], h_im[a]) for a in range(antennas)]


def table_channel(rows, layers, chan_exp):
    """The layers x antennas channel that the table rows hold."""
    lanes = [dlw.unpack_row(word) for word in rows]
    h = np.array([re[:layers] + 1j * im[:layers] for re, im in lanes])
    return h.T * 2.0**chan_exp


def run_job(channels, num_layer, alpha=(0, 0), powers=None, chan_exp=None, garbage=None,
            **fields):
    layers = channels[0].shape[0]
    if chan_exp is None:
        chan_exp = table_exponent(channels)
    if powers is None:
        powers = [1 << 14] * layers
    job = dlw.Job(prb_count=len(channels), num_layers=layers, alpha=alpha, chan_exp=chan_exp,
                  layer_power=list(powers) + [0] * (dlw.LANES - len(powers)), **fields)
    rows = [word for channel in channels for word in table_rows(channel, chan_exp, garbage)]
    beats, done, weights = dlw.job_beats(job, rows, channels[0].shape[1], num_layer)
    return job, rows, beats, done, weights


def delivered_inverse(result, layers):
    return np.array([[inv.delivered_value(result, p, q) for q in range(layers)]
                     for p in range(layers)])


def reference_weights(channel, result, powers):
    """F in double precision from the same H and the delivered X (section 4.9)."""
    layers = channel.shape[0]
    weights = channel.conj().T @ delivered_inverse(result, layers)
    return precoder.normalize(weights, np.asarray(powers[:layers], dtype=float) / 2.0**14)


def relative_error(model, reference):
    return np.linalg.norm(model - reference) / np.linalg.norm(reference)


def check_prb(job, rows, weights, n, num_ant, powers):
    layers = dlw.active_layers(job.num_layers, len(weights[n]["f_re"][0]))
    channel = table_channel(rows[n * num_ant:(n + 1) * num_ant], layers, job.chan_exp)
    model = dlw.weight_value(weights[n])
    reference = reference_weights(channel, weights[n]["result"], powers)
    assert not np.any(model[:, layers:])
    return relative_error(model[:, :layers], reference), model[:, :layers], reference


# ----------------------------------------------------------------------------
# Accuracy of section 4.9
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("num_ant,num_layer", BUILDS)
@pytest.mark.parametrize("layers_part", [1.0, 0.5, 0.125])
def test_weights_against_double_precision(num_ant, num_layer, layers_part):
    rng = np.random.default_rng(num_ant + int(16 * layers_part))
    layers = max(1, int(num_layer * layers_part))
    channels = [rayleigh(rng, layers, num_ant) for _ in range(6)]
    for alpha in [(0, 0), (0x8000 + int(rng.integers(0, 0x8000)), -6)]:
        powers = [int(value) for value in rng.integers(1 << 10, 1 << 16, layers)]
        job, rows, _, _, weights = run_job(channels, num_layer, alpha, powers,
                                           garbage=np.random.default_rng(7))
        for n in range(len(channels)):
            error, model, _ = check_prb(job, rows, weights, n, num_ant, powers)
            assert error <= ACCURACY
            assert np.linalg.norm(model) == pytest.approx(1.0, abs=ACCURACY)


@pytest.mark.parametrize("num_ant,num_layer", BUILDS)
def test_exponent_uses_the_int16_range(num_ant, num_layer):
    rng = np.random.default_rng(3)
    channels = [rayleigh(rng, num_layer, num_ant) * 10.0 ** rng.uniform(-1.5, 1.5)
                for _ in range(6)]
    _, _, _, _, weights = run_job(channels, num_layer)
    for prb in weights:
        peak = max(np.abs(prb["f_re"]).max(), np.abs(prb["f_im"]).max())
        assert 0 < prb["exponent"] < 15
        assert 16384 <= peak <= 32767


def test_weak_user_keeps_its_precision():
    rng = np.random.default_rng(4)
    gains = 10.0 ** (-rng.uniform(0.0, 40.0, 16) / 20.0)
    channels = [rayleigh(rng, 16, 64) * gains[:, None] for _ in range(4)]
    job, rows, _, _, weights = run_job(channels, 16)
    for n in range(len(channels)):
        error, model, reference = check_prb(job, rows, weights, n, 64, [1 << 14] * 16)
        assert error <= ACCURACY
        column = np.linalg.norm(model - reference, axis=0) / np.linalg.norm(reference, axis=0)
        assert np.max(column) <= 4 * ACCURACY


def test_chain_against_ideal_precoder():
    rng = np.random.default_rng(5)
    for num_ant, num_layer in BUILDS:
        channels = [rayleigh(rng, num_layer, num_ant) for _ in range(4)]
        job, rows, _, _, weights = run_job(channels, num_layer)
        for n in range(len(channels)):
            channel = table_channel(rows[n * num_ant:(n + 1) * num_ant], num_layer, job.chan_exp)
            ideal = precoder.normalize(precoder.regularized_zf(channel, 0.0),
                                       np.full(num_layer, 1.0))
            assert relative_error(dlw.weight_value(weights[n]), ideal) <= 2.0**-9


# ----------------------------------------------------------------------------
# Special cases of section 7
# ----------------------------------------------------------------------------
def test_identical_users_are_counted_and_others_keep_their_share():
    rng = np.random.default_rng(6)
    channel = rayleigh(rng, 16, 64)
    channel[5] = channel[4]
    job, rows, _, done, weights = run_job([channel, rayleigh(rng, 16, 64)], 16)
    assert done["singular_count"] >= 1 and done["residual_count"] >= 1
    error, model, reference = check_prb(job, rows, weights, 0, 64, [1 << 14] * 16)
    assert error <= ACCURACY
    others = [l for l in range(16) if l not in (4, 5)]
    assert relative_error(model[:, others], reference[:, others]) <= ACCURACY


def test_zero_power_layer():
    rng = np.random.default_rng(7)
    powers = [1 << 14] * 8
    powers[3] = 0
    job, rows, _, _, weights = run_job([rayleigh(rng, 8, 32)], 8, powers=powers)
    error, model, _ = check_prb(job, rows, weights, 0, 32, powers)
    assert not np.any(model[:, 3])
    assert error <= ACCURACY
    assert np.linalg.norm(model) == pytest.approx(1.0, abs=ACCURACY)


def test_all_zero_channel():
    _, _, beats, done, weights = run_job([np.zeros((16, 64), dtype=complex)], 16, chan_exp=0,
                                         alpha=(0x8000, 0))
    assert weights[0]["exponent"] == 0 and weights[0]["norm"] == (0, 0)
    assert all(beat["row"] == 0 for beat in beats[1:])
    assert done["singular_count"] == 0


@pytest.mark.parametrize("factors", [1, 2, 3, 4])
def test_neumann_results(factors):
    rng = np.random.default_rng(8 + factors)
    channels = [rayleigh(rng, 4, 64) for _ in range(3)]
    job, rows, _, done, weights = run_job(channels, 16, alpha=(0x8000, -4), inv_mode=1,
                                          neumann_factors=factors)
    assert done["fallback_count"] == sum(prb["result"]["fallback"] for prb in weights)
    for n in range(len(channels)):
        error, _, _ = check_prb(job, rows, weights, n, 64, [1 << 14] * 4)
        assert error <= ACCURACY


# ----------------------------------------------------------------------------
# Beats, records and files
# ----------------------------------------------------------------------------
def test_job_record_layout():
    job = dlw.Job(tag=0xA5, slot_num=0x3C, last_in_slot=1, aborted=0, inv_mode=1,
                  neumann_factors=3, prb_start=270, prb_count=3, num_layers=16,
                  alpha=(0x8123, -7), chan_exp=-13, layer_power=list(range(1, 17)),
                  chan_addr=0x1234_5678_9ABC_DEC0)
    word = job.word()
    assert dlw.width_of(dlw.JOB_FIELDS) == 397
    assert word >> 389 == 0xA5
    assert word & (2**64 - 1) == 0x1234_5678_9ABC_DEC0
    assert word >> 64 & 0xFFFF == 1 and word >> (64 + 240) & 0xFFFF == 16
    assert word >> 320 & 0xFF == 0xF3
    assert word >> 328 & 0xFFFFFF == 0xF9_8123
    assert dlw.Job.from_word(word) == job


def test_beat_order_and_last():
    rng = np.random.default_rng(9)
    job, _, beats, _, _ = run_job([rayleigh(rng, 8, 32) for _ in range(3)], 8, prb_start=100,
                                  tag=7, slot_num=9, last_in_slot=0)
    assert beats[0]["kind"] == dlw.WEIGHT_JOB and beats[0]["num_layers"] == 8
    order = [(beat["prb"], beat["antenna"]) for beat in beats[1:]]
    assert order == [(100 + n, a) for n in range(3) for a in range(32)]
    assert not any(beat["last"] for beat in beats)
    _, _, beats, _, _ = run_job([rayleigh(rng, 8, 32)], 8, last_in_slot=1)
    assert [beat["last"] for beat in beats] == [0] * 32 + [1]
    for count, limited in ((0, 1), (17, 16), (31, 16)):
        assert dlw.record_beat(dlw.Job(num_layers=count), 16)["num_layers"] == limited


def test_dumped_results_give_the_same_weights():
    rng = np.random.default_rng(10)
    channels = [rayleigh(rng, 8, 32) for _ in range(2)]
    job, rows, beats, done, weights = run_job(channels, 8, tag=0x21)
    words = [word for n, prb in enumerate(weights)
             for word in dlw.result_words(prb["result"], job, n, 8)]
    results = [dlw.result_from_beats(words[8 * n:8 * n + 8], 8) for n in range(2)]
    assert [result["granule"] for result in results] == [0, 1]
    again, done_again, _ = dlw.job_beats(job, rows, 32, 8, results=results)
    assert all(dlw.beats_match(a, b) for a, b in zip(beats, again))
    assert done_again == done


def test_vector_files(tmp_path):
    rng = np.random.default_rng(11)
    jobs, rows = [], []
    for index, count in enumerate((2, 1)):
        channels = [rayleigh(rng, 8, 32) for _ in range(count)]
        job, job_rows, _, _, _ = run_job(channels, 8, tag=index, prb_start=10 * index,
                                         last_in_slot=index)
        jobs.append(job)
        rows.append(job_rows)
    files = dlw.write_vectors(tmp_path, jobs, rows, 32, 8)
    lines = {name: (tmp_path / name).read_text().splitlines() for name in files}
    assert len(lines["jobs.hex"]) == 2 and len(lines["rows.hex"]) == 3 * 32
    assert len(lines["expect_weights.hex"]) == 2 + 3 * 32
    assert len(lines["expect_done.hex"]) == 2 and len(lines["expect_inv.hex"]) == 3 * 8
    assert dlw.Job.from_word(int(lines["jobs.hex"][1], 16)) == jobs[1]
    last = [line.split()[0] for line in lines["expect_weights.hex"]]
    assert last.count("1") == 1 and last[-1] == "1"
    assert {len(line.split()[1]) for line in lines["expect_weights.hex"]} == {143}


# ----------------------------------------------------------------------------
# Precoding apply
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("exponent", [0, 3, 9, 15])
def test_precode_within_one_lsb_below(exponent):
    rng = np.random.default_rng(exponent)
    f_re, f_im = rng.integers(-32768, 32768, (2, 64, 16))
    s_re, s_im = rng.integers(-32768, 32768, (2, 200, 16))
    x_re, x_im = prec.precode(f_re, f_im, exponent, s_re, s_im, 11)
    symbols = (s_re + 1j * s_im) * (np.arange(16) < 11)
    exact = symbols @ ((f_re + 1j * f_im) * 2.0 ** -(15 + exponent)).T
    for model, value in ((x_re, exact.real), (x_im, exact.imag)):
        rounded = np.clip(np.floor(value + 0.5), -32768, 32767)
        assert np.all((model - rounded >= -1) & (model - rounded <= 0))
