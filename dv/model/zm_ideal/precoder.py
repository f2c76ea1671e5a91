# ----------------------------------------------------------------------------
# precoder.py : regularized ZF precoder and Neumann inverse
# ----------------------------------------------------------------------------
"""Downlink precoding in double precision.

The model follows Prabhu et al., "Approximative Matrix Inverse Computations for
Very-large MIMO and Applications to Linear Pre-coding Systems", 2013, section
III. The channel H is (..., K, M) with K layers and M antennas, as in that
paper, and every function works on a stack of such matrices.
"""

import numpy as np


def hermitian(matrix):
    return np.conj(np.swapaxes(matrix, -1, -2))


def regularized_matrix(channel, alpha):
    """A = H H^H + alpha I."""
    return channel @ hermitian(channel) + alpha * np.eye(channel.shape[-2])


def regularized_zf(channel, alpha, inverse=None):
    """W = H^H (H H^H + alpha I)^-1, with the inverse given or exact."""
    if inverse is None:
        inverse = np.linalg.inv(regularized_matrix(channel, alpha))
    return hermitian(channel) @ inverse


def normalize(weights, powers):
    """F = W P^1/2 / ||W P^1/2||_F per matrix."""
    scaled = weights * np.sqrt(powers)
    norm = np.sqrt(np.sum(np.abs(scaled) ** 2, axis=(-2, -1), keepdims=True))
    return scaled / norm


def layer_sinr(channel, precoder, snr):
    """SINR of each layer for y = sqrt(rho) H F x + n with unit noise."""
    effective = np.abs(channel @ precoder) ** 2
    signal = np.diagonal(effective, axis1=-2, axis2=-1)
    interference = effective.sum(axis=-1) - signal
    return snr * signal / (1.0 + snr * interference)


def sum_rate(channel, precoder, snr):
    """Mean over the stack of the sum over layers of log2(1 + SINR)."""
    rate = np.log2(1.0 + layer_sinr(channel, precoder, snr)).sum(axis=-1)
    return float(np.mean(rate))


def zf_sum_rate(channel, snr, powers):
    """Ideal ZF sum rate, sum of log2(1 + rho P_i / gamma), gamma = ||H^+ P^1/2||_F^2."""
    pseudo = hermitian(channel) @ np.linalg.inv(channel @ hermitian(channel))
    gamma = np.sum(np.abs(pseudo * np.sqrt(powers)) ** 2, axis=(-2, -1))
    rate = np.log2(1.0 + snr * np.asarray(powers) / gamma[..., None]).sum(axis=-1)
    return float(np.mean(rate))


# ----------------------------------------------------------------------------
# Neumann series with diagonal preconditioning
# ----------------------------------------------------------------------------
def neumann_product(matrix, factors):
    """(prod_{n<P} (I + E^(2^n))) D with D = diag(1/a_ii) and E = I - D A.

    This is the series up to E^(2^P - 1), 2^P terms counting the identity.
    Returns the approximation and the number of full matrix products, which
    is 2 (P - 1). Scaling by the diagonal D is not counted.
    """
    identity = np.eye(matrix.shape[-1])
    preconditioner = 1.0 / np.real(np.diagonal(matrix, axis1=-2, axis2=-1))
    error = identity - preconditioner[..., :, None] * matrix
    product = identity + error
    power = error
    multiplies = 0
    for _ in range(1, factors):
        power = power @ power
        product = product @ (identity + power)
        multiplies += 2
    return product * preconditioner[..., None, :], multiplies


def neumann_series(matrix, highest_power):
    """sum_{n=0}^{L} E^n D with L = highest_power, summed term by term."""
    identity = np.eye(matrix.shape[-1])
    preconditioner = 1.0 / np.real(np.diagonal(matrix, axis1=-2, axis2=-1))
    error = identity - preconditioner[..., :, None] * matrix
    total = np.zeros_like(error)
    power = np.broadcast_to(identity, error.shape)
    for _ in range(highest_power + 1):
        total = total + power
        power = power @ error
    return total * preconditioner[..., None, :]


def neumann_fraction(rng, num_ant, num_layer, snr_db, factors, draws, alpha=0.0):
    """Neumann-mode sum rate as a fraction of the ideal ZF sum rate.

    Channels are i.i.d. Rayleigh with equal layer powers summing to one.
    """
    snr = 10.0 ** (snr_db / 10.0)
    shape = (draws, num_layer, num_ant)
    channel = np.sqrt(0.5) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    powers = np.full(num_layer, 1.0 / num_layer)
    approximate, _ = neumann_product(regularized_matrix(channel, alpha), factors)
    weights = regularized_zf(channel, alpha, approximate)
    rate = sum_rate(channel, normalize(weights, powers), snr)
    return rate / zf_sum_rate(channel, snr, powers)
