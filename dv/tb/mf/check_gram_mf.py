#!/usr/bin/env python3
# ============================================================================
# check_gram_mf.py : matched filter of zm_gram's stored channel
# ============================================================================
"""Compare every mf word of tb_gram_mf with the double-precision matched filter
(D^-1 H)^H y, within the C bound of the zm_gram specification (section 4.6)
plus the bound of the zm_mf specification (section 4)."""

import json
import math
import sys

import numpy as np

from slot_views import row_address


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def main():
    with open("jobs.json") as handle:
        meta = json.load(handle)
    arrays = np.load("jobs.npz")
    ant, top = meta["ant"], meta["layers"]
    failures = []

    def fail(text):
        if len(failures) < 30:
            print("FAIL", text)
        failures.append(text)

    store_exp, words = {}, {}
    with open("gram_mf.txt") as handle:
        for line in handle:
            words_in = line.split()
            if words_in[0] == "D" and len(words_in) == 3:
                raw = int(words_in[2], 16)
                store_exp[raw & 0xFF] = signed(raw >> 9, 8)
            elif words_in[0] == "M" and len(words_in) == 4:
                addr = int(words_in[2])
                if addr in words:
                    fail(f"row {addr} written twice")
                words[addr] = int(words_in[3], 16)
            else:
                fail(f"gram_mf.txt: cannot parse '{line.strip()[:60]}'")

    worst, rows = 0.0, set()
    for job in meta["jobs"]:
        tag = job["tag"]
        mant = arrays[f"mant{tag}"].astype(float)
        exp = arrays[f"exp{tag}"].astype(float)
        weight = 1.0 / (mant * 2.0 ** (exp - 15))
        e_max = max(math.frexp(w)[1] - 1 for w in weight)
        exp_c = max(-128, min(127, e_max + job["chan_exp"] + 16))
        if store_exp.get(tag) != exp_c:
            fail(f"job {tag}: store exponent {store_exp.get(tag)}, expected {exp_c}")
            continue
        h = arrays[f"h{tag}"][:, :, :top].astype(complex)
        h[:, :, job["num_layers"]:] = 0
        for symbol in job["symbols"]:
            y = arrays[f"y{tag}_{symbol}"]
            e = arrays[f"e{tag}_{symbol}"]
            for i in range(job["prb_count"] * 12):
                sc = job["prb_start"] * 12 + i
                addr = row_address(job["buffer"], symbol, sc)
                rows.add(addr)
                if addr not in words:
                    fail(f"row {addr} missing")
                    continue
                word = words[addr]
                exp_mf = signed(word >> 512, 8)
                m = np.array([signed(word >> (32 * p), 16) + 1j * signed(word >> (32 * p + 16), 16)
                              for p in range(top)])
                k_granule = i // job["granule"]
                prb = i // 12
                big_y = y[i] * 2.0 ** e[prb]
                c_true = weight[:, None] * h[k_granule] * 2.0 ** job["chan_exp"]
                exact = (c_true.conj() * big_y[:, None]).sum(axis=0)
                got = m * 2.0 ** (exp_mf - 15)
                k = exp_mf - 7 - exp_c - int(e[prb].max())
                bound_c = (1.5 * (np.abs(big_y.real) + np.abs(big_y.imag))).sum() * 2.0 ** (exp_c - 15)
                bound_mf = ((0.5 if k > 0 else 0.0) + 2.0 ** -k * ant / 2) * 2.0 ** (exp_mf - 15)
                bound = bound_c + bound_mf
                miss = max(np.abs(got.real - exact.real).max(), np.abs(got.imag - exact.imag).max())
                worst = max(worst, miss / bound)
                if miss > bound:
                    fail(f"row {addr}: error {miss:.3g} above bound {bound:.3g}")
    for addr in words:
        if addr not in rows:
            fail(f"unexpected row {addr}")
    print(f"check_gram_mf: {len(rows)} rows, largest error {worst:.3f} of the bound")
    if failures:
        print(f"check_gram_mf: {len(failures)} failures")
        return 1
    print("check_gram_mf: all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
