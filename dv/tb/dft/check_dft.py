#!/usr/bin/env python3
# ============================================================================
# check_dft.py : zm_dft output against numpy.fft
# ============================================================================
"""Compare dft_out.hex with the double-precision transform of dft_in.hex.

Run in the test folder after the simulation. Options: --resume-beat N when
the blocks before input beat N were dropped by a reset.
"""

import argparse
import math
import sys

import numpy as np


def parse_beats(path):
    beats = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 7:
                sys.exit(f"{path}:{number}: cannot parse '{line.strip()}'")
            inverse, block, last = int(fields[0], 16), int(fields[1], 16), int(fields[2], 16)
            words = [int(word, 16) for word in fields[3:]]
            beats.append((inverse, block, last, words))
    return beats


def to_complex(words):
    values = []
    for word in words:
        re = word & 0xFFFF
        im = (word >> 16) & 0xFFFF
        re -= (re & 0x8000) << 1
        im -= (im & 0x8000) << 1
        values.append(complex(re, im))
    return values


def active_slots(size):
    quarter = size // 4
    counts = {}
    for prime in (2, 3, 5):
        power = 0
        while quarter % prime == 0:
            quarter //= prime
            power += 1
        counts[prime] = power
    return counts[2] // 2 + counts[2] % 2 + counts[3] + counts[5]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--resume-beat", type=int, default=0)
    options = parser.parse_args()

    blocks = []
    with open("dft_blocks.txt") as handle:
        for line in handle:
            number, prb, inverse, kind, first = line.split()
            blocks.append((int(prb), int(inverse), kind, int(first)))
    inputs = parse_beats("dft_in.hex")
    outputs = parse_beats("dft_out.hex")

    expected = [b for b in blocks if b[3] >= options.resume_beat]
    failures = 0
    position = 0
    worst = {}
    for prb, inverse, kind, first in expected:
        size = 12 * prb
        count = size // 4
        source = inputs[first:first + count]
        got = outputs[position:position + count]
        position += count
        if len(got) != count:
            print(f"FAIL block at beat {first}: {len(got)} output beats, {count} expected")
            failures += 1
            break
        x = np.array([v for beat in source for v in to_complex(beat[3])])
        y = np.array([v for beat in got for v in to_complex(beat[3])])
        for index, (beat_in, beat_out) in enumerate(zip(source, got)):
            if beat_out[0] != beat_in[0] or beat_out[1] != beat_in[1]:
                print(f"FAIL block at beat {first}: inverse or block field differs on beat {index}")
                failures += 1
                break
            if beat_out[2] != int(index == count - 1):
                print(f"FAIL block at beat {first}: last flag wrong on beat {index}")
                failures += 1
                break
        if inverse:
            reference = np.fft.ifft(x) * math.sqrt(size)
        else:
            reference = np.fft.fft(x) / math.sqrt(size)
        reference = (np.clip(reference.real, -32768, 32767)
                     + 1j * np.clip(reference.imag, -32768, 32767))
        error = y - reference
        parts = np.concatenate([error.real, error.imag])
        sigma = math.sqrt(np.mean(np.concatenate([x.real, x.imag]) ** 2))
        slots = active_slots(size)
        max_bound = 2 + (slots + 2) * sigma / 512
        rms_bound = 0.5 + (slots + 2) * sigma / 2048
        max_error = float(np.max(np.abs(parts)))
        rms_error = float(math.sqrt(np.mean(parts ** 2)))
        ratio = max(max_error / max_bound, rms_error / rms_bound)
        key = (size, kind)
        worst[key] = max(worst.get(key, 0.0), ratio)
        if max_error > max_bound or rms_error > rms_bound:
            print(f"FAIL N={size} {'IDFT' if inverse else 'DFT'} {kind}: max error {max_error:.2f} "
                  f"(bound {max_bound:.2f}), rms {rms_error:.3f} (bound {rms_bound:.3f})")
            failures += 1
    if position != len(outputs):
        print(f"FAIL {len(outputs) - position} output beats beyond the expected blocks")
        failures += 1

    sizes = sorted({size for size, _ in worst})
    print(f"checked {len(expected)} blocks, {len(sizes)} sizes")
    for size in sizes:
        ratios = {kind: value for (s, kind), value in worst.items() if s == size}
        text = " ".join(f"{kind}={value:.2f}" for kind, value in sorted(ratios.items()))
        print(f"N={size:5d} worst error/bound {text}")

    latency = {}
    with open("dft_timing.txt") as handle:
        for line in handle:
            _, prb, last_in, first_out, _ = (int(v) for v in line.split())
            latency.setdefault(12 * prb, []).append(first_out - last_in)
    for size in sorted(latency):
        print(f"latency N={size:5d}: last input beat to first output beat "
              f"{min(latency[size])} to {max(latency[size])} cycles")

    if failures:
        print(f"check_dft: {failures} failures")
        return 1
    print("check_dft: all blocks within bounds")
    return 0


if __name__ == "__main__":
    sys.exit(main())
