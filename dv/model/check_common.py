#!/usr/bin/env python3
# ============================================================================
# check_common.py : bit-exact check of zm_recip and zm_rsqrt dumps
# ============================================================================

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from zm_model import common, report  # noqa: E402
from zm_model.report import CheckError  # noqa: E402

FUNCTIONS = {"recip": common.recip, "rsqrt": common.rsqrt}


def check(result, function, path):
    model = FUNCTIONS[function]
    lines = report.read_lines(path)
    if not lines:
        raise CheckError(f"{path} is empty")
    # in_mant in_exp out_mant out_exp out_zero
    for number, line in lines:
        mant, exp, out_mant, out_exp, out_zero = report.int_fields(line, 5, path, number)
        if not (0 <= mant < 1 << 16 and -128 <= exp < 128):
            raise CheckError(f"{path}:{number}: input ({mant}, {exp}) is not a ufloat_t")
        expected = model(mant, exp)
        result.compare((expected[0], expected[1], int(expected[2])),
                       (out_mant, out_exp, out_zero),
                       f"zm_{function} {path}:{number} in (mant {mant}, exp {exp}) "
                       f"out (mant, exp, zero)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("function", choices=sorted(FUNCTIONS))
    parser.add_argument("dump")
    arguments = parser.parse_args()
    return report.run(f"zm_{arguments.function}",
                      lambda result: check(result, arguments.function, arguments.dump))


if __name__ == "__main__":
    sys.exit(main())
