#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# inv_vectors.py : zm_inv request generation and result checks
# ----------------------------------------------------------------------------
"""Request generator and double-precision checker of the zm_inv testbench.

gen   writes requests.hex, modes.hex and case.json into the current folder
check reads requests.hex, results.hex and case.json and compares every
      result against numpy.linalg / scipy.linalg in double precision, and
      every Neumann result against the truncated series
"""

import argparse
import json
import math
import pathlib
import sys

import numpy as np
import scipy.linalg

MAX_LAYER = 16
ANTENNAS = 64

# ----------------------------------------------------------------------------
# Limits of the unit tests, tighter than the accuracy table for X
# ----------------------------------------------------------------------------
X_BOUND = 2.0 ** -9        # |X - X_ref|_pq / sqrt(X_ref_pp X_ref_qq)
DIAG_BOUND = 2.0 ** -10    # relative error of X_pp
TWIN_BOUND = 2.0 ** -9     # same metric on the layers beside two identical users
RESID_BOUND = 2.0 ** -3    # programmed residual bound used by the tests
KAPPA_GOOD = 1.0e3         # residual below the bound up to this condition number
KAPPA_BAD = 3.0e4          # flag raised from this condition number on
KAPPA_X = 1.0e2            # entry and X_pp bounds hold up to this condition number
SERIES_MARGIN = 2.0 ** -4  # relative band around the bound where either result may be delivered
NEUMANN_ENTRY = 2.0        # entry error of a delivered Neumann result, in units of the bound
SPREAD_EXACT = ((1.0e1, 2.0 ** -10), (1.0e2, 2.0 ** -7), (1.0e3, 2.0 ** -4))


# ----------------------------------------------------------------------------
# Number formats
# ----------------------------------------------------------------------------
def ufloat(value):
    """Nearest ufloat_t (mant, exp) with a normalized mantissa."""
    if value <= 0:
        return 0, 0
    exponent = math.floor(math.log2(value))
    mant = int(round(value / 2.0 ** (exponent - 15)))
    if mant >= 1 << 16:
        mant >>= 1
        exponent += 1
    return mant, exponent


def ufloat_value(mant, exp):
    return mant * 2.0 ** (exp - 15)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def quantize_gram(gram, layers):
    """Shared-exponent int16 Gram as zm_gram delivers it."""
    largest = np.max(np.abs(np.concatenate([gram.real.ravel(), gram.imag.ravel()])))
    exponent = int(math.floor(math.log2(largest))) + 1
    scaled = gram * 2.0 ** (15 - exponent)
    g_re = np.clip(np.floor(scaled.real + 0.5), -32768, 32767).astype(int)
    g_im = np.clip(np.floor(scaled.imag + 0.5), -32768, 32767).astype(int)
    np.fill_diagonal(g_im, 0)
    g = np.zeros((MAX_LAYER, MAX_LAYER), dtype=complex)
    g[:layers, :layers] = (g_re + 1j * g_im)[:layers, :layers]
    return g, exponent


# ----------------------------------------------------------------------------
# Channels
# ----------------------------------------------------------------------------
def rayleigh(rng, layers, antennas=ANTENNAS):
    return (rng.standard_normal((antennas, layers))
            + 1j * rng.standard_normal((antennas, layers))) / math.sqrt(2.0)


def with_condition(rng, layers, kappa):
    """Channel whose Gram plus identity has condition number kappa."""
    h = rayleigh(rng, layers)
    u, _, vh = np.linalg.svd(h, full_matrices=False)
    top = 64.0 * 1000.0
    low = (top + 1.0) / kappa - 1.0
    if low < 0:
        low = 0.0
    power = np.geomspace(top, max(low, 1e-9), layers) if low > 0 else \
        np.concatenate([np.geomspace(top, 1.0, layers - 1), [0.0]])
    return u @ np.diag(np.sqrt(power)) @ vh


def weighted_gram(rng, h, snr_db):
    """G = H^H D^-1 H with a per-antenna noise variance around the SNR."""
    noise = 10.0 ** (-snr_db / 10.0) * rng.uniform(0.5, 2.0, h.shape[0])
    return h.conj().T @ np.diag(1.0 / noise) @ h


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
def request(client, job, granule, layers, gram, scale=None, load=1.0, factors=0):
    g, exponent = quantize_gram(gram, layers)
    if scale is None:
        scale = [0x8000] * layers
    scale = list(scale) + [0] * (MAX_LAYER - len(scale))
    mant, exp = ufloat(load) if load > 0 else (0, 0)
    return {"client": client, "job": job & 0xff, "granule": granule & 0x3ff,
            "slot": granule & 1, "layers": layers, "gram_exp": exponent,
            "load_mant": mant, "load_exp": exp, "scale": scale,
            "mode": int(factors > 0), "factors": factors,
            "gram": [[int(g[p, q].real), int(g[p, q].imag)] for p in range(MAX_LAYER)
                     for q in range(p, MAX_LAYER)]}


def make_case(name, seed, count, max_layer, factors=1):
    rng = np.random.default_rng(seed)
    reqs = []
    info = {"name": name, "num_layer": max_layer, "resid_bound": RESID_BOUND,
            "kinds": []}

    def add(kind, client, layers, gram, scale=None, load=1.0, factors=0):
        reqs.append(request(client, len(reqs), len(reqs), layers, gram, scale, load, factors))
        info["kinds"].append(kind)

    if name == "cond":
        for kappa in np.geomspace(10.0, 5e4, count):
            h = with_condition(rng, max_layer, kappa)
            add(f"kappa:{kappa:.3e}", 1, max_layer, h.conj().T @ h)
    elif name == "snr30":
        for _ in range(count):
            h = rayleigh(rng, max_layer)
            add("snr30", 1, max_layer, weighted_gram(rng, h, 30.0))
    elif name == "twins":
        for index in range(count):
            h = rayleigh(rng, max_layer)
            first, second = rng.choice(max_layer, 2, replace=False)
            h[:, second] = h[:, first]
            add(f"twins:{min(first, second)}:{max(first, second)}", 1, max_layer,
                weighted_gram(rng, h, 20.0))
    elif name == "singular":
        for _ in range(count):
            h = rayleigh(rng, max_layer)
            first, second = rng.choice(max_layer, 2, replace=False)
            h[:, second] = h[:, first]
            add("singular", 2, max_layer, h.conj().T @ h, load=0.0)
    elif name == "scales":
        for _ in range(count):
            h = rayleigh(rng, max_layer)
            delta = rng.uniform(0.05, 1.0, max_layer)
            low = rng.choice(max_layer, max_layer // 4, replace=False)
            delta[low] = 2.0 ** -12
            scale = [min(0x8000, int(round(math.sqrt(d) * 32768))) for d in delta]
            add("scales", 0, max_layer, weighted_gram(rng, h, 25.0), scale=scale)
    elif name == "layers":
        for index in range(count):
            layers = [1, max_layer // 2, max_layer][index % 3]
            h = rayleigh(rng, layers)
            add("layers", index % 3, layers, weighted_gram(rng, h, 20.0))
    elif name in ("mix", "rate", "reset"):
        for index in range(count):
            layers = int(rng.integers(1, max_layer + 1))
            client = int(rng.integers(0, 3))
            h = rayleigh(rng, layers)
            if client == 2:
                alpha = 16.0 * 10.0 ** (-rng.uniform(15, 30) / 10.0)
                add("mix", client, layers, h.conj().T @ h, load=alpha)
            else:
                scale = [int(round(math.sqrt(rng.uniform(2.0 ** -12, 1.0)) * 32768))
                         for _ in range(layers)]
                if client == 1:
                    scale = None
                add("mix", client, layers, weighted_gram(rng, h, rng.uniform(10, 30)),
                    scale=scale)
    elif name == "neumann":
        neumann_case(rng, count, max_layer, factors, add)
    elif name == "neumann_spread":
        spread_case(rng, count, add)
    elif name == "neumann_rate":
        rate_case(rng, count, max_layer, factors, add, 1)
    elif name == "mixed_rate":
        rate_case(rng, count, max_layer, factors, add, 4)
    else:
        sys.exit(f"unknown case {name}")
    return reqs, info


def neumann_case(rng, count, max_layer, factors, add):
    """Neumann requests on many and on few antennas per layer, with some exact ones.

    Many antennas per layer means at least 16, few means 4, the ratio of both
    builds at full layer count.
    """
    kinds = ["many", "many", "downlink", "few", "many", "twins"]
    for index in range(count):
        kind = "exact" if index % 7 == 6 else kinds[index % len(kinds)]
        client = int(rng.integers(0, 2))
        layers = max_layer
        antennas = 4 * max_layer
        if kind in ("many", "exact", "downlink"):
            layers = int(rng.integers(1, max_layer // 4 + 1))
            if rng.uniform() < 0.5:
                layers = int(rng.integers(max_layer // 4, max_layer + 1))
                antennas = 16 * max_layer
        h = rayleigh(rng, layers, antennas)
        label = f"neumann:{kind}"
        if kind == "twins":
            first, second = sorted(rng.choice(layers, 2, replace=False))
            h[:, second] = h[:, first]
            label = f"neumann:twins:{first}:{second}"
        scale = None
        if client == 0 and kind != "twins":
            scale = [int(round(math.sqrt(rng.uniform(2.0 ** -12, 1.0)) * 32768))
                     for _ in range(layers)]
        if kind == "twins":
            add(label, 1, layers, weighted_gram(rng, h, 20.0), factors=factors)
        elif kind == "downlink":
            alpha = 16.0 * 10.0 ** (-rng.uniform(15, 30) / 10.0)
            add(label, 2, layers, h.conj().T @ h, load=alpha, factors=factors)
        else:
            gram = weighted_gram(rng, h, rng.uniform(10, 30))
            add(label, client, layers, gram, scale=scale,
                factors=0 if kind == "exact" else factors)


def spread_case(rng, count, add):
    """Four users on 64 antennas whose powers fall evenly in dB over 0 to 30 dB, P = 1 to 4."""
    for index in range(count):
        spread = rng.uniform(0.0, 30.0)
        h = rayleigh(rng, 4) * 10.0 ** (-spread * np.linspace(0.0, 1.0, 4) / 20.0)
        factors = index % 4 + 1
        if index % 3 == 2:
            alpha = 16.0 * 10.0 ** (-rng.uniform(15, 30) / 10.0)
            add("neumann:spread", 2, 4, h.conj().T @ h, load=alpha, factors=factors)
        else:
            add("neumann:spread", index % 3, 4, weighted_gram(rng, h, 20.0), factors=factors)


def rate_case(rng, count, max_layer, factors, add, neumann_every):
    """Full-layer requests on many antennas per layer, one in neumann_every in Neumann mode."""
    for index in range(count):
        neumann = index % neumann_every == neumann_every - 1
        client = int(rng.integers(0, 2))
        h = rayleigh(rng, max_layer, 16 * max_layer)
        gram = weighted_gram(rng, h, rng.uniform(10, 30))
        add("neumann:many" if neumann else "neumann:exact", client, max_layer, gram,
            factors=factors if neumann else 0)


def write_requests(reqs, path):
    with open(path, "w") as handle:
        for req in reqs:
            words = [req["client"], req["job"], req["granule"], req["slot"], req["layers"],
                     req["gram_exp"] & 0xff, req["load_mant"], req["load_exp"] & 0xff]
            words += req["scale"]
            for re, im in req["gram"]:
                words += [re & 0xffff, im & 0xffff]
            handle.write(" ".join(f"{w:x}" for w in words) + "\n")


def write_modes(reqs, path):
    with open(path, "w") as handle:
        for req in reqs:
            handle.write(f"{req.get('mode', 0):x} {req.get('factors', 0) & 7:x}\n")


# ----------------------------------------------------------------------------
# Reference and checks
# ----------------------------------------------------------------------------
def reference(req):
    layers = req["layers"]
    g = np.zeros((MAX_LAYER, MAX_LAYER), dtype=complex)
    index = 0
    for p in range(MAX_LAYER):
        for q in range(p, MAX_LAYER):
            re, im = req["gram"][index]
            g[p, q] = re + 1j * im
            g[q, p] = re - 1j * im
            index += 1
    g = g[:layers, :layers] * 2.0 ** (req["gram_exp"] - 15)
    s = np.array([min(v, 0x8000) / 32768.0 for v in req["scale"][:layers]])
    load = ufloat_value(req["load_mant"], req["load_exp"])
    m = np.diag(s) @ g @ np.diag(s) + load * np.eye(layers)
    return m


def read_results(path, num_layer):
    matrices = []
    rows = []
    for line in pathlib.Path(path).read_text().split("\n"):
        if not line.strip():
            continue
        if line.strip() == "reset":
            rows = []
            continue
        w = [int(v, 16) for v in line.split()]
        rows.append(w)
        if w[4] == 0:
            if len(rows) != num_layer:
                raise ValueError(f"matrix with {len(rows)} beats")
            matrices.append(rows)
            rows = []
    if rows:
        raise ValueError("incomplete matrix at the end of results.hex")
    out = []
    for rows in matrices:
        head = rows[0]
        result = {"client": head[0], "job": head[1], "granule": head[2], "slot": head[3],
                  "fallback": head[8], "singular": head[9], "ill": head[10],
                  "residual": ufloat_value(head[11], signed(head[12], 8)),
                  "exp": [0] * MAX_LAYER, "diag": [0.0] * MAX_LAYER,
                  "x": np.zeros((MAX_LAYER, MAX_LAYER), dtype=complex)}
        for w in rows:
            p = w[4]
            result["exp"][p] = signed(w[5], 8)
            result["diag"][p] = ufloat_value(w[6], signed(w[7], 8))
            for q in range(MAX_LAYER):
                result["x"][p, q] = signed(w[13 + 2 * q], 16) + 1j * signed(w[14 + 2 * q], 16)
        out.append(result)
    return out


def layer_shift(req):
    """Layer shifts f_p of the forming step (zm_inv specification)."""
    shifts = []
    mant, exp = req["load_mant"], req["load_exp"]
    load_bound = (mant.bit_length() - 1) + exp - 14 if mant else None
    for p in range(req["layers"]):
        s = min(req["scale"][p], 0x8000)
        bound = None
        if s:
            lead = 15 - (s.bit_length() - 1)
            sm = s << lead
            extra = 0 if sm == 0x8000 else (1 if sm < 46341 else 2)
            bound = req["gram_exp"] - 2 * lead + extra
        tops = [b for b in (bound, load_bound) if b is not None]
        shifts.append(0 if not tops else (max(tops) + 1) >> 1)
    return np.array(shifts)


def truncated_series(m, factors):
    """(I + E)(I + E^2)...(I + E^(2^(P-1))) D with D = diag(1/m_pp) and E = I - D M."""
    precondition = 1.0 / np.diag(m).real
    error = np.eye(m.shape[0]) - precondition[:, None] * m
    product = np.eye(m.shape[0]) + error
    power = error
    for _ in range(1, factors):
        power = power @ power
        product = product @ (np.eye(m.shape[0]) + power)
    return product * precondition[None, :]


def largest_entry(matrix):
    return float(max(np.max(np.abs(matrix.real)), np.max(np.abs(matrix.imag))))


def check(options):
    info = json.loads(pathlib.Path("case.json").read_text())
    reqs = [json.loads(line) for line in pathlib.Path("requests.json").read_text().split("\n")
            if line.strip()]
    num_layer = info["num_layer"]
    results = read_results("results.hex", num_layer)
    words = pathlib.Path("accepted.txt").read_text().split()
    accepted = {int(w) for w in words if w != "reset"}
    if "reset" in words:
        tail = words[len(words) - 1 - words[::-1].index("reset") + 1:]
        required = {int(w) for w in tail}
    else:
        required = set(range(len(reqs)))
    by_job = {}
    for res in results:
        if res["granule"] in by_job:
            print(f"FAIL duplicated result for request {res['granule']}")
            return 1
        by_job[res["granule"]] = res
    failures = 0
    missing = sorted(i for i in required if i not in by_job)
    unexpected = sorted(i for i in by_job if i not in accepted)
    if unexpected:
        print(f"FAIL results for requests never accepted {unexpected[:10]}")
        failures += 1
    if missing:
        print(f"FAIL no result for requests {missing[:10]}")
        failures += 1
    worst = {"x": 0.0, "diag": 0.0, "twin": 0.0, "series": 0.0, "neumann": 0.0}
    resid_table = []
    counts = {"neumann": 0, "fallback": 0}
    for index, res in sorted(by_job.items()):
        req = reqs[index]
        kind = info["kinds"][index]
        if res["client"] != req["client"] or res["job"] != req["job"]:
            print(f"FAIL request {index}: tag mismatch")
            failures += 1
            continue
        layers = req["layers"]
        m = reference(req)
        e = np.array(res["exp"][:layers])
        xu = res["x"][:layers, :layers]
        x = np.triu(xu) + np.triu(xu, 1).conj().T
        x = x * 2.0 ** (e[:, None] + e[None, :] - 15)
        f = layer_shift(req)
        mp = m * 2.0 ** (-f[:, None] - f[None, :])
        xp = x * 2.0 ** (f[:, None] + f[None, :])
        resid = np.eye(layers) - mp @ xp
        resid_max = max(np.max(np.abs(resid.real)), np.max(np.abs(resid.imag)))
        kappa = np.linalg.cond(m)
        bad = False

        # Neumann requests: which result was delivered
        neumann = req.get("mode", 0) == 1
        delivered_series = neumann and not res["fallback"]
        if not neumann and res["fallback"]:
            print(f"FAIL request {index}: fallback set on an exact request")
            bad = True
        if neumann:
            counts["neumann"] += 1
            counts["fallback"] += res["fallback"]
            factors = max(1, min(4, req["factors"]))
            series = truncated_series(m, factors)
            series_p = series * 2.0 ** (f[:, None] + f[None, :])

            # the unit scales row p of R by sqrt(X'_pp / X'_qq) within a factor of 2 and
            # raises the result to its rounding floor near 2^-15 max X'_pp
            root = np.sqrt(np.abs(np.diag(series_p)))
            series_resid = largest_entry((np.eye(layers) - mp @ series_p)
                                         * (root[:, None] / root[None, :]))
            series_floor = 2.0 ** -15 * float(np.max(np.abs(np.diag(series_p))))
            floor = 2.0 ** -14 * layers * float(np.max(np.abs(series))
                                                * 2.0 ** (2 * f.max()))
            band = info["resid_bound"] * SERIES_MARGIN + floor
            if delivered_series and (series_resid > 2 * info["resid_bound"] + band
                                     or series_floor > info["resid_bound"] + band):
                print(f"FAIL request {index}: Neumann result delivered, series residual "
                      f"{series_resid:.3e}, floor {series_floor:.3e}")
                bad = True
            if res["fallback"] and 2 * series_resid < info["resid_bound"] - band \
                    and 4 * series_floor < info["resid_bound"] - band:
                print(f"FAIL request {index}: fallback with series residual {series_resid:.3e}, "
                      f"floor {series_floor:.3e}")
                bad = True
            if delivered_series:
                exact_err = np.abs(x - scipy.linalg.inv(m)) / np.sqrt(np.outer(
                    np.abs(np.diag(scipy.linalg.inv(m))), np.abs(np.diag(scipy.linalg.inv(m)))))
                worst["neumann"] = max(worst["neumann"], float(exact_err.max()))
                if exact_err.max() > NEUMANN_ENTRY * info["resid_bound"]:
                    print(f"FAIL request {index}: Neumann entry error {exact_err.max():.3e}")
                    bad = True
            if delivered_series and (res["ill"] or res["residual"] > info["resid_bound"]):
                print(f"FAIL request {index}: Neumann result with flag {res['ill']}, residual "
                      f"{res['residual']:.3e}")
                bad = True
            kind = kind.split(":", 1)[1]

        if delivered_series:
            x_ref = series
        elif kind != "singular":
            x_ref = scipy.linalg.inv(m)
        if kind != "singular":
            scale = np.sqrt(np.outer(np.abs(np.diag(x_ref)), np.abs(np.diag(x_ref))))
            err = np.abs(x - x_ref) / scale
            diag_err = np.abs(np.array(res["diag"][:layers]) - np.diag(x_ref).real) \
                / np.diag(x_ref).real
        resid_table.append((kappa, resid_max, res["residual"], res["ill"], res["singular"]))
        if res["ill"] != (res["residual"] > info["resid_bound"]):
            print(f"FAIL request {index}: flag {res['ill']} against residual {res['residual']:.3e}")
            bad = True
        # M' of the unit differs from the exact E M E by its forming and by the
        # Q2.14 operand rounding of the residual product, together below 2^-14
        floor = 2.0 ** -14 * layers * float(np.max(np.abs(xp)))
        if delivered_series:
            # row-scaled residual of a Neumann result with its rounding floor
            a = e + f
            resid_max = max(largest_entry(resid * 2.0 ** (a[:, None] - a[None, :])),
                            2.0 ** (2 * int(a.max()) - 15))
            floor = 2.0 ** -14 * layers * 2.0 ** (2 * int(a.max()))
        if abs(res["residual"] - resid_max) > 2.0 ** -4 * resid_max + floor + 2.0 ** -20:
            print(f"FAIL request {index}: residual {res['residual']:.4e}, double {resid_max:.4e}")
            bad = True
        if kind == "singular":
            if res["singular"] != 1 or not res["ill"]:
                print(f"FAIL request {index}: singular count {res['singular']}, flag {res['ill']}")
                bad = True
        elif kind.startswith("twins"):
            if res["singular"] > 1:
                print(f"FAIL request {index}: singular count {res['singular']}")
                bad = True
        elif res["singular"] != 0 and kappa <= KAPPA_GOOD:
            print(f"FAIL request {index}: singular count {res['singular']} at cond {kappa:.2e}")
            bad = True
        if delivered_series and kind == "spread":
            # the rounding floor of a small diagonal keeps these off the series
            pass
        elif delivered_series:
            worst["series"] = max(worst["series"], float(err.max()))
            if err.max() > X_BOUND or diag_err.max() > DIAG_BOUND:
                print(f"FAIL request {index} (Neumann, {kind}): error against the series "
                      f"{err.max():.3e}, X_pp {diag_err.max():.3e}")
                bad = True
        elif kind == "spread":
            # exact results of a power spread against the accuracy table by condition number
            limit = next((bound for top, bound in SPREAD_EXACT if kappa <= top), None)
            if limit is not None and max(err.max(), diag_err.max()) > limit:
                print(f"FAIL request {index} (spread): X error {err.max():.3e}, X_pp error "
                      f"{diag_err.max():.3e} at cond {kappa:.2e}")
                bad = True
        elif kind.startswith("kappa"):
            if kappa <= KAPPA_GOOD and res["ill"]:
                print(f"FAIL request {index}: flag raised at cond {kappa:.2e}")
                bad = True
            if kappa >= KAPPA_BAD and not res["ill"]:
                print(f"FAIL request {index}: flag not raised at cond {kappa:.2e}")
                bad = True
            if kappa <= KAPPA_X:
                worst["x"] = max(worst["x"], float(err.max()))
                if err.max() > X_BOUND:
                    print(f"FAIL request {index}: X error {err.max():.3e} at cond {kappa:.2e}")
                    bad = True
        elif kind.startswith("twins"):
            _, a, b = kind.split(":")
            keep = [i for i in range(layers) if i not in (int(a), int(b))]
            twin_err = float(err[np.ix_(keep, keep)].max()) if keep else 0.0
            worst["twin"] = max(worst["twin"], twin_err)
            if twin_err > TWIN_BOUND:
                print(f"FAIL request {index}: other layers' error {twin_err:.3e}")
                bad = True
        elif kind != "singular":
            worst["x"] = max(worst["x"], float(err.max()))
            worst["diag"] = max(worst["diag"], float(diag_err.max()))
            if err.max() > X_BOUND:
                print(f"FAIL request {index} ({kind}): X error {err.max():.3e}")
                bad = True
            if diag_err.max() > DIAG_BOUND:
                print(f"FAIL request {index} ({kind}): X_pp error {diag_err.max():.3e}")
                bad = True
        failures += bad
    if info["name"] == "cond":
        for kappa, dbl, rtl, ill, sing in sorted(resid_table):
            print(f"cond {kappa:10.3e}  residual {rtl:10.3e}  double {dbl:10.3e}  "
                  f"flag {ill}  singular {sing}")
    print(f"checked {len(by_job)} results, worst X error {worst['x']:.3e}, "
          f"worst X_pp error {worst['diag']:.3e}, worst twin-case error {worst['twin']:.3e}")
    if counts["neumann"]:
        print(f"{counts['neumann']} Neumann requests, {counts['fallback']} fallbacks, worst "
              f"error against the truncated series {worst['series']:.3e}, against the "
              f"inverse {worst['neumann']:.3e}")
    if failures:
        print(f"CHECK FAILED {failures}")
        return 1
    print("CHECK PASSED")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["gen", "check"])
    parser.add_argument("--case", default="mix")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20)
    parser.add_argument("--layers", type=int, default=MAX_LAYER)
    parser.add_argument("--factors", type=int, default=1, choices=(1, 2, 3, 4),
                        help="Neumann factors P of the Neumann cases")
    options = parser.parse_args()
    if options.command == "gen":
        reqs, info = make_case(options.case, options.seed, options.count, options.layers,
                               options.factors)
        write_requests(reqs, "requests.hex")
        if options.case in ("neumann", "neumann_spread", "neumann_rate", "mixed_rate"):
            write_modes(reqs, "modes.hex")
        pathlib.Path("requests.json").write_text("\n".join(json.dumps(r) for r in reqs) + "\n")
        pathlib.Path("case.json").write_text(json.dumps(info))
        return 0
    return check(options)


if __name__ == "__main__":
    sys.exit(main())
