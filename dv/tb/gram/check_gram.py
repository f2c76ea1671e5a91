#!/usr/bin/env python3
# ============================================================================
# check_gram.py : zm_gram dumps against double precision
# ============================================================================
"""Check gram.txt, store.txt, done.txt and events.txt of one zm_gram test.

Exits 0 only when every check passes. Expected values are computed in double
precision from the generated tables; the error bounds are those of the unit
specification, section 4.6.
"""

import json
import math
import sys
from collections import defaultdict

import numpy as np

CLIENT_FIRSTPASS = 1
CLIENT_DOWNLINK = 2


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def recip(mant, exp):
    """Reciprocal of a ufloat_t as specified for zm_recip (mantissa, exponent, zero flag)."""
    if mant == 0:
        return 0xFFFF, 127, True
    shift = 16 - int(mant).bit_length()
    m = int(mant) << shift
    e = int(exp) - shift
    y0 = (1 << 22) // (65 + ((m >> 9) & 63))
    r1 = (~(m * y0) >> 9) & 0xFFFF
    y1 = y0 + ((y0 * r1) >> 22)
    r2 = (~(m * y1) >> 4) & 0xFFFF
    q = ((y1 << 8) + 128 + ((y1 * r2) >> 19)) >> 8
    mant_out, exp_out = (0x8000, -e) if q >= 1 << 16 else (q, -e - 1)
    if exp_out > 127:
        return 0xFFFF, 127, False
    return mant_out, exp_out, False


def sat16(values):
    return np.clip(values, -32768, 32767)


def sat8(value):
    return max(-128, min(127, value))


def bit_length(value):
    return int(value).bit_length()


class Checker:
    def __init__(self):
        with open("jobs.json") as handle:
            self.meta = json.load(handle)
        self.arrays = np.load("jobs.npz")
        self.ant = self.meta["ant"]
        self.layers = self.meta["layers"]
        self.per_beat = self.ant // 8
        self.entries = [(p, q) for p in range(self.layers) for q in range(p, self.layers)]
        self.groups = len(self.entries) // self.per_beat
        self.failures = []
        self.worst = 0.0
        self.bit_checked = 0
        self.store_bit_checked = 0
        self.rowless_checked = 0
        self.reset_cycle = None
        self.perf = None
        self.grants = []
        with open("events.txt") as handle:
            for line in handle:
                words = line.split()
                if words and words[0] == "R":
                    self.reset_cycle = int(words[1])
                elif len(words) == 5 and words[0] == "A":
                    self.grants.append(tuple(int(w) for w in words[1:]))
                elif len(words) == 2 and words[0] == "W":
                    self.grants.append((int(words[1]), None, None, None))
                elif words and words[0] == "P":
                    self.perf = (int(words[1]), int(words[2]))
                elif words:
                    self.fail(f"events.txt: cannot parse '{line.strip()}'")

    def fail(self, text):
        if len(self.failures) < 40:
            print("FAIL", text)
        self.failures.append(text)

    def after_reset(self, cycle):
        return self.reset_cycle is None or cycle > self.reset_cycle

    # ------------------------------------------------------------------------
    # Expected values
    # ------------------------------------------------------------------------
    def job_model(self, client, index, job):
        h = self.arrays[f"{client}{index}_h"].astype(complex)
        layers = min(job["num_layers"], self.layers)
        h = h[:, :, :self.layers].copy()
        h[:, :, layers:] = 0
        model = {"h": h, "layers": layers, "ce": job["chan_exp"]}
        if client == "ul":
            mant = self.arrays[f"{client}{index}_mant"].astype(float)
            exp = self.arrays[f"{client}{index}_exp"].astype(float)
            variance = mant * 2.0 ** (exp - 15)
            weight = np.where(mant > 0, 1.0 / np.where(mant > 0, variance, 1.0), 0.0)
            exps = [math.frexp(w)[1] - 1 for w, m in zip(weight, mant) if m > 0]
            e_max = max(exps) if exps else -128
            model.update(weight=weight, e_max=e_max,
                         exp_c=sat8(e_max + job["chan_exp"] + 16))
        return model

    def expected(self):
        restart = self.meta["restart"]
        wanted = {}
        for client in ("ul", "dl"):
            for index, job in enumerate(self.meta["jobs"][client]):
                if index < restart:
                    continue
                model = self.job_model(client, index, job)
                for k in range(job["num_granules"]):
                    error = bool(job["noise_error"]) or k >= job["given"] or (
                        job["error_row"] is not None and job["error_row"][0] == k)
                    key = (CLIENT_FIRSTPASS if client == "ul" else CLIENT_DOWNLINK,
                           job["tag"], job["slot_granules"][k])
                    wanted[key] = (client, index, job, model, k, error)
        return wanted

    # ------------------------------------------------------------------------
    # Bit-true model of the unit specification, section 4
    # ------------------------------------------------------------------------
    def bit_true(self, client, index, job, k_granule):
        h = self.arrays[f"{client}{index}_h"][k_granule].copy()
        layers = min(job["num_layers"], self.layers)
        h = h[:, :self.layers]
        h[:, layers:] = 0
        h_re, h_im = h.real.astype(np.int64), h.imag.astype(np.int64)
        ce = job["chan_exp"]
        if client == "ul":
            weights = [recip(m, e) for m, e in zip(self.arrays[f"ul{index}_mant"],
                                                    self.arrays[f"ul{index}_exp"])]
            exps = [e for _, e, z in weights if not z]
            e_max = max(exps) if exps else -128
            units = []
            for mant, exp, zero in weights:
                shift = 1 + e_max - exp
                units.append(0 if zero or shift >= 17 else min(32767, (mant + (1 << (shift - 1))) >> shift))
            units = np.array(units, dtype=np.int64)[:, None]
            c_re = (units * h_re + (1 << 14)) >> 15
            c_im = (units * h_im + (1 << 14)) >> 15
        else:
            e_max = None
            c_re, c_im = h_re, h_im
        p_re = c_re[:, :, None] * h_re[:, None, :] + c_im[:, :, None] * h_im[:, None, :]
        p_im = c_re[:, :, None] * h_im[:, None, :] - c_im[:, :, None] * h_re[:, None, :]
        r_re = ((p_re + 64) >> 7).sum(axis=0)
        r_im = ((p_im + 64) >> 7).sum(axis=0)
        n = int(max(r_re[p, p] for p in range(self.layers))).bit_length()
        k = n - 15
        if client == "ul":
            exp_g = sat8(k + e_max + 2 * ce + 23)
        else:
            exp_g = sat8(k + 2 * ce + 22)
            r_im = -r_im
        if k > 0:
            g_re, g_im = sat16((r_re + (1 << (k - 1))) >> k), sat16((r_im + (1 << (k - 1))) >> k)
        else:
            g_re, g_im = sat16(r_re << -k), sat16(r_im << -k)
        entries = []
        for p, q in self.entries:
            entries += [int(g_re[p, q]), 0 if p == q else int(g_im[p, q])]
        return exp_g, entries, c_re, c_im, e_max

    def check_bit_true(self, key, beats, wanted):
        name, index, job, model, k_granule, error = wanted
        exp_g, entries, _, _, _ = self.bit_true(name, index, job, k_granule)
        found = [e for b in beats for e in b[6][:-1]]
        self.bit_checked += 1
        if beats[0][2] != exp_g or found != entries:
            wrong = sum(1 for a, b in zip(found, entries) if a != b)
            self.fail(f"{key}: differs from the bit-true model (exponent {beats[0][2]} against "
                      f"{exp_g}, {wrong} entry parts)")

    # ------------------------------------------------------------------------
    # Gram matrices
    # ------------------------------------------------------------------------
    def read_gram(self):
        matrices = defaultdict(list)
        order = []
        open_beats = {}
        with open("gram.txt") as handle:
            for line in handle:
                words = line.split()
                if len(words) != 5 or words[0] != "G":
                    self.fail(f"gram.txt: cannot parse '{line.strip()}'")
                    continue
                cycle, port, last = int(words[1]), int(words[2]), int(words[3])
                raw = int(words[4], 16)
                entries = []
                for e in range(8):
                    entries += [signed(raw >> (32 * e), 16), signed(raw >> (32 * e + 16), 16)]
                entries = entries[:2 * self.per_beat] + [entries[2 * self.per_beat:]]
                raw >>= 256
                beat = raw & 0x1F
                exp = signed(raw >> 5, 8)
                raw >>= 13
                client, tag, granule = raw & 0x3, (raw >> 2) & 0xFF, (raw >> 10) & 0x3FF
                buffer, layers, error = (raw >> 20) & 1, (raw >> 21) & 0x1F, (raw >> 26) & 1
                if not self.after_reset(cycle):
                    continue
                key = (port, client, tag, granule)
                beats = open_beats.setdefault(key, [])
                beats.append((beat, last, exp, buffer, layers, error, entries))
                if last:
                    matrices[key].append(open_beats.pop(key))
                    if port == 0:
                        order.append((client, tag, granule, cycle))
        for key in open_beats:
            self.fail(f"matrix {key} has no last beat")
        return matrices, order

    def check_matrix(self, key, beats, wanted):
        port, client, tag, granule = key
        name, index, job, model, k_granule, error = wanted
        if [b[0] for b in beats] != list(range(self.groups)):
            self.fail(f"{key}: beat indices {[b[0] for b in beats]}")
            return
        if any(b[1] for b in beats[:-1]):
            self.fail(f"{key}: last before the final beat")
        exps = {b[2] for b in beats}
        if len(exps) != 1:
            self.fail(f"{key}: exponent changes within the matrix")
        exp_g = beats[0][2]
        if beats[0][3] != job["buffer"] or beats[0][4] != job["num_layers"]:
            self.fail(f"{key}: buffer or num_layers field wrong")
        if bool(beats[0][5]) != error:
            self.fail(f"{key}: error flag {beats[0][5]}, expected {int(error)}")
        if any(any(b[6][-1]) for b in beats):
            self.fail(f"{key}: unused entry slots are not zero")
        flat = np.array([e for b in beats for e in b[6][:-1]]).reshape(self.groups, self.per_beat, 2)
        g = flat[:, :, 0].reshape(-1) + 1j * flat[:, :, 1].reshape(-1)

        h = model["h"][k_granule]
        ce = model["ce"]
        hv = h * 2.0 ** ce
        if name == "ul":
            weight = model["weight"]
            exact = np.einsum("a,ap,aq->pq", weight, hv.conj(), hv)
            k = exp_g - (model["e_max"] + 2 * ce + 23)
            per_antenna = 3.0 / 256.0 * (np.abs(h.real) + np.abs(h.imag)) + 0.5
            term = per_antenna.sum(axis=0)
        else:
            exact = np.einsum("ap,aq->pq", hv, hv.conj())
            k = exp_g - (2 * ce + 22)
            term = np.full(self.layers, self.ant * 0.5)
        if not -15 <= k <= 16:
            self.fail(f"{key}: exponent {exp_g} gives shift {k} outside [-15, 16]")
            return
        scale = 2.0 ** (exp_g - 15)
        diag_max = 0
        for n, (p, q) in enumerate(self.entries):
            if p >= model["layers"] or q >= model["layers"]:
                if g[n] != 0:
                    self.fail(f"{key}: entry ({p},{q}) above num_layers is {g[n]}")
                continue
            target = exact[p, q] / scale
            target = complex(min(max(target.real, -32768), 32767),
                             min(max(target.imag, -32768), 32767))
            bound = (0.5 if k > 0 else 0.0) + 2.0 ** (-k) * term[q] + 1e-6
            miss = max(abs(g[n].real - target.real), abs(g[n].imag - target.imag))
            self.worst = max(self.worst, miss / bound)
            if miss > bound:
                self.fail(f"{key}: entry ({p},{q}) = {g[n]}, expected {target:.2f}, "
                          f"bound {bound:.2f}")
            if p == q:
                if g[n].imag != 0:
                    self.fail(f"{key}: diagonal ({p},{p}) has imaginary part {g[n].imag}")
                diag_max = max(diag_max, g[n].real)
        if np.any(h) and not 16384 <= diag_max <= 32767:
            self.fail(f"{key}: largest diagonal {diag_max} not normalized")
        if not np.any(h) and np.any(g):
            self.fail(f"{key}: zero channel gives a non-zero matrix")

    def check_rowless(self, key, beats, job):
        """A granule of an ended request is a zero matrix with error set."""
        if [b[0] for b in beats] != list(range(self.groups)):
            self.fail(f"{key}: beat indices {[b[0] for b in beats]}")
        if beats[0][3] != job["buffer"] or beats[0][4] != job["num_layers"]:
            self.fail(f"{key}: buffer or num_layers field wrong")
        if not all(b[5] for b in beats):
            self.fail(f"{key}: granule without rows has no error flag")
        if any(any(e != 0 for e in b[6][:-1]) or any(b[6][-1]) for b in beats):
            self.fail(f"{key}: granule without rows is not a zero matrix")
        if key[0] == 0:
            self.rowless_checked += 1

    def check_grams(self):
        wanted = self.expected()
        matrices, order = self.read_gram()
        for key, found in matrices.items():
            port, client, tag, granule = key
            if (client, tag, granule) not in wanted:
                self.fail(f"unexpected matrix {key}")
                continue
            if port == 1 and client != CLIENT_FIRSTPASS:
                self.fail(f"downlink matrix {key} on the spill port")
            if len(found) != 1:
                self.fail(f"matrix {key} sent {len(found)} times")
            for beats in found:
                _, _, job, _, k_granule, _ = wanted[(client, tag, granule)]
                if k_granule >= job["given"]:
                    self.check_rowless(key, beats, job)
                    continue
                self.check_matrix(key, beats, wanted[(client, tag, granule)])
                self.check_bit_true(key, beats, wanted[(client, tag, granule)])
        for (client, tag, granule) in wanted:
            if (0, client, tag, granule) not in matrices:
                self.fail(f"matrix {(client, tag, granule)} missing on gram_out")
            if client == CLIENT_FIRSTPASS and (1, client, tag, granule) not in matrices:
                self.fail(f"matrix {(client, tag, granule)} missing on spill_out")
        for client in (CLIENT_FIRSTPASS, CLIENT_DOWNLINK):
            seen = [(t, g) for c, t, g, _ in order if c == client]
            want = [(t, g) for c, t, g in wanted if c == client]
            if seen != want:
                self.fail(f"client {client} matrices out of order")
        return order

    # ------------------------------------------------------------------------
    # Channel store and completion beats
    # ------------------------------------------------------------------------
    def check_store(self):
        writes = defaultdict(list)
        with open("store.txt") as handle:
            for line in handle:
                words = line.split()
                if len(words) != 4 or words[0] != "C" or len(words[3]) != 512:
                    self.fail(f"store.txt: cannot parse '{line.strip()[:60]}'")
                    continue
                if self.after_reset(int(words[1])):
                    writes[int(words[2])].append(int(words[3], 16))
        words_per_granule = self.ant // 4
        expected_words = set()
        worst = 0.0
        for index, job in enumerate(self.meta["jobs"]["ul"]):
            if index < self.meta["restart"]:
                continue
            model = self.job_model("ul", index, job)
            scale = 2.0 ** (model["exp_c"] - 15)
            for k in range(job["given"]):
                base = (job["buffer"] * 819 + job["slot_granules"][k]) * words_per_granule
                for j in range(words_per_granule):
                    addr = base + j
                    expected_words.add(addr)
                    if len(writes.get(addr, [])) != 1:
                        self.fail(f"store word {addr} written {len(writes.get(addr, []))} times")
                        continue
                    value = writes[addr][0]
                    if j == 0:
                        _, _, c_re, c_im, e_max = self.bit_true("ul", index, job, k)
                        if sat8(e_max + job["chan_exp"] + 16) != model["exp_c"]:
                            self.fail(f"job {job['tag']}: exponent models disagree")
                    expected = 0
                    for r in range(4):
                        for layer in range(self.layers):
                            expected |= ((int(c_im[4 * j + r, layer]) & 0xFFFF) << 16
                                         | (int(c_re[4 * j + r, layer]) & 0xFFFF)) \
                                << (512 * r + 32 * layer)
                    self.store_bit_checked += 1
                    if value != expected:
                        self.fail(f"store word {addr} differs from the bit-true model")
                    for r in range(4):
                        a = 4 * j + r
                        exact = model["weight"][a] * model["h"][k, a] * 2.0 ** model["ce"] / scale
                        for layer in range(16):
                            word = (value >> (512 * r + 32 * layer)) & 0xFFFFFFFF
                            re = (word & 0xFFFF) - ((word & 0x8000) << 1)
                            im = (word >> 16) - ((word & 0x80000000) >> 15)
                            if layer >= model["layers"]:
                                if re or im:
                                    self.fail(f"store word {addr} antenna {a} layer {layer} "
                                              "is not zero")
                                continue
                            miss = max(abs(re - exact[layer].real), abs(im - exact[layer].imag))
                            worst = max(worst, miss)
                            if miss > 1.5 + 1e-9:
                                self.fail(f"store word {addr} antenna {a} layer {layer}: "
                                          f"{re}{im:+d}j, expected {exact[layer]:.2f}")
        for addr in writes:
            if addr not in expected_words:
                self.fail(f"unexpected store word {addr}")
        print(f"check_gram: {len(expected_words)} store words, largest error {worst:.3f}")

        done = []
        with open("done.txt") as handle:
            for line in handle:
                words = line.split()
                if len(words) != 3 or words[0] != "D":
                    self.fail(f"done.txt: cannot parse '{line.strip()}'")
                    continue
                if self.after_reset(int(words[1])):
                    raw = int(words[2], 16)
                    done.append((raw & 0xFF, (raw >> 8) & 1, signed(raw >> 9, 8)))
        want = []
        for index, job in enumerate(self.meta["jobs"]["ul"]):
            if index >= self.meta["restart"] and job["given"] == job["num_granules"]:
                want.append((job["tag"], job["buffer"], self.job_model("ul", index, job)["exp_c"]))
        if done != want:
            self.fail(f"completion beats {done}, expected {want}")

    # ------------------------------------------------------------------------
    # Arbitration share and throughput
    # ------------------------------------------------------------------------
    def check_share(self, order):
        """Grant rule of the zm_gram specification, section 5.1, on the grants themselves.

        Only offered requests are granted, the first-pass context ahead of the
        downlink, and once N - 1 grants have gone to the first-pass context while
        the downlink stayed offered, the downlink is granted.
        """
        share = max(1, self.meta["share_check"])
        passed, forced, grants = 0, 0, 0
        clients = []
        for cycle, downlink, ul_offer, dl_offer in self.grants:
            if self.reset_cycle is not None and cycle <= self.reset_cycle + 1:
                passed = 0
                continue
            if downlink is None:
                passed = 0
                continue
            grants += 1
            clients.append(CLIENT_DOWNLINK if downlink else CLIENT_FIRSTPASS)
            if not (ul_offer if not downlink else dl_offer):
                self.fail(f"cycle {cycle}: grant to a request that was not offered")
            if dl_offer and ul_offer:
                want_dl = passed >= share - 1
                if downlink != want_dl:
                    self.fail(f"cycle {cycle}: {'downlink' if downlink else 'uplink'} granted "
                              f"after {passed} uplink grants with share {share}")
                forced += int(downlink)
            passed = 0 if downlink or not dl_offer else passed + 1
        if grants == 0:
            self.fail("no grants in events.txt")
        print(f"check_gram: {grants} grants, {forced} to the downlink by the share, grant order "
              f"{''.join('U' if c == CLIENT_FIRSTPASS else 'D' for c in clients)}")

    def check_hold(self, order):
        """The output not held keeps delivering while the other is held."""
        hold = self.meta["hold"]
        start, end = hold["from"], hold["from"] + hold["cycles"]
        held = CLIENT_DOWNLINK if hold["client"] == "dl" else CLIENT_FIRSTPASS
        inside = [c for c, _, _, cycle in order if start < cycle <= end]
        other = sum(1 for c in inside if c != held)
        print(f"check_gram: {other} matrices of the other direction while "
              f"{hold['client']} was held for {hold['cycles']} cycles")
        if any(c == held for c in inside):
            self.fail("a matrix of the held direction was taken while held")
        # More than the three matrices of a queue and the read-out could hold
        if other < 6:
            self.fail(f"only {other} matrices of the other direction while one was held")

    def check_perf(self):
        target = len(self.entries) // self.per_beat * self.ant // 8
        # A figure above one is the target of the case itself
        if self.meta["perf"] > 1:
            target = self.meta["perf"]
        if self.perf is None:
            self.fail("no throughput figure in events.txt")
            return
        granules, cycles = self.perf
        figure = cycles / granules
        print(f"check_gram: {figure:.2f} cycles per granule over {granules} granules, "
              f"target {target}")
        if figure > target:
            self.fail(f"{figure:.2f} cycles per granule, target {target}")


def main():
    checker = Checker()
    order = checker.check_grams()
    checker.check_store()
    if checker.meta["share_check"]:
        checker.check_share(order)
    if checker.meta.get("hold"):
        checker.check_hold(order)
    if checker.meta["perf"]:
        checker.check_perf()
    print(f"check_gram: {checker.rowless_checked} granules without rows sent as zero matrices")
    print(f"check_gram: largest Gram error {checker.worst:.3f} of its bound")
    print(f"check_gram: {checker.bit_checked} matrices and {checker.store_bit_checked} store words "
          "compared with the bit-true model")
    if checker.failures:
        print(f"check_gram: {len(checker.failures)} failures")
        return 1
    print("check_gram: all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
