# ----------------------------------------------------------------------------
# test_ideal_ibdfe.py : IB-DFE forms, normalization and SINR
# ----------------------------------------------------------------------------
import numpy as np
import pytest

from zm_ideal import constellation, ibdfe


def random_case(rng, subcarriers=6, antennas=12, layers=4, symbols=3):
    shape = (subcarriers, antennas, layers)
    channel = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)
    noise = rng.uniform(0.05, 2.0, antennas)
    delta = rng.uniform(0.01, 1.0, layers)
    received = rng.standard_normal((symbols, subcarriers, antennas)) \
        + 1j * rng.standard_normal((symbols, subcarriers, antennas))
    soft = 0.5 * (rng.standard_normal((symbols, subcarriers, layers))
                  + 1j * rng.standard_normal((symbols, subcarriers, layers)))
    return channel, noise, delta, received, soft


@pytest.mark.parametrize("seed", range(20))
def test_antenna_and_layer_size_forms_agree(seed):
    rng = np.random.default_rng(seed)
    channel, noise, delta, _, _ = random_case(rng)
    direct = ibdfe.feedforward_antenna_size(channel, noise, delta)
    reduced = ibdfe.feedforward_layer_size(channel, noise, delta)
    assert np.max(np.abs(direct - reduced)) <= 1e-9 * np.max(np.abs(direct))


@pytest.mark.parametrize("seed", range(20))
@pytest.mark.parametrize("per_re", [False, True])
def test_engine_form_matches_paper_form(seed, per_re):
    rng = np.random.default_rng(100 + seed)
    channel, noise, delta, received, soft = random_case(rng)

    forward = ibdfe.feedforward_antenna_size(channel, noise, delta)
    scale = ibdfe.kappa(forward, channel, per_re)
    paper = ibdfe.equalize_paper(forward, scale, channel, received, soft)

    gram = ibdfe.gram(channel, noise)
    x_inverse = ibdfe.inverse(gram, delta)
    norm = ibdfe.normalization(x_inverse, per_re)
    matched = ibdfe.matched_filter(channel, noise, received)
    engine = ibdfe.equalize_engine(gram, x_inverse, delta, matched, soft, norm)

    assert np.max(np.abs(engine - paper)) <= 1e-9 * np.max(np.abs(paper))


@pytest.mark.parametrize("per_re", [False, True])
def test_gamma_is_one(per_re):
    rng = np.random.default_rng(7)
    channel, noise, delta, _, _ = random_case(rng, subcarriers=24)
    forward = ibdfe.feedforward_layer_size(channel, noise, delta)
    scale = ibdfe.kappa(forward, channel, per_re)
    assert np.max(np.abs(ibdfe.gamma(forward, channel, scale) - 1.0)) < 1e-12


def test_diagonal_identity():
    rng = np.random.default_rng(8)
    channel, noise, delta, _, _ = random_case(rng)
    gram = ibdfe.gram(channel, noise)
    x_inverse = ibdfe.inverse(gram, delta)
    s = np.sqrt(delta)
    product = s[:, None] * x_inverse * s[None, :] @ gram
    assert np.allclose(ibdfe.diagonal(product), 1.0 - ibdfe.diagonal(x_inverse), atol=1e-12)
    assert np.all(ibdfe.diagonal(x_inverse) > 0)
    assert np.all(ibdfe.diagonal(x_inverse) < 1)


def monte_carlo_first_pass(rng, channel, noise, draws):
    """Equalizer output and sent symbols of QPSK over a fixed channel."""
    subcarriers, antennas, layers = channel.shape
    bits = rng.integers(0, 2, (draws, layers, subcarriers * 2))
    sent = np.swapaxes(constellation.modulate(bits, 2), 1, 2)
    shape = (draws, subcarriers, antennas)
    noise_sample = np.sqrt(noise / 2) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    return sent, np.einsum("krp,tkp->tkr", channel, sent) + noise_sample


def test_ofdm_sinr_per_re_monte_carlo():
    rng = np.random.default_rng(9)
    channel, noise, _, _, _ = random_case(rng, subcarriers=4, antennas=8, layers=4)
    sent, received = monte_carlo_first_pass(rng, channel, noise, 40000)
    gram = ibdfe.gram(channel, noise)
    x_inverse = ibdfe.inverse(gram, np.ones(4))
    norm = ibdfe.normalization(x_inverse, per_re=True)
    matched = ibdfe.matched_filter(channel, noise, received)
    out = ibdfe.equalize_engine(gram, x_inverse, np.ones(4), matched, np.zeros_like(sent), norm)
    measured = np.mean(np.abs(out - sent) ** 2, axis=0)
    predicted = ibdfe.error_variance_re(x_inverse, np.ones(4))
    assert np.max(np.abs(measured / predicted - 1.0)) < 0.05


def test_dft_spread_error_variance_monte_carlo():
    rng = np.random.default_rng(10)
    channel, noise, _, _, _ = random_case(rng, subcarriers=24, antennas=6, layers=4)
    draws = 4000
    subcarriers, _, layers = channel.shape
    bits = rng.integers(0, 2, (draws, layers, subcarriers * 2))
    time_symbols = np.swapaxes(constellation.modulate(bits, 2), 1, 2)
    sent = np.fft.fft(time_symbols, axis=1, norm="ortho")
    shape = (draws, subcarriers, channel.shape[1])
    received = np.einsum("krp,tkp->tkr", channel, sent) \
        + np.sqrt(noise / 2) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))

    gram = ibdfe.gram(channel, noise)
    delta = np.ones(layers)
    x_inverse = ibdfe.inverse(gram, delta)
    norm = ibdfe.normalization(x_inverse, per_re=False)
    matched = ibdfe.matched_filter(channel, noise, received)
    out = ibdfe.equalize_engine(gram, x_inverse, delta, matched, np.zeros_like(sent), norm)
    decided = np.fft.ifft(out, axis=1, norm="ortho")

    measured = np.mean(np.abs(decided - time_symbols) ** 2, axis=(0, 1))
    exact = ibdfe.error_variance_block_exact(x_inverse, delta)
    block_mean = ibdfe.error_variance_block(x_inverse, delta)
    assert np.max(np.abs(measured / exact - 1.0)) < 0.05
    assert np.all(block_mean >= exact * (1.0 - 1e-12))
