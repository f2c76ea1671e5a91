#!/usr/bin/env python3
# ============================================================================
# check_invfn.py : accuracy and bit-true check of recip and rsqrt results
# ============================================================================
"""Check a result file written by tb_zm_invfn.

Usage: check_invfn.py recip|rsqrt FILE

Every line holds input mantissa, input exponent, output mantissa, output
exponent and the zero flag. The output must lie within 1 LSB of the exactly
rounded result computed in float64, and must match the bit-true model.
"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import zm_invfn_model  # noqa: E402

MAX_ERROR_LSB = 1


def main():
    function, path = sys.argv[1], sys.argv[2]
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    if data.shape[0] == 0:
        print("FAIL: empty result file")
        return 1
    mant, exponent, out_mant, out_exp, out_zero = data.T
    failures = 0

    # Zero inputs
    zero = mant == 0
    bad_zero = zero & ~((out_mant == 0xFFFF) & (out_exp == 127) & (out_zero == 1))
    bad_zero |= ~zero & (out_zero != 0)
    failures += int(bad_zero.sum())

    # Reference: exactly rounded 16-bit mantissa in float64
    live = ~zero
    value = mant[live].astype(np.float64) * np.exp2(exponent[live] - 15.0)
    exact = 1.0 / value if function == "recip" else 1.0 / np.sqrt(value)
    fraction, power = np.frexp(exact)
    ref_exp = power - 1
    scaled = fraction * 65536.0
    ref_mant = np.floor(scaled + 0.5).astype(np.int64)
    carry = ref_mant == 65536
    ref_mant[carry] = 32768
    ref_exp[carry] += 1

    # Saturation above the exponent range
    got_mant = out_mant[live]
    got_exp = out_exp[live]
    saturated = ref_exp > 127
    bad_saturation = saturated & ~((got_mant == 0xFFFF) & (got_exp == 127))
    failures += int(bad_saturation.sum())

    # Error against the exactly rounded result, in its LSBs
    normal = ~saturated
    got_value = got_mant[normal] * np.exp2(got_exp[normal] - ref_exp[normal].astype(np.float64))
    error = np.abs(got_value - ref_mant[normal])
    exact_lsb = exact[normal] * np.exp2(15.0 - ref_exp[normal])
    raw_error = np.abs(got_value - exact_lsb)
    unnormalized = (got_mant[normal] & 0x8000) == 0
    failures += int(unnormalized.sum())
    over = error > MAX_ERROR_LSB
    failures += int(over.sum())
    worst = int(np.argmax(error))
    worst_raw = float(raw_error.max())
    inputs = np.flatnonzero(live)[np.flatnonzero(normal)]
    print(f"{function}: {data.shape[0]} results, {int(zero.sum())} zero inputs, "
          f"{int(saturated.sum())} saturated")
    print(f"{function}: exactly rounded {int((error == 0).sum())}, "
          f"off by 1 LSB {int((error == 1).sum())}, above {MAX_ERROR_LSB} LSB {int(over.sum())}")
    print(f"{function}: worst error {error[worst]:.0f} LSB at mantissa "
          f"{mant[inputs[worst]]:#06x} exponent {exponent[inputs[worst]]}, "
          f"worst distance from the exact value {worst_raw:.4f} LSB")

    # Bit-true model
    model = getattr(zm_invfn_model, function)
    mismatches = 0
    for row in data:
        expected = model(int(row[0]), int(row[1]))
        if tuple(int(field) for field in row[2:]) != expected:
            mismatches += 1
            if mismatches <= 5:
                print(f"model mismatch: input {row[0]:#06x} {row[1]}, "
                      f"design {tuple(row[2:])}, model {expected}")
    print(f"{function}: {mismatches} differences from the bit-true model")
    failures += mismatches

    if failures:
        print(f"FAIL: {failures} failures")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
