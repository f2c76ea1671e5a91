# ============================================================================
# test_dft.py : DFT model against numpy.fft
# ============================================================================

import numpy as np
import pytest

from zm_model import dft

SIZES = dft.dft_sizes()


def reference(re, im, inverse):
    data = re + 1j * im
    size = data.size
    exact = np.fft.ifft(data) * np.sqrt(size) if inverse else np.fft.fft(data) / np.sqrt(size)
    return np.clip(exact.real, -32768, 32767), np.clip(exact.imag, -32768, 32767)


def within_bound(re, im, inverse):
    size = re.size
    out_re, out_im = dft.dft(re, im, inverse)
    ref_re, ref_im = reference(re, im, inverse)
    error = np.abs(np.concatenate([out_re - ref_re, out_im - ref_im]))
    stages = sum(radix > 1 for radix in dft.slot_radices(size))
    sigma = np.sqrt(np.mean(np.concatenate([re, im]).astype(float) ** 2))
    peak_bound = 2 + (stages + 2) * sigma / 512
    rms_bound = 0.5 + (stages + 2) * sigma / 2048
    assert error.max() <= peak_bound, (size, inverse, error.max(), peak_bound)
    assert np.sqrt(np.mean(error**2)) <= rms_bound, (size, inverse)


def test_size_list():
    assert len(SIZES) == 53
    assert SIZES[0] == 12 and SIZES[-1] == 3240
    assert 1500 in SIZES


def test_slot_radices():
    assert dft.slot_radices(3240) == [2, 3, 3, 3, 3, 5]
    assert dft.slot_radices(12) == [1, 1, 1, 1, 1, 3]
    for size in SIZES:
        assert np.prod(dft.slot_radices(size)) == size // 4


def test_twiddle_zero_is_one():
    for size in SIZES:
        for inverse in (False, True):
            re, im = dft.twiddle(size, np.array([0]), inverse)
            assert (int(re[0]), int(im[0])) == (16384, 0)


@pytest.mark.parametrize("inverse", [False, True])
@pytest.mark.parametrize("size", SIZES)
def test_random_blocks(size, inverse):
    rng = np.random.default_rng(size * 2 + inverse)
    for sigma in (2, 300, 4000, 20000):
        data = np.clip(np.round(rng.normal(0, sigma, (2, size))), -32768, 32767).astype(np.int64)
        within_bound(data[0], data[1], inverse)


@pytest.mark.parametrize("size", [12, 1500, 3240])
def test_corner_blocks(size):
    impulse = np.zeros(size, dtype=np.int64)
    impulse[0] = 32767
    constant = np.full(size, -32768, dtype=np.int64)
    tone = np.round(8000 * np.cos(2 * np.pi * 5 * np.arange(size) / size)).astype(np.int64)
    zero = np.zeros(size, dtype=np.int64)
    for re, im in ((impulse, zero), (constant, constant), (tone, zero), (zero, zero)):
        for inverse in (False, True):
            within_bound(re, im, inverse)


def test_round_trip():
    rng = np.random.default_rng(7)
    data = np.round(rng.normal(0, 3000, (2, 1500))).astype(np.int64)
    re, im = dft.dft(data[0], data[1], False)
    back_re, back_im = dft.dft(re, im, True)
    assert np.abs(back_re - data[0]).max() < 40
    assert np.abs(back_im - data[1]).max() < 40
