# ----------------------------------------------------------------------------
# constellation.py : NR Gray mapping, max-log LLRs, soft symbols
# ----------------------------------------------------------------------------
import numpy as np

BITS_PER_SYMBOL = (2, 4, 6, 8)


def _axis_levels(bits_per_axis):
    """PAM level of every axis bit pattern, TS 38.211 section 5.1 without scaling.

    Row i of the pattern table holds axis bits c_0 .. c_{m-1}, and the level is
    s_0 (2^(m-1) - s_1 (2^(m-2) - ... - s_{m-1})) with s_j = 1 - 2 c_j.
    """
    count = 2**bits_per_axis
    patterns = (np.arange(count)[:, None] >> np.arange(bits_per_axis - 1, -1, -1)) & 1
    signs = 1 - 2 * patterns
    level = signs[:, bits_per_axis - 1].astype(float)
    for j in range(bits_per_axis - 2, -1, -1):
        level = signs[:, j] * (2 ** (bits_per_axis - 1 - j) - level)
    return patterns, level


def scale(bits_per_symbol):
    """Normalization c, so that the constellation has unit mean power."""
    bits_per_axis = bits_per_symbol // 2
    return np.sqrt(2.0 * (4**bits_per_axis - 1) / 3.0)


def modulate(bits, bits_per_symbol):
    """Map bits (..., n * Qm) to unit-power symbols (..., n)."""
    bits = np.asarray(bits).reshape(*np.shape(bits)[:-1], -1, bits_per_symbol)
    bits_per_axis = bits_per_symbol // 2
    patterns, level = _axis_levels(bits_per_axis)
    weights = 2 ** np.arange(bits_per_axis - 1, -1, -1)
    real = level[(bits[..., 0::2] * weights).sum(-1)]
    imag = level[(bits[..., 1::2] * weights).sum(-1)]
    return (real + 1j * imag) / scale(bits_per_symbol)


def points(bits_per_symbol):
    """All constellation points and their bits, in natural bit order."""
    count = 2**bits_per_symbol
    bits = (np.arange(count)[:, None] >> np.arange(bits_per_symbol - 1, -1, -1)) & 1
    return modulate(bits, bits_per_symbol)[:, 0], bits


def maxlog_llr(symbols, noise_var, bits_per_symbol):
    """Max-log LLRs, positive when bit 0 is more likely, shape (..., n * Qm).

    noise_var is the complex error variance nu of each symbol (the weight is
    1/nu). The search runs over every constellation point, which keeps it
    independent of the per-axis slicing used in hardware.
    """
    constellation, bits = points(bits_per_symbol)
    distance = np.abs(symbols[..., None] - constellation) ** 2
    llr = np.empty(np.shape(symbols) + (bits_per_symbol,))
    for b in range(bits_per_symbol):
        one = np.min(np.where(bits[:, b] == 1, distance, np.inf), axis=-1)
        zero = np.min(np.where(bits[:, b] == 0, distance, np.inf), axis=-1)
        llr[..., b] = (one - zero) / np.asarray(noise_var)
    return llr.reshape(*np.shape(symbols)[:-1], -1)


def hard_bits(llr):
    return (np.asarray(llr) < 0).astype(np.int8)


def soft_from_llr(llr, bits_per_symbol):
    """Soft-symbol mean and variance with the bits taken as independent.

    Each axis bit has E[1 - 2c] = tanh(L/2). Returns the complex mean and the
    complex variance E|s|^2 - |E s|^2 of every symbol.
    """
    llr = np.asarray(llr).reshape(*np.shape(llr)[:-1], -1, bits_per_symbol)
    bits_per_axis = bits_per_symbol // 2
    patterns, level = _axis_levels(bits_per_axis)
    c = scale(bits_per_symbol)
    mean = []
    power = []
    for axis in (0, 1):
        expected_sign = np.tanh(llr[..., axis::2] / 2.0)
        probability_zero = (1.0 + expected_sign) / 2.0
        weight = np.ones(np.shape(probability_zero)[:-1] + (len(level),))
        for j in range(bits_per_axis):
            p0 = probability_zero[..., j, None]
            weight = weight * np.where(patterns[:, j] == 0, p0, 1.0 - p0)
        mean.append((weight * level).sum(-1) / c)
        power.append((weight * level**2).sum(-1) / c**2)
    mean_value = mean[0] + 1j * mean[1]
    variance = power[0] + power[1] - np.abs(mean_value) ** 2
    return mean_value, np.maximum(variance, 0.0)


def soft_exact(symbols, noise_var, bits_per_symbol):
    """Posterior mean and variance under a Gaussian error of variance nu."""
    constellation, _ = points(bits_per_symbol)
    metric = -np.abs(symbols[..., None] - constellation) ** 2 / np.asarray(noise_var)[..., None]
    metric -= metric.max(axis=-1, keepdims=True)
    weight = np.exp(metric)
    weight /= weight.sum(axis=-1, keepdims=True)
    mean = (weight * constellation).sum(-1)
    variance = (weight * np.abs(constellation) ** 2).sum(-1) - np.abs(mean) ** 2
    return mean, np.maximum(variance, 0.0)
