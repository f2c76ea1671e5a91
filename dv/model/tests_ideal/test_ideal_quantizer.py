# ----------------------------------------------------------------------------
# test_ideal_quantizer.py : Bussgang gain and distortion of the ADC
# ----------------------------------------------------------------------------
import numpy as np
import pytest

from zm_ideal import link, quantizer


def test_levels_of_two_bits():
    levels = np.unique(quantizer.midrise(np.linspace(-5, 5, 1001), 2, 2.0))
    assert np.allclose(levels, [-1.5, -0.5, 0.5, 1.5])


@pytest.mark.parametrize("bits,load", [(1, 1.0), (2, 2.0), (2, 1.2), (3, 2.5), (4, 3.0)])
def test_gain_and_distortion_match_monte_carlo(bits, load):
    rng = np.random.default_rng(bits * 10)
    sample = rng.standard_normal(2_000_000)
    output = quantizer.midrise(sample, bits, load)
    gain_mc = np.mean(sample * output)
    distortion_mc = np.mean((output - gain_mc * sample) ** 2)
    gain, distortion = quantizer.bussgang(bits, load)
    assert abs(gain - gain_mc) < 3e-3
    assert abs(distortion / distortion_mc - 1.0) < 1e-2
    assert abs(np.mean((output - gain * sample) * sample)) < 3e-3


def test_one_bit_gain_is_closed_form():
    gain, distortion = quantizer.bussgang(1, 1.0)
    assert gain == pytest.approx(0.5 * np.sqrt(2 / np.pi), rel=1e-9)
    assert distortion == pytest.approx(0.25 - gain**2, rel=1e-9)


def test_optimal_two_bit_step():
    # The best uniform four-level quantizer of a unit Gaussian has a step of 0.9957
    assert quantizer.optimal_load(2) / 2 == pytest.approx(0.9957, abs=2e-3)


def test_frequency_domain_bussgang_per_antenna():
    # The flat per-antenna D holds for a full-band allocation only. A job on a
    # few PRBs sees more in-band distortion than the model gives.
    rng = np.random.default_rng(3)
    job = link.Job(num_ant=8, num_layer=4, prb_count=273, num_symbol=2, passes=1)
    channel = link.draw_channel(rng, job)
    _, samples = link.transmit(rng, job)
    snr_db = 10.0
    received, channel_rx, total = link.receive(rng, job, channel, samples, snr_db, adc_bits=2)

    gain = channel_rx[0, :, 0] / channel[0, :, 0]
    clean = np.einsum("krp,tkp->tkr", channel_rx, samples)
    residual = received - clean
    measured = np.mean(np.abs(residual) ** 2, axis=(0, 1))
    assert np.all(np.abs(gain.imag) < 1e-12)
    assert np.max(np.abs(measured / total - 1.0)) < 0.05
    projection = np.mean(residual * np.conj(clean), axis=(0, 1)) / np.mean(np.abs(clean) ** 2, axis=(0, 1))
    assert np.max(np.abs(projection)) < 0.03


def test_narrowband_distortion_exceeds_flat_model():
    # Records a limit of the flat D: a job alone on 100 PRBs sees its distortion
    # concentrated in its own band.
    rng = np.random.default_rng(5)
    job = link.Job(num_ant=8, num_layer=4, prb_count=100, num_symbol=2, passes=1)
    channel = link.draw_channel(rng, job)
    _, samples = link.transmit(rng, job)
    received, channel_rx, total = link.receive(rng, job, channel, samples, 30.0, adc_bits=2)
    residual = received - np.einsum("krp,tkp->tkr", channel_rx, samples)
    excess = np.mean(np.abs(residual) ** 2, axis=(0, 1)) / total - 1.0
    print(f"in-band excess over the flat model: {excess.min():.2f} to {excess.max():.2f}")
    assert np.min(excess) > 0.1


def test_per_antenna_levels_and_silent_antenna():
    rng = np.random.default_rng(6)
    samples = rng.standard_normal((3, 400_000)) + 1j * rng.standard_normal((3, 400_000))
    samples[2] = 0.0
    loads = np.array([2.0, 0.3, 2.0])
    output = quantizer.quantize(samples, 2, loads, sigma=np.array([1.0, 1.0, 0.0]))
    assert np.all(np.isfinite(output))
    for antenna in (0, 1):
        gain = np.mean(output[antenna].real * samples[antenna].real)
        assert gain == pytest.approx(quantizer.bussgang(2, loads[antenna])[0], abs=5e-3)
    gain, total = quantizer.antenna_model(2, loads[:2], np.ones(2), 0.01)
    referred = total / gain**2
    assert gain[1] < gain[0] and referred[1] > referred[0]
