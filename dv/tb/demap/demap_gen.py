#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# demap_gen.py : zm_demap input vectors for one test case
# ----------------------------------------------------------------------------
"""Write lane0.txt and lane1.txt for the zm_demap testbench.

One line is one input beat: gap cmd tag symbol layer pass final erasure mod prb,
then re im exp mant for each of the four samples.
"""

import argparse
import math
import pathlib

import numpy as np

QM = (2, 4, 6, 8)
NORM = {2: math.sqrt(2), 4: math.sqrt(10), 6: math.sqrt(42), 8: math.sqrt(170)}


def constellation(qm):
    """TS 38.211 section 5.1 constellation, index bit b0 is the MSB of the index."""
    points = []
    for index in range(1 << qm):
        b = [(index >> (qm - 1 - k)) & 1 for k in range(qm)]
        s = [1 - 2 * v for v in b]
        if qm == 2:
            re, im = s[0], s[1]
        elif qm == 4:
            re, im = s[0] * (2 - s[2]), s[1] * (2 - s[3])
        elif qm == 6:
            re, im = s[0] * (4 - s[2] * (2 - s[4])), s[1] * (4 - s[3] * (2 - s[5]))
        else:
            re = s[0] * (8 - s[2] * (4 - s[4] * (2 - s[6])))
            im = s[1] * (8 - s[3] * (4 - s[5] * (2 - s[7])))
        points.append(complex(re, im) / NORM[qm])
    return np.array(points)


def to_ufloat(weight):
    if weight <= 0:
        return 0, 0
    exponent = math.floor(math.log2(weight))
    mant = round(weight / 2.0 ** (exponent - 15))
    if mant >= 65536:
        mant //= 2
        exponent += 1
    return max(min(exponent, 127), -128), mant


class Block:
    def __init__(self, rng, tag, symbol, layer, qm, prb, final=1, erasure=0, passno=0):
        self.rng = rng
        self.head = dict(tag=tag, symbol=symbol, layer=layer, passno=passno, final=final,
                         erasure=erasure, qm=qm, prb=prb)
        self.size = 12 * prb
        self.y = np.zeros(self.size, dtype=complex)
        self.exp = np.zeros(self.size, dtype=int)
        self.mant = np.zeros(self.size, dtype=int)

    def fill(self, kind, snr_db=(0.0, 30.0), exp_range=None):
        rng = self.rng
        qm = self.head["qm"]
        points = constellation(qm)
        ideal = points[rng.integers(0, len(points), self.size)]
        if kind == "clean":
            y = ideal
            snr = 10 ** (rng.uniform(*snr_db, self.size) / 10)
        elif kind == "noisy":
            snr = 10 ** (rng.uniform(*snr_db, self.size) / 10)
            noise = (rng.standard_normal(self.size) + 1j * rng.standard_normal(self.size))
            y = ideal + noise * np.sqrt(0.5 / snr)
        else:
            y = rng.uniform(-8, 8, self.size) + 1j * rng.uniform(-8, 8, self.size)
            snr = 10 ** (rng.uniform(*snr_db, self.size) / 10)
        re = np.clip(np.round(y.real * 4096), -32768, 32767).astype(int)
        im = np.clip(np.round(y.imag * 4096), -32768, 32767).astype(int)
        self.y = re + 1j * im
        for k in range(self.size):
            if exp_range is not None:
                self.exp[k] = rng.integers(exp_range[0], exp_range[1] + 1)
                self.mant[k] = rng.integers(32768, 65536)
            else:
                self.exp[k], self.mant[k] = to_ufloat(snr[k])
        return self

    def lines(self, gap_max, rng):
        head = self.head
        out = []
        for beat in range(self.size // 4):
            gap = int(rng.integers(0, gap_max + 1)) if gap_max else 0
            fields = [gap, 0, head["tag"], head["symbol"], head["layer"], head["passno"],
                      head["final"], head["erasure"], head["qm"], head["prb"]]
            for k in range(4):
                n = 4 * beat + k
                fields += [int(self.y[n].real), int(self.y[n].imag), int(self.exp[n]), int(self.mant[n])]
            out.append(fields)
        return out


def write(path, blocks, gap_max, rng, reset_after=None):
    rows = []
    for number, block in enumerate(blocks):
        rows += block.lines(gap_max, rng)
        if reset_after is not None and number == reset_after[0]:
            rows = rows[: len(rows) - block.size // 4 + reset_after[1]]
            rows[-1][1] = 1
    pathlib.Path(path).write_text("".join(" ".join(str(v) for v in r) + "\n" for r in rows))


def case_mods(rng):
    lanes = [[], []]
    tag = 0
    for qm in QM:
        for prb in (1, 125, 270):
            for lane in (0, 1):
                kind = ("clean", "noisy")[(tag + lane) % 2]
                lanes[lane].append(Block(rng, tag, lane, 0, qm, prb).fill(kind))
                tag += 1
    return lanes, 2


def case_weights(rng):
    lanes = [[], []]
    tag = 0
    for qm in QM:
        for kind in ("noisy", "far", "clean"):
            for lane in (0, 1):
                lanes[lane].append(Block(rng, tag, 2, lane, qm, 4).fill(kind, exp_range=(-5, 55)))
                tag += 1
    zero = Block(rng, tag + 2, 4, 2, 4, 2).fill("noisy")
    zero.mant[::3] = 0
    lanes[1].append(zero)
    lanes[0].append(Block(rng, tag, 3, 0, 8, 2).fill("far", exp_range=(100, 127)))
    lanes[1].append(Block(rng, tag + 1, 3, 1, 2, 2).fill("noisy", exp_range=(-128, -100)))
    return lanes, 1


def case_soft(rng):
    lanes = [[], []]
    tag = 40
    for lane, passno in ((0, 0), (1, 1)):
        for qm in QM:
            for symbol in range(3):
                for layer in range(2):
                    prb = (1, 5, 2)[symbol]
                    block = Block(rng, tag + qm, symbol, layer, qm, prb, final=0, passno=passno)
                    block.head["erasure"] = int(symbol == 1 and layer == 1 and qm == 4)
                    lanes[lane].append(block.fill("noisy", snr_db=(-5.0, 25.0)))
        tag += 20
    # a final-pass block between soft blocks
    lanes[0].insert(5, Block(rng, 99, 0, 0, 4, 3).fill("noisy"))
    return lanes, 2


def case_backpressure(rng):
    lanes = [[], []]
    tag = 100
    for number in range(24):
        lane = number % 2
        qm = QM[number % 4]
        prb = (1, 3, 7, 11)[(number // 2) % 4]
        block = Block(rng, tag + number, number % 14, number % 16, qm, prb,
                      final=int(number % 5 != 3), erasure=int(number % 7 == 2))
        lanes[lane].append(block.fill("noisy"))
    return lanes, 3


def case_reset(rng):
    lanes = [[], []]
    for lane in (0, 1):
        lanes[lane].append(Block(rng, 200 + lane, 0, lane, 8, 10).fill("noisy"))
        lanes[lane].append(Block(rng, 210 + lane, 1, lane, 6, 2).fill("noisy"))
        lanes[lane].append(Block(rng, 220 + lane, 2, lane, 4, 1, final=0).fill("noisy"))
    return lanes, 0


def case_throughput(rng):
    lanes = [[], []]
    for number in range(3):
        lanes[0].append(Block(rng, 230 + number, number, 0, 8, 270).fill("noisy"))
        lanes[1].append(Block(rng, 240 + number, number, 1, 6, 270, final=0).fill("noisy"))
    return lanes, 0


def case_small(rng):
    lanes = [[], []]
    for number in range(40):
        lanes[0].append(Block(rng, number, number % 14, 0, 8, 3).fill("noisy"))
        lanes[1].append(Block(rng, 64 + number, number % 14, 1, 8, 1).fill("noisy"))
    return lanes, 0


def case_single(rng):
    lanes = [[], []]
    for number in range(60):
        qm = (8, 2, 8)[number % 3]
        prb = (1, 1, 3)[number % 3]
        lanes[0].append(Block(rng, number, number % 14, 0, qm, prb).fill("noisy"))
    return lanes, 0


def case_behind_max(rng):
    lanes = [[], []]
    for symbol in range(2):
        for layer in range(4):
            lanes[0].append(Block(rng, 0, symbol, layer, 8, 270).fill("noisy"))
        for layer in range(16):
            lanes[0].append(Block(rng, 1, symbol, layer, 8, 3).fill("noisy"))
    return lanes, 0


CASES = {
    "mods": case_mods,
    "weights": case_weights,
    "soft": case_soft,
    "backpressure": case_backpressure,
    "reset": case_reset,
    "throughput": case_throughput,
    "small": case_small,
    "single": case_single,
    "behind_max": case_behind_max,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=7)
    options = parser.parse_args()
    rng = np.random.default_rng(options.seed)
    lanes, gap_max = CASES[options.case](rng)
    for lane in (0, 1):
        reset_after = (0, 7 + 5 * lane) if options.case == "reset" else None
        write(f"lane{lane}.txt", lanes[lane], gap_max, rng, reset_after)


if __name__ == "__main__":
    main()
