#!/usr/bin/env python3
# ============================================================================
# check_mf.py : zm_mf dumps against double precision
# ============================================================================
"""Check mf.txt, done.txt and events.txt of one zm_mf test against the
double-precision matched filter, with the bound of the unit specification."""

import json
import sys

import numpy as np

from slot_views import row_address


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def bit_true(c, y, e, chan_exp, top):
    """mf word of one resource element as given in the unit specification, section 4."""
    c_re, c_im = c.real.astype(np.int64), c.imag.astype(np.int64)
    y_re, y_im = y.real.astype(np.int64)[:, None], y.imag.astype(np.int64)[:, None]
    shift = (int(e.max()) - e.astype(np.int64))[:, None] + 7
    p_re = c_re * y_re + c_im * y_im
    p_im = c_re * y_im - c_im * y_re
    r_re = ((p_re + (1 << (shift - 1))) >> shift).sum(axis=0)
    r_im = ((p_im + (1 << (shift - 1))) >> shift).sum(axis=0)
    parts = np.concatenate([r_re, r_im])
    n = max(int(v ^ (v >> 63)).bit_length() for v in parts)
    k = n - 15
    if k > 0:
        m_re, m_im = (r_re + (1 << (k - 1))) >> k, (r_im + (1 << (k - 1))) >> k
    else:
        m_re, m_im = r_re << -k, r_im << -k
    m_re, m_im = np.clip(m_re, -32768, 32767), np.clip(m_im, -32768, 32767)
    exp_mf = max(-128, min(127, k + 7 + chan_exp + int(e.max())))
    word = (exp_mf & 0xFF) << 512
    for p in range(top):
        word |= ((int(m_im[p]) & 0xFFFF) << 16 | (int(m_re[p]) & 0xFFFF)) << (32 * p)
    return word


def main():
    with open("jobs.json") as handle:
        meta = json.load(handle)
    arrays = np.load("jobs.npz")
    ant, top = meta["ant"], meta["layers"]
    failures = []

    def fail(text):
        if len(failures) < 40:
            print("FAIL", text)
        failures.append(text)

    reset_cycle, perf = None, None
    with open("events.txt") as handle:
        for line in handle:
            words = line.split()
            if words and words[0] == "R":
                reset_cycle = int(words[1])
            elif words and words[0] == "P":
                perf = (int(words[1]), int(words[2]))
            elif words:
                fail(f"events.txt: cannot parse '{line.strip()}'")

    writes = {}
    with open("mf.txt") as handle:
        for line in handle:
            words = line.split()
            if len(words) != 4 or words[0] != "M":
                fail(f"mf.txt: cannot parse '{line.strip()[:60]}'")
                continue
            if reset_cycle is not None and int(words[1]) <= reset_cycle:
                continue
            addr = int(words[2])
            if addr in writes:
                fail(f"row {addr} written twice")
            writes[addr] = int(words[3], 16)

    expected_rows, done_want, worst, bit_rows = set(), [], 0.0, [0]
    requests = [(job, s) for job in meta["jobs"] for s in job["symbols"]][meta["restart"]:]
    for job, symbol in requests:
        skipped = not (job["mask"] >> symbol & 1)
        done_want.append((job["tag"], job["buffer"], symbol, int(skipped)))
        if skipped:
            continue
        c = arrays[f"c{job['tag']}"][:, :, :top]
        y = arrays[f"y{job['tag']}_{symbol}"]
        e = arrays[f"e{job['tag']}_{symbol}"]
        for i in range(job["prb_count"] * 12):
            sc = job["prb_start"] * 12 + i
            prb = i // 12
            k_granule = sc // job["granule"] - job["prb_start"] * 12 // job["granule"]
            addr = row_address(job["buffer"], symbol, sc)
            expected_rows.add(addr)
            if addr not in writes:
                fail(f"row {addr} (job {job['tag']}, symbol {symbol}, subcarrier {sc}) missing")
                continue
            word = writes[addr]
            exp_mf = signed(word >> 512, 8)
            m = np.array([signed(word >> (32 * p), 16) + 1j * signed(word >> (32 * p + 16), 16)
                          for p in range(16)])
            if np.any(m[top:]):
                fail(f"row {addr}: layers above the build are not zero")
            m = m[:top]
            e_max = int(e[prb].max())
            bit_rows[0] += 1
            if word != bit_true(c[k_granule], y[i], e[prb], job["chan_exp"], top):
                fail(f"row {addr}: differs from the bit-true model")
            k = exp_mf - 7 - job["chan_exp"] - e_max
            weights = 2.0 ** (e[prb] - e_max)
            exact = (c[k_granule].conj() * (y[i] * weights)[:, None]).sum(axis=0) / 128.0
            if not np.any(exact) and not np.any(m):
                continue
            if not -15 <= k <= 16:
                fail(f"row {addr}: exponent {exp_mf} gives shift {k}")
                continue
            target = exact / 2.0 ** k
            target = np.clip(target.real, -32768, 32767) + 1j * np.clip(target.imag, -32768, 32767)
            bound = (0.5 if k > 0 else 0.0) + 2.0 ** (-k) * ant * 0.5 + 1e-6
            miss = np.maximum(np.abs(m.real - target.real), np.abs(m.imag - target.imag)).max()
            worst = max(worst, miss / bound)
            if miss > bound:
                fail(f"row {addr}: error {miss:.2f} above bound {bound:.2f}")
            largest = max(np.abs(m.real).max(), np.abs(m.imag).max())
            if largest < 16384:
                fail(f"row {addr}: largest part {largest} not normalized")
    for addr in writes:
        if addr not in expected_rows:
            fail(f"unexpected write to row {addr}")

    done = []
    with open("done.txt") as handle:
        for line in handle:
            words = line.split()
            if len(words) != 3 or words[0] != "D":
                fail(f"done.txt: cannot parse '{line.strip()}'")
                continue
            if reset_cycle is not None and int(words[1]) <= reset_cycle:
                continue
            raw = int(words[2], 16)
            done.append((raw & 0xFF, (raw >> 8) & 1, (raw >> 9) & 0xF, (raw >> 13) & 1))
    if done != done_want:
        fail(f"completion beats {done}, expected {done_want}")

    print(f"check_mf: {len(expected_rows)} rows, largest error {worst:.3f} of its bound, "
          f"{bit_rows[0]} compared with the bit-true model")
    if meta["perf"]:
        if perf is None:
            fail("no throughput figure")
        else:
            figure = perf[1] / perf[0]
            # One sample beat of 16 antennas per cycle
            target = ant // 16
            print(f"check_mf: {figure:.2f} cycles per resource element over {perf[0]}, "
                  f"target {target}")
            if figure > target:
                fail(f"{figure:.2f} cycles per resource element, target {target}")
    if failures:
        print(f"check_mf: {len(failures)} failures")
        return 1
    print("check_mf: all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
