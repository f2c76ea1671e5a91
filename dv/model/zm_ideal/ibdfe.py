# ----------------------------------------------------------------------------
# ibdfe.py : IB-DFE feedforward, feedback and SINR
# ----------------------------------------------------------------------------
"""IB-DFE receiver matrices in double precision.

Equation numbers refer to the uplink paper, Ribeiro et al., "Reduced Complexity
Detection in MIMO Systems with SC-FDE Modulations and Iterative DFE Receivers",
2018.

Shapes follow one job of K subcarriers: the channel H is (K, R, P) with R
antennas and P layers, the noise-plus-distortion variances are (K, R) or (R,)
and the received samples are (..., K, R), with any leading symbol axes. The
uplink paper writes its matrices with plain transposes. They are taken here as
Hermitian transposes, which is the complex MMSE solution the paper derives.
"""

import numpy as np

DELTA_MIN = 2.0**-12


def hermitian(matrix):
    return np.conj(np.swapaxes(matrix, -1, -2))


def _noise(noise_var, channel):
    return np.broadcast_to(noise_var, channel.shape[:-1])


def gram(channel, noise_var):
    """G = H^H D^-1 H per subcarrier."""
    weighted = channel / _noise(noise_var, channel)[..., None]
    return hermitian(channel) @ weighted


def matched_filter(channel, noise_var, received):
    """mf = H^H D^-1 y per RE."""
    weighted = channel / _noise(noise_var, channel)[..., None]
    return np.einsum("krp,...kr->...kp", np.conj(weighted), received)


def layer_delta(variance, floor=DELTA_MIN):
    """Delta_p = mean soft-symbol variance of each layer, clamped from below.

    variance has layers on the last axis and is averaged over all others.
    """
    mean = np.mean(variance, axis=tuple(range(np.ndim(variance) - 1)))
    return np.maximum(mean, floor)


# ----------------------------------------------------------------------------
# Paper form, antenna-size inverse
# ----------------------------------------------------------------------------
def feedforward_antenna_size(channel, noise_var, delta):
    """F = (H Delta H^H + D)^-1 H, the R x R form of the uplink paper, eq. (19)."""
    noise = _noise(noise_var, channel)
    covariance = (channel * delta) @ hermitian(channel)
    covariance = covariance + noise[..., None] * np.eye(channel.shape[-2])
    return np.linalg.solve(covariance, channel)


def feedforward_layer_size(channel, noise_var, delta):
    """F = D^-1 H (Delta H^H D^-1 H + I)^-1, the P x P form of eq. (31)."""
    noise = _noise(noise_var, channel)
    weighted = channel / noise[..., None]
    inner = delta[:, None] * (hermitian(channel) @ weighted) + np.eye(channel.shape[-1])
    return weighted @ np.linalg.inv(inner)


def unbiased_gain(feedforward, channel):
    """diag(F^H H) per subcarrier, real, shape (K, P)."""
    return np.real(np.einsum("krp,krp->kp", np.conj(feedforward), channel))


def kappa(feedforward, channel, per_re=False):
    """Per-layer scale that gives gamma_p = 1 (eq. (17)).

    With per_re the scale is taken per subcarrier, as for OFDM layers.
    """
    gain = unbiased_gain(feedforward, channel)
    if per_re:
        return 1.0 / gain
    return np.broadcast_to(1.0 / gain.mean(axis=0), gain.shape)


def gamma(feedforward, channel, scale):
    """gamma_p = mean over subcarriers of (K F^H H)_pp."""
    return np.mean(scale * unbiased_gain(feedforward, channel), axis=0)


def equalize_paper(feedforward, scale, channel, received, soft_mean):
    """S~ = F^H y - B S_bar with F scaled by kappa and B = F^H H - I."""
    forward = np.einsum("krp,...kr->...kp", np.conj(feedforward), received)
    feedback = scale[..., :, None] * (hermitian(feedforward) @ channel)
    feedback = feedback - np.eye(channel.shape[-1])
    back = np.einsum("kpq,...kq->...kp", feedback, soft_mean)
    return scale * forward - back


# ----------------------------------------------------------------------------
# Engine form, M = S G S + I
# ----------------------------------------------------------------------------
def inverse(gram_matrix, delta):
    """X = (S G S + I)^-1 with S = diag(sqrt(Delta))."""
    s = np.sqrt(delta)
    matrix = s[:, None] * gram_matrix * s[None, :] + np.eye(gram_matrix.shape[-1])
    return np.linalg.inv(matrix)


def diagonal(matrix):
    return np.real(np.diagonal(matrix, axis1=-2, axis2=-1))


def normalization(x_inverse, per_re=False):
    """g_p, the mean of 1 - X_pp over the job (DFT-spread) or per RE (OFDM)."""
    gain = 1.0 - diagonal(x_inverse)
    if per_re:
        return gain
    return np.broadcast_to(gain.mean(axis=0), gain.shape)


def equalize_engine(gram_matrix, x_inverse, delta, matched, soft_mean, norm):
    """S~_p = S_bar_p + (s_p / g_p) (X S (mf - G S_bar))_p."""
    s = np.sqrt(delta)
    residual = matched - np.einsum("kpq,...kq->...kp", gram_matrix, soft_mean)
    product = np.einsum("kpq,...kq->...kp", x_inverse, s * residual)
    return soft_mean + (s / norm) * product


# ----------------------------------------------------------------------------
# Error variance and SINR
# ----------------------------------------------------------------------------
def error_variance_re(x_inverse, delta):
    """Unbiased error variance per RE, nu = Delta_p X_pp / (1 - X_pp).

    In the first pass Delta = 1 and the SINR is (1 - X_pp) / X_pp.
    """
    x = diagonal(x_inverse)
    return delta * x / (1.0 - x)


def error_variance_block(x_inverse, delta):
    """DFT-spread block value, the mean of the per-RE error variance."""
    return np.mean(error_variance_re(x_inverse, delta), axis=0)


def error_variance_block_exact(x_inverse, delta):
    """Error variance after the IDFT of a block normalized by its mean gain.

    With g = mean(1 - X_pp) the time-domain error of the equalizer output is
    Delta_p (1 - g) / g, which is at most the block mean of the per-RE value.
    """
    g = np.mean(1.0 - diagonal(x_inverse), axis=0)
    return delta * (1.0 - g) / g


def sinr_db(error_variance):
    return -10.0 * np.log10(error_variance)
