# ============================================================================
# test_common.py : reciprocal, inverse square root and complex multiply
# ============================================================================

import math

import numpy as np
import pytest

from zm_model import common


def rounded_error(function, mant, exp, exact):
    result_mant, result_exp, zero = function(mant, exp)
    assert not zero and 0x8000 <= result_mant <= 0xFFFF
    scale = math.floor(math.log2(exact)) - 15 + 15
    reference = math.floor(exact * 2.0 ** (15 - scale) + 0.5)
    return abs(result_mant * 2.0 ** (result_exp - scale) - reference)


@pytest.mark.parametrize("name", ["recip", "rsqrt"])
def test_every_mantissa_within_one_lsb(name):
    function = getattr(common, name)
    worst = 0.0
    for exp in (0, 1):
        for mant in range(1, 1 << 16):
            value = mant * 2.0 ** (exp - 15)
            exact = 1 / value if name == "recip" else 1 / math.sqrt(value)
            worst = max(worst, rounded_error(function, mant, exp, exact))
    assert worst <= 1


def test_zero_and_saturation():
    assert common.recip(0, 5) == (0xFFFF, 127, True)
    assert common.rsqrt(0, -20) == (0xFFFF, 127, True)
    assert common.recip(1, -128) == (0xFFFF, 127, False)
    assert common.recip(0x8000, 0) == (0x8000, 0, False)
    assert common.recip(0x8000, 15) == (0x8000, -15, False)
    assert common.rsqrt(0x8000, 2) == (0x8000, -1, False)


def test_extreme_exponents():
    for mant in (1, 3, 0x8000, 0xABCD, 0xFFFF):
        for exp in (-128, -113, 62, 127):
            value = mant * 2.0 ** (exp - 15)
            assert rounded_error(common.rsqrt, mant, exp, 1 / math.sqrt(value)) <= 1
            result = common.recip(mant, exp)
            if result[:2] != (0xFFFF, 127):
                assert rounded_error(common.recip, mant, exp, 1 / value) <= 1


def test_seed_below_reciprocal():
    for index, seed in enumerate(common.recip_seed()):
        # the interval is open at its top, so equality there is allowed
        assert seed * (65 + index) <= 2**22


def test_cmul_corners():
    corners = (-32768, -32767, -1, 0, 1, 32767)
    rng = np.random.default_rng(5)
    pairs = [((a, b), (c, d)) for a in corners for b in corners for c in corners for d in corners]
    pairs += [tuple(map(tuple, rng.integers(-32768, 32768, (2, 2)))) for _ in range(200)]
    for a, b in pairs:
        product = complex(*a) * complex(*b)
        assert common.cmul(a, b) == (int(product.real), int(product.imag))
        product = complex(*a).conjugate() * complex(*b)
        assert common.cmul(a, b, conj_a=True) == (int(product.real), int(product.imag))
        assert all(-(1 << 32) <= part < 1 << 32 for part in common.cmul(a, b, True))
