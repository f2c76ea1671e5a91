# ----------------------------------------------------------------------------
# quantizer.py : mid-rise quantizer and its Bussgang model
# ----------------------------------------------------------------------------
import functools

import numpy as np
from scipy import integrate, optimize, stats


def midrise(value, bits, load):
    """Uniform mid-rise quantizer of one real dimension.

    value is normalized to the input's standard deviation per dimension, and
    load = A_M / sigma is the normalized saturation level. The 2^bits cells
    cover [-load, load], and the outputs are the cell centres.
    """
    step = 2.0 * load / 2**bits
    top = load - step / 2.0
    return np.clip(step * (np.floor(value / step) + 0.5), -top, top)


def _thresholds(bits, load):
    step = 2.0 * load / 2**bits
    return step * np.arange(-(2 ** (bits - 1)) + 1, 2 ** (bits - 1))


@functools.lru_cache(maxsize=256)
def bussgang(bits, load):
    """Gain alpha and distortion variance of a Gaussian input, per dimension.

    alpha = E[w fQ(w)] and sigma_d^2 = E[fQ(w)^2] - alpha^2 for w ~ N(0, 1),
    integrated numerically over the quantizer cells.
    """
    edges = _thresholds(bits, load)
    points = [-np.inf, *edges.tolist(), np.inf]
    density = stats.norm.pdf
    gain = 0.0
    power = 0.0
    for low, high in zip(points[:-1], points[1:]):
        if np.isinf(low):
            level = float(midrise(high - 1e-9, bits, load))
        else:
            level = float(midrise(low + 1e-9, bits, load))
        gain += level * integrate.quad(lambda w: w * density(w), low, high)[0]
        power += level**2 * integrate.quad(density, low, high)[0]
    return gain, power - gain**2


def optimal_load(bits):
    """Saturation level that maximizes alpha^2 / sigma_d^2."""
    def loss(load):
        gain, distortion = bussgang(bits, float(load))
        return distortion / gain**2
    result = optimize.minimize_scalar(loss, bounds=(0.2, 8.0), method="bounded",
                                      options={"xatol": 1e-6})
    return float(result.x)


def quantize(samples, bits, load, sigma=None):
    """Quantize complex samples per antenna, I and Q apart.

    samples has antennas on axis 0. load is one level or one per antenna, and
    sigma is the standard deviation per real dimension of each antenna,
    measured from the samples when not given. A silent antenna keeps a tiny
    sigma, so its output is the smallest level and not a division by zero.
    """
    if sigma is None:
        sigma = np.sqrt(np.mean(np.abs(samples) ** 2, axis=tuple(range(1, samples.ndim))) / 2.0)
    shape = (-1,) + (1,) * (samples.ndim - 1)
    sigma = np.reshape(np.maximum(sigma, np.finfo(float).tiny), shape)
    load = np.reshape(np.broadcast_to(np.asarray(load, dtype=float), (samples.shape[0],)), shape)
    real = midrise(samples.real / sigma, bits, load)
    imag = midrise(samples.imag / sigma, bits, load)
    return sigma * (real + 1j * imag)


def antenna_model(bits, load, sigma, noise_var):
    """Per-antenna Bussgang gain and noise-plus-distortion variance.

    sigma is the input standard deviation per real dimension of each antenna
    and noise_var the complex noise variance before the quantizer. Returns
    alpha (per antenna) and the complex variance of alpha n + d, which is the
    diagonal of D for the channel alpha H.
    """
    load = np.broadcast_to(np.asarray(load, dtype=float), np.shape(sigma))
    gain = np.empty(np.shape(sigma))
    distortion = np.empty(np.shape(sigma))
    for index, value in np.ndenumerate(load):
        gain[index], distortion[index] = bussgang(bits, float(value))
    total = gain**2 * noise_var + 2.0 * distortion * np.asarray(sigma) ** 2
    return gain, total
