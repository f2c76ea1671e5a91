# ============================================================================
# dfe_fb_gen.py : zm_dfe feedback-pass vectors and expected outputs
# ============================================================================
"""Feedback part of a zm_dfe unit test, called by dfe_gen.py.

The jobs of one slot run passes 1 to P. Pass 1 reloads each granule's Gram,
every pass inverts S G S + I in double precision with the pass's layer scales,
and the expected stats records and blocks come from the bit-true feedback
functions of zm_model.dfe.
"""

import pathlib
import sys
import types

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import dfe_ref as dfe  # noqa: E402
from zm_model import dfe as model  # noqa: E402

CLIENT_FEEDBACK = 0
DL_CLIENT = 2
SCALE_ONE = 0x8000
SCALE_LOW = 512


def add_arguments(parser):
    parser.add_argument("--fb-passes", type=int, default=0, help="feedback passes, 0 for none")
    parser.add_argument("--fb-jobs", type=int, default=2)
    parser.add_argument("--fb-min-prb", type=int, default=1)
    parser.add_argument("--fb-max-prb", type=int, default=4)
    parser.add_argument("--fb-symbols", type=int, default=2)
    parser.add_argument("--fb-erasure", type=int, default=10)
    parser.add_argument("--fb-waveform", type=int, default=-1)
    parser.add_argument("--fb-granule", type=int, default=0)
    parser.add_argument("--fb-buffer", type=int, default=1)
    parser.add_argument("--fb-scale", choices=("random", "low", "one"), default="random",
                        help="layer scales: random, all 512 (rho near 1) or all 1.0")


def smooth(count):
    for factor in (2, 3, 5):
        while count % factor == 0:
            count //= factor
    return count == 1


def pass_scales(args, rng, active):
    """s_p of one pass, 1.0 at and above the layer count."""
    scales = [SCALE_ONE] * dfe.MAX_LAYER
    for p in range(active):
        if args.fb_scale == "low":
            scales[p] = SCALE_LOW
        elif args.fb_scale == "one":
            scales[p] = SCALE_ONE
        else:
            scales[p] = int(rng.choice([SCALE_LOW, SCALE_ONE, int(rng.integers(SCALE_LOW, SCALE_ONE))]))
    return scales


def request_words(layers, tag, num_layers, exp, entries, scales):
    rows = []
    for p in range(layers):
        row = [0] * dfe.MAX_LAYER
        for q in range(p, layers):
            re, im = entries[(p, q)]
            row[q] = dfe.cplx(re, 0 if q == p else im)
        rows.append(dfe.pack_inv_req(tag, num_layers, exp, scales, row))
    return rows


def soft_value(rng, active_lane):
    if not active_lane:
        return int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768))
    level = int(rng.choice([-1, 1])) * 2896
    return (level + int(rng.integers(-600, 600)),
            int(rng.choice([-1, 1])) * 2896 + int(rng.integers(-600, 600)))


def generate(args, rng, layers, mf_mem, mf_words, write, quantize_x):
    """Writes the feedback images and expected files and returns the settings."""
    names = ("fbjobs.hex", "fbgrams.hex", "fbresults.hex", "fbcmds.hex")
    expected = {name: [] for name in ("req", "stats", "done", "dft", "demap", "softdone")}
    records, gram_words, resp_words, cmd_words = [], [], [], []
    soft_words = {}
    settings = {f"fb_job_gate{p}": 0 for p in range(1, 4)}
    settings.update({f"fb_cmd_gate{p}": 0 for p in range(1, 4)})
    passes = args.fb_passes
    antennas = 4 * layers
    entry_per_beat = layers // 2
    buffer = args.fb_buffer
    jobs = []
    next_prb = 0

    # Jobs and Grams of the slot
    for _ in range(args.fb_jobs if passes else 0):
        waveform = int(rng.integers(0, 2)) if args.fb_waveform < 0 else args.fb_waveform
        counts = list(range(args.fb_min_prb, args.fb_max_prb + 1))
        if waveform == dfe.WAVE_DFTS:
            counts = [c for c in counts if smooth(c)] or [args.fb_min_prb]
        prb_count = int(rng.choice(counts))
        job = {
            "tag": int(rng.integers(0, 256)), "buffer": buffer, "waveform": waveform,
            "num_layers": int(rng.choice([1, max(1, layers // 2), layers, layers - 1])),
            "granule": int(rng.choice([4, 12])) if args.fb_granule == 0 else args.fb_granule,
            "prb_start": next_prb, "prb_count": prb_count,
            "inv_mode": 0, "neumann_factors": 0,
        }
        next_prb += prb_count + int(rng.integers(0, 3))
        active = dfe.clamp_layers(job["num_layers"], layers)
        job["active"] = active
        job["symbols"] = sorted(int(s) for s in rng.choice(14, size=args.fb_symbols, replace=False))
        job["granules"] = []
        granule_tags = job["granule"] == 12 and rng.random() < 0.5
        for position, unit in enumerate(dfe.granule_units(job)):
            h = (rng.standard_normal((antennas, active)) +
                 1j * rng.standard_normal((antennas, active))) * np.sqrt(10.0)
            gram = h.conj().T @ h
            scale_exp = int(np.ceil(np.log2(np.max(np.abs(gram)) + 1))) + 1
            entries = {}
            for p, q in dfe.upper_positions(layers):
                if p < active and q < active:
                    value = gram[p, q] * 2.0 ** (15 - scale_exp)
                    entries[(p, q)] = (int(np.clip(np.round(value.real), -32768, 32767)),
                                       int(np.clip(np.round(value.imag), -32768, 32767)))
                else:
                    entries[(p, q)] = (0, 0)
            job["granules"].append({
                "unit": unit, "h": h, "exp": scale_exp, "entries": entries,
                "tag_granule": job["prb_start"] + position if granule_tags else unit})
        jobs.append(job)

    # Passes: records, Grams, requests, results and stats
    for pass_number in range(1, passes + 1):
        for job in jobs:
            active = job["active"]
            scales = pass_scales(args, rng, active)
            job["scales"] = scales
            record = dict(job, **{"pass": pass_number, "layer_scale": scales})
            records.append(dfe.pack_weight_job(record))
            job["inverses"] = []
            job["requests"] = []
            singular_total = residual_total = 0
            for granule in job["granules"]:
                entries = granule["entries"]
                if pass_number == 1:
                    tag = {"num_layers": job["num_layers"], "buffer": buffer,
                           "granule": granule["tag_granule"], "job_tag": job["tag"],
                           "client": CLIENT_FEEDBACK}
                    order = dfe.upper_positions(layers)
                    if rng.random() < 0.15:
                        tag_dl = dict(tag, client=DL_CLIENT)
                        for beat in range(len(order) // entry_per_beat):
                            gram_words.append(dfe.pack_gram_beat(
                                tag_dl, 3, beat, [int(rng.integers(0, 1 << 32)) for _ in range(8)]))
                    for beat in range(len(order) // entry_per_beat):
                        values = [0] * 8
                        for i in range(entry_per_beat):
                            p, q = order[beat * entry_per_beat + i]
                            re, im = entries[(p, q)]
                            values[i] = dfe.cplx(re, im if p != q else int(rng.integers(-5, 5)))
                        gram_words.append(dfe.pack_gram_beat(tag, granule["exp"], beat, values))
                    inv_tag = dfe.pack_inv_tag(CLIENT_FEEDBACK, job["tag"], granule["tag_granule"],
                                               buffer)
                else:
                    inv_tag = dfe.pack_inv_tag(CLIENT_FEEDBACK, job["tag"], granule["unit"], buffer)
                expected["req"] += request_words(layers, inv_tag, job["num_layers"], granule["exp"],
                                                 entries, scales)

                # Inverse of S G S + I of the Gram as sent
                g = np.zeros((active, active), dtype=complex)
                for p in range(active):
                    for q in range(p, active):
                        re, im = entries[(p, q)]
                        value = complex(re, 0 if p == q else im) * 2.0 ** (granule["exp"] - 15)
                        g[p, q] = value
                        g[q, p] = np.conj(value)
                s = np.diag([scales[p] / 2.0 ** 15 for p in range(active)])
                x_matrix = np.linalg.inv(s @ g @ s + np.eye(active))
                rows = quantize_x(x_matrix, active, layers)
                singular = int(rng.integers(0, 3)) if rng.random() < 0.2 else 0
                ill = int(rng.random() < 0.2)
                singular_total += singular
                residual_total += ill
                residual = (0x8000 + int(rng.integers(0, 0x7FFF)), -3)
                result_tag = dfe.pack_inv_tag(CLIENT_FEEDBACK, job["tag"], granule["tag_granule"]
                                              if pass_number == 1 else granule["unit"], buffer)
                for row in reversed(rows):
                    resp_words.append(dfe.pack_inv_resp(
                        result_tag, row["p"], row["row_exp"], row["diag"], singular, ill, residual,
                        [dfe.cplx(re, im) for re, im in row["x_row"]]))
                job["inverses"].append({
                    "diag": [rows[p]["diag"] for p in range(layers)],
                    "row_exp": [rows[p]["row_exp"] for p in range(layers)],
                    "x": [[rows[p]["x_row"][q] for q in range(layers)] for p in range(layers)],
                    "singular_count": singular, "ill_conditioned": ill, "fallback": 0})
                job["requests"].append({
                    "gram": [[entries.get((p, q), (0, 0)) for q in range(layers)]
                             for p in range(layers)],
                    "gram_exp": granule["exp"]})
            desc = types.SimpleNamespace(num_layers=job["num_layers"], waveform=job["waveform"],
                                         granule=job["granule"])
            job["stats"] = model.feedback_statistics(desc, job["inverses"], job["requests"],
                                                    scales, layers)
            stats = job["stats"]
            pad = [0] * (dfe.MAX_LAYER - layers)
            expected["stats"].append(dfe.pack_stats(
                job["tag"], buffer, pass_number, stats["singular_count"], stats["residual_count"],
                stats["kappa"] + pad, stats["gamma"] + pad, stats["sinr_log2"] + pad))

        # Commands of the pass
        settings[f"fb_cmd_gate{pass_number}"] = len(jobs) * pass_number
        settings[f"fb_job_gate{pass_number}"] = len(cmd_words)
        for job in jobs:
            active = job["active"]
            desc = types.SimpleNamespace(num_layers=job["num_layers"], waveform=job["waveform"],
                                         granule=job["granule"])
            for symbol in job["symbols"]:
                cmd = {
                    "tag": job["tag"], "buffer": buffer, "symbol": symbol, "pass": pass_number,
                    "final_pass": int(pass_number == passes),
                    "erasure": int(rng.integers(0, 100) < args.fb_erasure),
                    "waveform": job["waveform"], "num_layers": job["num_layers"],
                    "granule": job["granule"], "prb_start": job["prb_start"],
                    "prb_count": job["prb_count"],
                    "modulation": [int(rng.choice([2, 4, 6, 8])) for _ in range(dfe.MAX_LAYER)],
                }
                cmd_words.append(dfe.pack_eq_cmd(cmd))
                expected["done"].append(dfe.pack_done(cmd))
                if not cmd["final_pass"]:
                    expected["softdone"].append(dfe.pack_done(cmd))
                count = 12 * job["prb_count"]
                if cmd["erasure"]:
                    for p in range(active):
                        block = dfe.pack_block(cmd, p)
                        expected["demap"] += [(dfe.pack_sym_beat([(0, 0)] * 4, (0, 0), block),
                                               t == count // 4 - 1) for t in range(count // 4)]
                    continue
                first = 12 * job["prb_start"]
                m_re = np.zeros((count, layers), dtype=np.int64)
                m_im = np.zeros_like(m_re)
                b_re = np.zeros_like(m_re)
                b_im = np.zeros_like(m_re)
                exp_mf = np.zeros(count, dtype=np.int64)
                for n in range(count):
                    k = first + n
                    address = (buffer << 16) | (symbol << 12) | k
                    key = (buffer, symbol, k)
                    if key not in mf_mem:
                        granule = job["granules"][n // (12 if job["granule"] == 12 else 4)]
                        h = granule["h"]
                        x = (rng.choice([-1, 1], active) + 1j * rng.choice([-1, 1], active)) / np.sqrt(2)
                        noise = (rng.standard_normal(antennas) +
                                 1j * rng.standard_normal(antennas)) / np.sqrt(2)
                        mf = h.conj().T @ (h @ x + noise)
                        peak = max(np.max(np.abs(mf.real)), np.max(np.abs(mf.imag)))
                        mf_exp = int(np.floor(np.log2(peak))) + 1
                        values = []
                        for q in range(layers):
                            if q < active:
                                value = mf[q] * 2.0 ** (15 - mf_exp)
                                values.append((int(np.clip(np.round(value.real), -32768, 32767)),
                                               int(np.clip(np.round(value.imag), -32768, 32767))))
                            else:
                                values.append((int(rng.integers(-32768, 32768)),
                                               int(rng.integers(-32768, 32768))))
                        mf_mem[key] = (mf_exp, values)
                        mf_words[address] = dfe.pack_mf_word(
                            mf_exp, values + [(0, 0)] * (dfe.MAX_LAYER - layers))
                    mf_exp, values = mf_mem[key]
                    exp_mf[n] = mf_exp
                    soft = [soft_value(rng, q < active) for q in range(layers)]
                    for q in range(layers):
                        m_re[n, q], m_im[n, q] = values[q]
                        b_re[n, q], b_im[n, q] = soft[q]
                    soft_words[(pass_number << 17) | address] = dfe.array(
                        [dfe.cplx(re, im) for re, im in soft] + [0] * (dfe.MAX_LAYER - layers), 32)
                out = model.feedback_equalize(desc, job["inverses"], job["requests"], job["stats"],
                                              job["scales"], m_re, m_im, exp_mf, b_re, b_im)
                dfts = job["waveform"] == dfe.WAVE_DFTS
                for p in range(active):
                    block = dfe.pack_block(cmd, p)
                    beats = []
                    for t in range(count // 4):
                        group = [(int(out["re"][4 * t + i, p]), int(out["im"][4 * t + i, p]))
                                 for i in range(4)]
                        source = 0 if dfts else 4 * t
                        weight = (int(out["weight_mant"][source, p]),
                                  int(out["weight_exp"][source, p]))
                        if dfts:
                            expected["dft"].append((dfe.pack_dft_beat(group, block),
                                                    t == count // 4 - 1))
                        beats.append((dfe.pack_sym_beat(group, weight, block), t == count // 4 - 1))
                    expected["demap"] += beats

    write(names[0], records)
    write(names[1], gram_words)
    write(names[2], resp_words)
    write(names[3], cmd_words)
    pathlib.Path("soft.hex").write_text(
        "".join(f"{key} {word:x}\n" for key, word in soft_words.items()))
    last_req = [(word, (i % layers) == layers - 1) for i, word in enumerate(expected["req"])]
    pathlib.Path("exp_fbreq.txt").write_text("".join(f"{int(l)} {w:x}\n" for w, l in last_req))
    pathlib.Path("exp_fbstats.txt").write_text("".join(f"1 {w:x}\n" for w in expected["stats"]))
    pathlib.Path("exp_fbdone.txt").write_text("".join(f"1 {w:x}\n" for w in expected["done"]))
    pathlib.Path("exp_softdone.txt").write_text(
        "".join(f"1 {w:x}\n" for w in expected["softdone"]))
    for stream in ("dft", "demap"):
        pathlib.Path(f"exp_fb{stream}.txt").write_text(
            "".join(f"{int(l)} {w:x}\n" for w, l in expected[stream]))
    settings.update({
        "fb_jobs": len(records), "fb_grams": len(gram_words), "fb_results": len(resp_words),
        "fb_cmds": len(cmd_words), "fb_reqs": len(expected["req"]),
        "fb_stats": len(expected["stats"]), "fb_dones": len(expected["done"]),
        "fb_dfts": len(expected["dft"]), "fb_demaps": len(expected["demap"]),
        "soft_dones": len(expected["softdone"]),
    })
    return settings
