#!/usr/bin/env python3
# ============================================================================
# dfe_gen.py : zm_dfe test vectors and expected outputs
# ============================================================================
"""Write the input files, the testbench settings and the expected outputs of one
zm_dfe unit test into the current folder.

The channels are drawn per granule, X is the double-precision inverse of
G + I put into zm_inv's result format, and mf is H^H y of the same channel, so
the equalized samples sit near the transmitted constellation.
"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import dfe_ref as dfe  # noqa: E402
import dfe_fb_gen  # noqa: E402
from zm_model import dft as dft_model  # noqa: E402

DL_CLIENT = 2


def quantize_x(x_matrix, active, layers):
    """X in zm_inv's result format: rows of (row_exp, diag, x_row)."""
    exps = [0] * layers
    for p in range(active):
        diag = float(np.real(x_matrix[p, p]))
        exps[p] = int(np.floor(np.log2(diag) / 2)) + 1
    rows = []
    for p in range(layers):
        x_row = [(0, 0)] * dfe.MAX_LAYER
        diag = (0, 0)
        if p < active:
            for q in range(p, active):
                scale = 2.0 ** (15 - exps[p] - exps[q])
                value = x_matrix[p, q] * scale
                re = int(np.clip(np.round(value.real), -32767, 32767))
                im = 0 if q == p else int(np.clip(np.round(value.imag), -32767, 32767))
                x_row[q] = (re, im)
            x_pp = x_row[p][0]
            if x_pp >= 1 << 14:
                diag = (2 * x_pp, 2 * exps[p] - 1)
            else:
                diag = (4 * x_pp, 2 * exps[p] - 2)
        rows.append({"p": p, "row_exp": exps[p], "diag": diag, "x_row": x_row})
    return rows


def smooth(count):
    for factor in (2, 3, 5):
        while count % factor == 0:
            count //= factor
    return count == 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--layers", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--max-prb", type=int, default=4)
    parser.add_argument("--min-prb", type=int, default=1)
    parser.add_argument("--snr-db", type=float, default=20.0)
    parser.add_argument("--erasure", type=int, default=15, help="percent of erasure commands")
    parser.add_argument("--gap", type=int, default=20, help="percent of idle input cycles")
    parser.add_argument("--stall", type=int, default=30, help="percent of output stalls")
    parser.add_argument("--gnt-stall", type=int, default=30, help="percent of denied grants")
    parser.add_argument("--mf-latency", type=int, default=2)
    parser.add_argument("--reset-at", type=int, default=0, help="cycle of a reset, 0 for none")
    parser.add_argument("--symbols", type=int, default=2, help="commands per job")
    parser.add_argument("--granule", type=int, default=0, help="4 or 12, 0 for random")
    parser.add_argument("--waveform", type=int, default=-1, help="0 OFDM, 1 DFT-spread")
    parser.add_argument("--prb-start", type=int, default=0, help="first PRB of each buffer")
    parser.add_argument("--prb-tags", action="store_true",
                        help="count the tag index of granule-12 jobs in granules")
    parser.add_argument("--dft", action="store_true",
                        help="expect zm_dft's IDFT instead of an echo between dft_in and dft_out")
    dfe_fb_gen.add_arguments(parser)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    layers = args.layers
    antennas = 4 * layers
    entry_per_beat = layers // 2
    model = dfe.DfeModel(layers)

    jobs, gram_words, resp_words, cmd_words = [], [], [], []
    exp_req, exp_stats, exp_done, exp_dft, exp_demap = [], [], [], [], []
    mf_mem = {}
    mf_words = {}
    channels = {}
    next_prb = {0: args.prb_start, 1: args.prb_start}

    # Jobs, Grams and inverses
    for index in range(args.jobs):
        buffer = int(rng.integers(0, 2))
        waveform = int(rng.integers(0, 2)) if args.waveform < 0 else args.waveform
        counts = list(range(args.min_prb, args.max_prb + 1))
        if waveform == dfe.WAVE_DFTS:
            # DFT-spread blocks need one of zm_dft's sizes
            counts = [c for c in counts if smooth(c)] or [args.min_prb]
        prb_count = int(rng.choice(counts))
        job = {
            "tag": int(rng.integers(0, 256)),
            "buffer": buffer,
            "pass": 0,
            "waveform": waveform,
            "num_layers": int(rng.choice([1, max(1, layers // 2), layers, layers - 1])),
            "granule": int(rng.choice([4, 12])) if args.granule == 0 else args.granule,
            "prb_start": next_prb[buffer],
            "prb_count": prb_count,
            "layer_scale": [0x8000] * dfe.MAX_LAYER,
        }
        next_prb[buffer] += prb_count + int(rng.integers(0, 3))
        jobs.append(job)
        active = dfe.clamp_layers(job["num_layers"], layers)
        result_rows = []
        # Granule-12 jobs sometimes count the tag index in granules, as zm_mf's
        # channel store does, which the unit must not depend on
        granule_tags = job["granule"] == 12 and (args.prb_tags or rng.random() < 0.5)
        for position, unit in enumerate(dfe.granule_units(job)):
            tag_granule = job["prb_start"] + position if granule_tags else unit
            snr = 10 ** (args.snr_db / 10)
            h = (rng.standard_normal((antennas, active)) +
                 1j * rng.standard_normal((antennas, active))) * np.sqrt(snr / 2)
            if active > 2 and rng.random() < 0.2:
                h[:, 1] = h[:, 0]
            channels[(buffer, unit)] = h
            gram = h.conj().T @ h
            scale_exp = int(np.ceil(np.log2(np.max(np.abs(gram)) + 1))) + 1
            entries = {}
            tag = {"num_layers": job["num_layers"], "buffer": buffer, "granule": tag_granule,
                   "job_tag": job["tag"], "client": dfe.CLIENT_FIRSTPASS}
            for p, q in dfe.upper_positions(layers):
                if p < active and q < active:
                    value = gram[p, q] * 2.0 ** (15 - scale_exp)
                    entries[(p, q)] = (int(np.clip(np.round(value.real), -32768, 32767)),
                                       int(np.clip(np.round(value.imag), -32768, 32767)))
                else:
                    entries[(p, q)] = (0, 0)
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
                gram_words.append(dfe.pack_gram_beat(tag, scale_exp, beat, values))
            exp_req += dfe.request_rows(layers, tag, scale_exp, entries, job["layer_scale"])

            m_active = gram + np.eye(active)
            x_matrix = np.linalg.inv(m_active)
            rows = quantize_x(x_matrix, active, layers)
            singular = int(rng.integers(0, 3)) if rng.random() < 0.2 else 0
            ill = int(rng.random() < 0.2)
            residual = (0x8000 + int(rng.integers(0, 0x7FFF)), -3)
            inv_tag = dfe.pack_inv_tag(dfe.CLIENT_FIRSTPASS, job["tag"], tag_granule, buffer)
            if rng.random() < 0.15:
                for p in reversed(range(layers)):
                    resp_words.append(dfe.pack_inv_resp(
                        dfe.pack_inv_tag(DL_CLIENT, 0, 0, 0), p, 0, (0x8000, 0), 0, 0,
                        (0, 0), [dfe.cplx(1, 1)] * 16))
            ordered = list(reversed(rows))
            for row in ordered:
                row["singular"] = singular
                row["ill"] = ill
                resp_words.append(dfe.pack_inv_resp(
                    inv_tag, row["p"], row["row_exp"], row["diag"], singular, ill, residual,
                    [dfe.cplx(re, im) for re, im in row["x_row"]]))
            result_rows.append(ordered)
        stats, gamma = model.results(job, result_rows)
        exp_stats.append(stats)

    # Commands
    for job in jobs:
        symbols = sorted(rng.choice(14, size=args.symbols, replace=False))
        active = dfe.clamp_layers(job["num_layers"], layers)
        for symbol in symbols:
            cmd = {
                "tag": job["tag"], "buffer": job["buffer"], "symbol": int(symbol), "pass": 0,
                "final_pass": 1, "erasure": int(rng.integers(0, 100) < args.erasure),
                "waveform": job["waveform"], "num_layers": job["num_layers"],
                "granule": job["granule"], "prb_start": job["prb_start"],
                "prb_count": job["prb_count"],
                "modulation": [int(rng.choice([2, 4, 6, 8])) for _ in range(dfe.MAX_LAYER)],
            }
            if not cmd["erasure"]:
                first = 12 * job["prb_start"]
                for k in range(first, first + 12 * job["prb_count"]):
                    unit = 3 * (k // 12) if job["granule"] == 12 else k // 4
                    h = channels[(job["buffer"], unit)]
                    s = (rng.choice([-1, 1], active) + 1j * rng.choice([-1, 1], active)) / np.sqrt(2)
                    noise = (rng.standard_normal(antennas) + 1j * rng.standard_normal(antennas)) / np.sqrt(2)
                    mf = h.conj().T @ (h @ s + noise)
                    peak = max(np.max(np.abs(mf.real)), np.max(np.abs(mf.imag)))
                    mf_exp = int(np.floor(np.log2(peak))) + 1
                    values = []
                    for q in range(layers):
                        if q < active:
                            value = mf[q] * 2.0 ** (15 - mf_exp)
                            values.append((int(np.clip(np.round(value.real), -32768, 32767)),
                                           int(np.clip(np.round(value.imag), -32768, 32767))))
                        else:
                            # Lanes above the layer count must be ignored
                            values.append((int(rng.integers(-32768, 32768)),
                                           int(rng.integers(-32768, 32768))))
                    mf_mem[(job["buffer"], int(symbol), k)] = (mf_exp, values)
                    address = (job["buffer"] << 16) | (int(symbol) << 12) | k
                    mf_words[address] = dfe.pack_mf_word(
                        mf_exp, values + [(0, 0)] * (dfe.MAX_LAYER - layers))
            cmd_words.append(dfe.pack_eq_cmd(cmd))
            done, blocks = model.command(cmd, mf_mem)
            exp_done.append(done)
            for block in blocks:
                exp_dft += [(beat, i == len(block["dft"]) - 1) for i, beat in enumerate(block["dft"])]
                if args.dft and block["route"] == "dft":
                    re, im = dft_model.dft([v[0] for v in block["samples"]],
                                           [v[1] for v in block["samples"]], inverse=True)
                    block["demap"] = [dfe.pack_sym_beat(list(zip(re[4 * t:4 * t + 4],
                                                                 im[4 * t:4 * t + 4])),
                                                        block["weight"], block["block"])
                                      for t in range(len(re) // 4)]
                exp_demap += [(beat, i == len(block["demap"]) - 1)
                              for i, beat in enumerate(block["demap"])]

    # Files
    def write(name, words):
        pathlib.Path(name).write_text("".join(f"{word:x}\n" for word in words))

    write("jobs.hex", [dfe.pack_weight_job(job) for job in jobs])
    write("grams.hex", gram_words)
    write("results.hex", resp_words)
    write("cmds.hex", cmd_words)
    last_req = [(word, (i % layers) == layers - 1) for i, word in enumerate(exp_req)]
    pathlib.Path("exp_req.txt").write_text("".join(f"{int(l)} {w:x}\n" for w, l in last_req))
    pathlib.Path("exp_stats.txt").write_text("".join(f"1 {w:x}\n" for w in exp_stats))
    pathlib.Path("exp_done.txt").write_text("".join(f"1 {w:x}\n" for w in exp_done))
    pathlib.Path("exp_dft.txt").write_text("".join(f"{int(l)} {w:x}\n" for w, l in exp_dft))
    pathlib.Path("exp_demap.txt").write_text("".join(f"{int(l)} {w:x}\n" for w, l in exp_demap))
    fb_settings = dfe_fb_gen.generate(args, rng, layers, mf_mem, mf_words, write,
                                       quantize_x)
    settings = {
        "jobs": len(jobs), "grams": len(gram_words), "results": len(resp_words),
        "cmds": len(cmd_words), "reqs": len(exp_req), "stats": len(exp_stats),
        "dones": len(exp_done), "dfts": len(exp_dft), "demaps": len(exp_demap),
        "gap": args.gap, "stall": args.stall, "gnt_stall": args.gnt_stall,
        "mf_latency": args.mf_latency, "max_cycles": 200000 + 40 * len(exp_demap),
        "reset_at": args.reset_at,
    }
    settings.update(fb_settings)
    settings["max_cycles"] += 40 * fb_settings["fb_demaps"] + 200 * fb_settings["fb_reqs"]
    pathlib.Path("mf.hex").write_text(
        "".join(f"{address} {word:x}\n" for address, word in mf_words.items()))
    pathlib.Path("tb_config.txt").write_text("".join(f"{k} {v}\n" for k, v in settings.items()))


if __name__ == "__main__":
    main()
