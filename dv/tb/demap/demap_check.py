#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# demap_check.py : double-precision max-log check of the zm_demap dumps
# ----------------------------------------------------------------------------
"""Check llr.txt, soft.txt and delta.txt against an exact max-log model.

The model searches every constellation point in double precision. An LLR code
must equal the rounded and saturated exact value unless that value lies within
the error bound of a rounding tie (see the unit specification, LLR accuracy).
"""

import itertools
import math
import pathlib
import sys

import numpy as np

NORM2 = {2: 2.0, 4: 10.0, 6: 42.0, 8: 170.0}
SCALE_ERROR = 2.1e-5
MEAN_TOLERANCE = 1.0 / 4096
VAR_TOLERANCE = 8.0 / 16384
MAX_COMBINATIONS = 256


def constellation(qm):
    points = []
    for index in range(1 << qm):
        s = [1 - 2 * ((index >> (qm - 1 - k)) & 1) for k in range(qm)]
        if qm == 2:
            re, im = s[0], s[1]
        elif qm == 4:
            re, im = s[0] * (2 - s[2]), s[1] * (2 - s[3])
        elif qm == 6:
            re, im = s[0] * (4 - s[2] * (2 - s[4])), s[1] * (4 - s[3] * (2 - s[5]))
        else:
            re = s[0] * (8 - s[2] * (4 - s[4] * (2 - s[6])))
            im = s[1] * (8 - s[3] * (4 - s[5] * (2 - s[7])))
        points.append(complex(re, im))
    levels = np.array(points)
    bits = np.array([[(index >> (qm - 1 - k)) & 1 for k in range(qm)] for index in range(1 << qm)])
    return levels / math.sqrt(NORM2[qm]), levels, bits


class Block:
    def __init__(self, lane, head):
        self.lane = lane
        self.tag, self.symbol, self.layer, self.passno, self.final, self.erasure, self.qm, self.prb = head
        self.key = (self.tag, self.symbol, self.layer, self.passno)
        self.rows = []

    def finish(self):
        data = np.array(self.rows, dtype=np.int64).reshape(-1, 4, 4).reshape(-1, 4)
        self.y = (data[:, 0] + 1j * data[:, 1]) / 4096.0
        self.w = data[:, 3] * np.power(2.0, data[:, 2] - 15)
        self.size = len(self.y)
        assert self.size == 12 * self.prb, f"block {self.key}: {self.size} samples"


def load_blocks(lane):
    blocks = []
    current = None
    lines = pathlib.Path(f"lane{lane}.txt").read_text().splitlines()
    for text in lines:
        value = [int(v) for v in text.split()]
        if len(value) != 26:
            sys.exit(f"lane{lane}.txt: cannot parse '{text}'")
        if value[1] != 0:
            blocks = []
            current = None
            continue
        head = tuple(value[2:10])
        if current is None:
            current = Block(lane, head)
        current.rows.append(value[10:26])
        if len(current.rows) == 3 * current.prb:
            current.finish()
            blocks.append(current)
            current = None
    return blocks


def reference_llr(block):
    """Exact max-log LLR in LSB units and the bounds of the allowed codes."""
    points, levels, bits = constellation(block.qm)
    scale = math.sqrt(NORM2[block.qm])
    dist = np.abs(block.y[:, None] - points[None, :]) ** 2
    lo = np.zeros((block.size, block.qm), dtype=np.int64)
    hi = np.zeros((block.size, block.qm), dtype=np.int64)
    exact = np.zeros((block.size, block.qm))
    for k in range(block.qm):
        one = bits[:, k] == 1
        d1 = np.where(one[None, :], dist, np.inf)
        d0 = np.where(~one[None, :], dist, np.inf)
        value = 4.0 * block.w * (d1.min(axis=1) - d0.min(axis=1))
        part = (lambda z: z.real) if k % 2 == 0 else (lambda z: z.imag)
        a0 = part(levels[d0.argmin(axis=1)])
        a1 = part(levels[d1.argmin(axis=1)])
        coord = np.abs(part(block.y)) * scale
        slope = np.abs(a0 - a1) + 2.0
        bound = (4.0 * block.w / NORM2[block.qm] * slope * (2.0 * coord * SCALE_ERROR + 2.0 ** -19)
                 + np.minimum(np.abs(value), 1e300) * 2.0 ** -13)
        with np.errstate(invalid="ignore"):
            lo[:, k] = np.clip(np.floor(value - bound + 0.5), -127, 127)
            hi[:, k] = np.clip(np.floor(value + bound + 0.5), -127, 127)
        exact[:, k] = value
    if block.erasure:
        lo[:] = 0
        hi[:] = 0
    return exact, lo, hi


def soft_reference(qm, codes):
    """Mean and variance for independent bits with P(b=0) - P(b=1) = tanh(code/8)."""
    points, _, bits = constellation(qm)
    t = np.tanh(np.asarray(codes, dtype=float) / 8.0)
    p0 = (1.0 + t) / 2.0
    prob = np.ones((t.shape[0], len(points)))
    for k in range(qm):
        prob *= np.where(bits[None, :, k] == 1, 1.0 - p0[:, k:k + 1], p0[:, k:k + 1])
    mean = prob @ points
    energy = prob @ (np.abs(points) ** 2)
    return mean, energy - np.abs(mean) ** 2


class Checker:
    def __init__(self):
        self.errors = 0
        self.notes = []

    def fail(self, text):
        self.errors += 1
        if self.errors <= 30:
            print("demap_check:", text)


def group_lines(path, final_epoch, checker, width):
    rows = []
    for text in pathlib.Path(path).read_text().splitlines():
        value = [int(v) for v in text.split()]
        if len(value) != width:
            checker.fail(f"{path}: cannot parse '{text}'")
            continue
        if value[0] != final_epoch:
            checker.fail(f"{path}: output before the last reset: '{text[:60]}'")
            continue
        rows.append(value)
    return rows


def check_llr(blocks, final_epoch, checker):
    by_key = {b.key: b for b in blocks if b.final}
    rows = group_lines("llr.txt", final_epoch, checker, 9 + 64)
    seen = []
    current = []
    stats = {"codes": 0, "exact": 0, "tie": 0}
    for row in rows:
        current.append(row)
        if row[7] != 1:
            continue
        _, tag, symbol, layer, passno, erasure, error, _, _ = current[0][:9]
        key = (tag, symbol, layer, passno)
        block = by_key.get(key)
        if block is None:
            checker.fail(f"llr block {key} was not sent as a final-pass block")
            current = []
            continue
        seen.append(key)
        total = block.size * block.qm
        beats = -(-total // 64)
        if len(current) != beats:
            checker.fail(f"llr block {key}: {len(current)} beats, expected {beats}")
        for number, beat in enumerate(current):
            if tuple(beat[1:5]) != key or beat[5] != block.erasure or beat[6] != 0:
                checker.fail(f"llr block {key} beat {number}: user fields {beat[1:7]}")
            keep = 64 if number < beats - 1 else total - 64 * (beats - 1)
            if beat[8] != keep:
                checker.fail(f"llr block {key} beat {number}: keep {beat[8]}, expected {keep}")
            if any(v != 0 for v in beat[9 + keep:]):
                checker.fail(f"llr block {key} beat {number}: bytes outside keep are not zero")
        codes = np.array([v for beat in current for v in beat[9:]][:total]).reshape(block.size, block.qm)
        exact, lo, hi = reference_llr(block)
        bad = (codes < lo) | (codes > hi)
        stats["codes"] += codes.size
        stats["tie"] += int(np.count_nonzero(lo != hi))
        stats["exact"] += int(np.count_nonzero((lo == hi) & (codes == lo)))
        for sample, bit in zip(*np.nonzero(bad)):
            checker.fail(f"llr block {key} sample {sample} bit {bit}: code {codes[sample, bit]}, "
                         f"allowed [{lo[sample, bit]}, {hi[sample, bit]}] (exact {exact[sample, bit]:.4f}, "
                         f"y {block.y[sample]}, w {block.w[sample]:.4g})")
        current = []
    if current:
        checker.fail("llr.txt ends inside a block")
    for lane in (0, 1):
        order = [b.key for b in blocks if b.final and b.lane == lane]
        got = [k for k in seen if by_key[k].lane == lane]
        if got != order:
            checker.fail(f"lane {lane}: llr blocks {got} differ from input order {order}")
    print(f"demap_check: {len(seen)} llr blocks, {stats['codes']} codes, "
          f"{stats['tie']} within the bound of a tie, {stats['exact']} exact matches of the rest")


def soft_candidates(block, lo, hi, sample):
    ranges = [range(lo[sample, k], hi[sample, k] + 1) for k in range(block.qm)]
    count = 1
    for r in ranges:
        count *= len(r)
    if count > MAX_COMBINATIONS:
        return None
    return np.array(list(itertools.product(*ranges)))


def check_soft(blocks, final_epoch, checker):
    by_key = {b.key: b for b in blocks if not b.final}
    rows = [[r[0]] + r[2:] for r in group_lines("soft.txt", final_epoch, checker, 7 + 12)]
    chosen = {}
    seen = []
    current = []
    ties = 0
    worst = [0.0, 0.0]
    for row in rows:
        current.append(row)
        if row[5] != 1:
            continue
        key = tuple(current[0][1:5])
        block = by_key.get(key)
        current_rows = current
        current = []
        if block is None:
            checker.fail(f"soft block {key} was not sent as a non-final block")
            continue
        seen.append(key)
        if len(current_rows) != block.size // 4:
            checker.fail(f"soft block {key}: {len(current_rows)} beats, expected {block.size // 4}")
            continue
        values = np.array([r[6:] for r in current_rows]).reshape(-1, 3)
        mean_hw = (values[:, 0] + 1j * values[:, 1]) / 4096.0
        var_hw = values[:, 2] / 16384.0
        _, lo, hi = reference_llr(block)
        mean, var = soft_reference(block.qm, lo)
        good = ((np.abs(mean_hw.real - mean.real) <= MEAN_TOLERANCE)
                & (np.abs(mean_hw.imag - mean.imag) <= MEAN_TOLERANCE)
                & (np.abs(var_hw - var) <= VAR_TOLERANCE))
        ref_var = var.copy()
        ref_mean = mean.copy()
        for sample in np.nonzero(~good)[0]:
            options = soft_candidates(block, lo, hi, sample)
            matched = False
            if options is not None and len(options) > 1:
                m, v = soft_reference(block.qm, options)
                fit = ((np.abs(mean_hw[sample].real - m.real) <= MEAN_TOLERANCE)
                       & (np.abs(mean_hw[sample].imag - m.imag) <= MEAN_TOLERANCE)
                       & (np.abs(var_hw[sample] - v) <= VAR_TOLERANCE))
                if fit.any():
                    matched = True
                    ties += 1
                    ref_var[sample] = v[np.argmax(fit)]
                    ref_mean[sample] = m[np.argmax(fit)]
            if not matched:
                checker.fail(f"soft block {key} sample {sample}: mean {mean_hw[sample]:.6f} var "
                             f"{var_hw[sample]:.6f}, model {mean[sample]:.6f} {var[sample]:.6f}")
        chosen[key] = ref_var
        worst[0] = max(worst[0], float(np.max(np.abs(mean_hw.real - ref_mean.real))),
                       float(np.max(np.abs(mean_hw.imag - ref_mean.imag))))
        worst[1] = max(worst[1], float(np.max(np.abs(var_hw - ref_var))))
    for key, block in by_key.items():
        if key not in seen:
            checker.fail(f"soft block {key} missing")
    print(f"demap_check: {len(seen)} soft blocks, {ties} samples matched through a tie candidate, "
          f"largest error {worst[0] * 4096:.3f} LSB (mean), {worst[1] * 16384:.3f} LSB (variance)")
    return chosen


def check_delta(blocks, final_epoch, checker, chosen):
    rows = group_lines("delta.txt", final_epoch, checker, 7)
    expected = {}
    running = {}
    for block in blocks:
        if block.final or block.key not in chosen:
            continue
        key = (block.tag, block.layer, block.passno)
        total, count = running.get(key, (0.0, 0))
        total += float(chosen[block.key].sum())
        count += block.size
        running[key] = (total, count)
        expected[(block.tag, block.symbol, block.layer, block.passno)] = max(total / count, 2.0 ** -12)
    got = set()
    worst = 0.0
    for _, tag, symbol, layer, passno, exponent, mant in rows:
        key = (tag, symbol, layer, passno)
        got.add(key)
        if key not in expected:
            checker.fail(f"delta record {key} not expected")
            continue
        value = mant * 2.0 ** (exponent - 15)
        ref = expected[key]
        worst = max(worst, abs(value - ref))
        if mant < 32768 or abs(value - ref) > 2.0 ** -11 + ref * 2.0 ** -14:
            checker.fail(f"delta record {key}: {value:.6f} (exp {exponent}, mant {mant}), model {ref:.6f}")
    for key in expected:
        if key not in got:
            checker.fail(f"delta record {key} missing")
    print(f"demap_check: {len(rows)} delta records, largest error {worst:.3g}")


def main():
    blocks = load_blocks(0) + load_blocks(1)
    final_epoch = int(any(int(t.split()[1]) for lane in (0, 1)
                          for t in pathlib.Path(f"lane{lane}.txt").read_text().splitlines()))
    checker = Checker()
    check_llr(blocks, final_epoch, checker)
    chosen = check_soft(blocks, final_epoch, checker)
    check_delta(blocks, final_epoch, checker, chosen)
    if checker.errors:
        print(f"demap_check: FAILED with {checker.errors} errors")
        return 1
    print("demap_check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
