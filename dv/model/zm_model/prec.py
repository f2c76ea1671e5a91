# ============================================================================
# prec.py : bit-true precoding apply
# ============================================================================

import numpy as np

PRODUCT_DROP = 6


def precode(f_re, f_im, exponent, s_re, s_im, num_layers):
    """Antenna samples x = F s in Q4.12 for one PRB.

    f_re and f_im are the int16 weights (antennas, layers), exponent the PRB's
    weight exponent, s_re and s_im the int16 layer symbols (..., layers).
    Returns the real and imaginary parts, shape (..., antennas).
    """
    f_re = np.asarray(f_re, dtype=np.int64)
    f_im = np.asarray(f_im, dtype=np.int64)
    s_re = np.asarray(s_re, dtype=np.int64)
    s_im = np.asarray(s_im, dtype=np.int64)
    layers = f_re.shape[-1]
    active = np.arange(layers) < num_layers
    s_re = np.where(active, s_re, 0)[..., None, :]
    s_im = np.where(active, s_im, 0)[..., None, :]

    # products with six bits dropped
    term_re = (f_re * s_re - f_im * s_im) >> PRODUCT_DROP
    term_im = (f_re * s_im + f_im * s_re) >> PRODUCT_DROP
    sum_re = term_re.sum(axis=-1)
    sum_im = term_im.sum(axis=-1)

    # round at the weight exponent
    shift = 15 - PRODUCT_DROP + int(exponent)
    half = 1 << (shift - 1)
    return (np.clip((sum_re + half) >> shift, -32768, 32767),
            np.clip((sum_im + half) >> shift, -32768, 32767))
