#!/usr/bin/env python3
# ============================================================================
# gen_stimulus.py : zm_dft testbench blocks
# ============================================================================
"""Write dft_in.hex and dft_blocks.txt into the current folder.

Usage: gen_stimulus.py PROFILE [--seed N]
"""

import argparse
import numpy as np

PRB_COUNTS = sorted({2**a * 3**b * 5**c for a in range(9) for b in range(6) for c in range(4)
                     if 2**a * 3**b * 5**c <= 270})
KINDS = ("random", "full", "qpsk", "impulse", "dc")


def samples(rng, kind, size):
    if kind == "random":
        values = np.round(rng.standard_normal((2, size)) * 4096 / np.sqrt(2))
    elif kind == "full":
        values = rng.integers(-32768, 32768, size=(2, size)).astype(float)
    elif kind == "qpsk":
        values = rng.choice([-32768.0, 32767.0], size=(2, size))
    elif kind == "impulse":
        values = np.zeros((2, size))
        where = rng.integers(size)
        values[0, where] = 32767
        values[1, where] = -32768
    else:
        values = np.full((2, size), 32767.0)
    return np.clip(values, -32768, 32767).astype(np.int64)


def plan(profile, rng):
    blocks = []
    if profile == "sizes":
        for prb in PRB_COUNTS:
            for inverse in (0, 1):
                blocks.append((prb, inverse, "random"))
    elif profile == "stimulus":
        for prb in (1, 125, 270, 2, 45, 256):
            for kind in KINDS:
                for inverse in (0, 1):
                    blocks.append((prb, inverse, kind))
    elif profile == "mixed":
        for _ in range(120):
            prb = int(rng.choice(PRB_COUNTS[:30]))
            blocks.append((prb, int(rng.integers(2)), "random"))
        for prb in (270, 1, 1, 1, 243, 2, 270, 3):
            blocks.append((prb, int(rng.integers(2)), "random"))
    elif profile == "reset":
        for prb in (25, 270, 6, 125, 1, 270, 16, 1):
            blocks.append((prb, int(rng.integers(2)), "random"))
    elif profile == "rate":
        for prb in (270, 1, 125, 24, 243, 5, 270, 90):
            for _ in range(16):
                blocks.append((prb, int(rng.integers(2)), "random"))
        for _ in range(64):
            blocks.append((int(rng.choice(PRB_COUNTS)), int(rng.integers(2)), "random"))
    elif profile == "burst":
        for prb in [270] * 2 + [1] * 300 + [270] * 2 + [2] * 100 + [243]:
            blocks.append((prb, int(rng.integers(2)), "random"))
    elif profile == "alternate":
        pairs = [(270, 3)] * 32 + [(25, 1), (270, 1), (256, 2), (125, 1), (243, 5), (270, 2)] * 6
        for large, small in pairs:
            blocks.append((large, int(rng.integers(2)), "random"))
            blocks.append((small, int(rng.integers(2)), "random"))
        for _ in range(4):
            for prb in [270] * 8 + [3] * 8:
                blocks.append((prb, int(rng.integers(2)), "random"))
    elif profile.startswith("steady"):
        prb = int(profile[len("steady"):])
        for _ in range(max(16, 2400 // prb)):
            blocks.append((prb, int(rng.integers(2)), "random"))
    else:
        raise SystemExit(f"unknown profile {profile}")
    return blocks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("profile")
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()
    rng = np.random.default_rng(options.seed)

    with open("dft_in.hex", "w") as beats, open("dft_blocks.txt", "w") as table:
        first_beat = 0
        for number, (prb, inverse, kind) in enumerate(plan(options.profile, rng)):
            size = 12 * prb
            values = samples(rng, kind, size)
            # block_tag_t: tag, symbol, layer, pass, final_pass, erasure, modulation, prb_count
            tag = int(rng.integers(1 << 24)) << 9 | prb
            table.write(f"{number} {prb} {inverse} {kind} {first_beat}\n")
            for beat in range(size // 4):
                words = []
                for lane in range(4):
                    re = int(values[0, 4 * beat + lane]) & 0xFFFF
                    im = int(values[1, 4 * beat + lane]) & 0xFFFF
                    words.append(f"{im:04x}{re:04x}")
                last = int(beat == size // 4 - 1)
                beats.write(f"{inverse:x} {tag:09x} {last:x} {' '.join(words)}\n")
            first_beat += size // 4


if __name__ == "__main__":
    main()
