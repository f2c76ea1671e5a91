#!/usr/bin/env python3
# ============================================================================
# sched_scales.py : Delta values and expected layer scales for zm_sched
# ============================================================================
"""Write scales.hex into the current folder for the feedback tests of zm_sched.

Line 48 tag + 16 pass + layer holds the Delta_p that the demapper model sends
for that layer at the job's last symbol of that pass, the layer scale s_p that
the next pass must carry (zm_sched section 8.2) and the completion field of
section 8.7, as mant, exp, scale and field in hex.
"""

import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from zm_model import common  # noqa: E402
from zm_model import dfe  # noqa: E402

UNIT_SCALE = 0x8000


def layer_scale(mant, exp):
    """s_p = 1.0 for Delta >= 1, else fix(fmul(Delta, rsqrt(Delta)), 15)."""
    if exp >= 0:
        return UNIT_SCALE
    root_mant, root_exp, _ = common.rsqrt(mant, exp)
    return dfe.fix(dfe.fmul((mant, exp), (root_mant, root_exp)), 15)


def record_field(mant, exp):
    """fix(Delta, 16) limited to 65,535 instead of 32,767."""
    return min(dfe.rnd(mant, -(exp + 1)), 0xFFFF)


def draw(rng):
    """Delta_p in the demapper's range 2^-12 to 1, with the end points and
    values above 1 mixed in."""
    pick = rng.random()
    if pick < 0.08:
        return 0x8000, 0
    if pick < 0.12:
        return rng.randrange(0x8000, 0x10000), rng.randrange(0, 3)
    if pick < 0.18:
        return 0x8000, -12
    return rng.randrange(0x8000, 0x10000), rng.randrange(-12, 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=5)
    options = parser.parse_args()
    rng = random.Random(options.seed)
    lines = []
    for _tag in range(256):
        for _pass in range(3):
            for _layer in range(16):
                mant, exp = draw(rng)
                lines.append(f"{mant:04x}{exp & 0xFF:02x}{layer_scale(mant, exp):04x}"
                             f"{record_field(mant, exp):04x}")
    pathlib.Path("scales.hex").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
