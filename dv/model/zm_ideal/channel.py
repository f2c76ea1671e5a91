# ----------------------------------------------------------------------------
# channel.py : multipath Rayleigh channels per subcarrier
# ----------------------------------------------------------------------------
import numpy as np

NUM_SUBCARRIER = 3276
FFT_SIZE = 4096
NUM_TAPS = 64


def subcarrier_bins(num_subcarrier=NUM_SUBCARRIER, fft_size=FFT_SIZE):
    """FFT bin of every occupied subcarrier, centred on DC as in NR."""
    offset = np.arange(num_subcarrier) - num_subcarrier // 2
    return np.mod(offset, fft_size)


def draw_taps(rng, num_ant, num_layer, num_taps=NUM_TAPS):
    """Uncorrelated equal-power taps, shape (num_ant, num_layer, num_taps)."""
    shape = (num_ant, num_layer, num_taps)
    scale = np.sqrt(0.5 / num_taps)
    return scale * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def frequency_response(taps, num_subcarrier=NUM_SUBCARRIER, fft_size=FFT_SIZE):
    """Channel of every subcarrier, shape (num_subcarrier, num_ant, num_layer).

    Taps sit on consecutive samples of the FFT grid, so a link has unit mean
    gain E|H|^2 = 1 on every subcarrier.
    """
    spectrum = np.fft.fft(taps, n=fft_size, axis=-1)
    bins = subcarrier_bins(num_subcarrier, fft_size)
    return np.transpose(spectrum[:, :, bins], (2, 0, 1))


def rayleigh(rng, num_ant, num_layer, num_subcarrier=NUM_SUBCARRIER, num_taps=NUM_TAPS):
    taps = draw_taps(rng, num_ant, num_layer, num_taps)
    return frequency_response(taps, num_subcarrier)


def hold_per_granule(channel, granule):
    """Hold the channel of each granule's first subcarrier over the granule.

    The engine is given one channel estimate per granule, so a comparison
    against it must use the same piecewise-constant channel for the data.
    """
    num_subcarrier = channel.shape[0]
    first = (np.arange(num_subcarrier) // granule) * granule
    return channel[first]
