#!/usr/bin/env python3
# ============================================================================
# measure_sinr_top.py : first-pass SINR, bit-true against double precision
# ============================================================================
"""Per-layer first-pass SINR of the bit-true model against the double-precision model.

Every draw takes a 64-path Rayleigh channel, white noise of one variance on
every antenna and random QPSK symbols on a band of PRBs. Both models see the
same channel and noise. Two figures are compared per layer: the reported SINR
(sinr_log2 of the completion against 1 / mean(nu) of the exact inverse) and the
measured SINR (error power of the equalized symbols against the sent ones).
"""

import argparse
import json
import multiprocessing
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from zm_ideal import channel as channel_model  # noqa: E402
from zm_ideal import constellation, ibdfe  # noqa: E402
from zm_model import dfe, records, top  # noqa: E402
from zm_model.memory import Memory, SlotInput  # noqa: E402

import gen_top_case  # noqa: E402

TABLE_ADDR = 0x1000_0000
NOISE_ADDR = 0x2000_0000
DB_PER_LOG2 = 10.0 * np.log10(2.0)
LAYER_MEAN_LIMIT_DB = 0.3
WORST_LAYER_LIMIT_DB = 1.0


def draw(seed, build, snr_db, prb_count, granule, symbols, waveform):
    """Reported and measured SINR per layer, bit-true and ideal, for one drawn channel."""
    num_ant, num_layer = top.BUILDS[build]
    rng = np.random.default_rng(seed)
    noise_var = 10.0 ** (-snr_db / 10.0)
    count = 12 * prb_count
    start = 12 * int(rng.integers(0, 273 - prb_count + 1))
    response = channel_model.rayleigh(rng, num_ant, num_layer)[start:start + count]
    held = channel_model.hold_per_granule(response, granule)

    # sent and received symbols
    sent = constellation.modulate(rng.integers(0, 2, (symbols, count, num_layer * 2)),
                                  2).reshape(symbols, count, num_layer)
    spread = np.fft.fft(sent, axis=1, norm="ortho") if waveform else sent
    received = np.einsum("krp,tkp->tkr", held, spread)
    received += np.sqrt(noise_var / 2.0) * (rng.standard_normal(received.shape)
                                            + 1j * rng.standard_normal(received.shape))

    # integer tables and samples
    desc = records.UplinkDescriptor(tag=1, prb_start=0, prb_count=prb_count,
                                    num_layers=num_layer, granule=granule, waveform=waveform,
                                    modulation=(2,) * num_layer, chan_addr=TABLE_ADDR,
                                    noise_addr=NOISE_ADDR)
    job = gen_top_case.Job.__new__(gen_top_case.Job)
    job.desc, job.channel = desc, held
    gains = np.ones(num_ant)
    memory = Memory()
    data, desc.chan_exp = gen_top_case.channel_table(job, gains, gains, num_ant)
    memory.write(TABLE_ADDR, data)
    memory.write_words(NOISE_ADDR, gen_top_case.noise_table(gains, np.full(num_ant, noise_var)))
    value = received * gen_top_case.SAMPLE_SCALE
    peak = np.maximum(np.abs(value.real), np.abs(value.imag))
    peak = peak.reshape(symbols, prb_count, 12, num_ant).max(axis=2)
    exponents = np.zeros(peak.shape, dtype=np.int64)
    for _ in range(15):
        exponents += np.round(peak / 2.0**exponents) > 32767
    scale = 2.0 ** np.repeat(exponents, 12, axis=1)
    samples = np.stack([np.round(value.real / scale), np.round(value.imag / scale)], axis=-1)
    slot = SlotInput(0, np.clip(samples, -32768, 32767).astype(np.int64), exponents)

    # bit-true first pass
    settings = top.Settings(num_ant, num_layer, 0, 2, 0)
    weights = top.job_weights(memory, desc, settings)
    statistics = dfe.job_statistics(desc, weights[3], num_layer)
    error = np.zeros(num_layer)
    for symbol in range(symbols):
        equalized = top.equalized_symbol(desc, weights, statistics, slot, symbol)
        value = (equalized["re"] + 1j * equalized["im"]) / 4096.0
        error += np.mean(np.abs(value - sent[symbol]) ** 2, axis=0)
    true_measured = -10.0 * np.log10(error / symbols)
    true_reported = np.array(statistics["sinr_log2"][:num_layer]) / 256.0 * DB_PER_LOG2

    # double precision on the same channel and noise
    granules = held[::granule]
    noise = np.full(num_ant, noise_var)
    x_inverse = ibdfe.inverse(ibdfe.gram(granules, noise), np.ones(num_layer))
    x_diag = ibdfe.diagonal(x_inverse)
    ideal_reported = -10.0 * np.log10(np.mean(x_diag / (1.0 - x_diag), axis=0))
    x_full = np.repeat(x_inverse, granule, axis=0)
    matched = ibdfe.matched_filter(held, noise, received)
    norm = ibdfe.normalization(x_full, per_re=not waveform)
    ideal = ibdfe.equalize_engine(ibdfe.gram(held, noise), x_full, np.ones(num_layer), matched,
                                  np.zeros_like(matched), norm)
    if waveform:
        ideal = np.fft.ifft(ideal, axis=1, norm="ortho")
    ideal_measured = -10.0 * np.log10(np.mean(np.abs(ideal - sent) ** 2, axis=(0, 1)))
    return {
        "true_reported": true_reported,
        "ideal_reported": ideal_reported,
        "true_measured": true_measured,
        "ideal_measured": ideal_measured,
    }


def summarize(results):
    """Mean over draws per layer, the mean and worst layer difference, and the worst draw."""
    table = {}
    for kind in ("reported", "measured"):
        true = np.mean([r[f"true_{kind}"] for r in results], axis=0)
        ideal = np.mean([r[f"ideal_{kind}"] for r in results], axis=0)
        difference = true - ideal
        per_draw = np.array([r[f"true_{kind}"] - r[f"ideal_{kind}"] for r in results])
        table[kind] = {
            "bit_true_db": true.tolist(),
            "ideal_db": ideal.tolist(),
            "mean_difference_db": float(np.mean(difference)),
            "worst_difference_db": float(difference[np.argmax(np.abs(difference))]),
            "worst_draw_difference_db": float(per_draw.flat[np.argmax(np.abs(per_draw))]),
        }
    return table


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", choices=sorted(top.BUILDS), default="large")
    parser.add_argument("--draws", type=int, default=100)
    parser.add_argument("--snr", type=float, nargs="+", default=[20.0, 30.0])
    parser.add_argument("--prb-count", type=int, default=4)
    parser.add_argument("--granule", type=int, choices=[4, 12], default=4)
    parser.add_argument("--symbols", type=int, default=14)
    parser.add_argument("--waveform", choices=["ofdm", "dfts"], default="ofdm")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--json", help="write the figures to this file")
    args = parser.parse_args()

    waveform = int(args.waveform == "dfts")
    figures = {}
    with multiprocessing.Pool(args.jobs) as pool:
        for snr in args.snr:
            tasks = [(args.seed * 100_000 + index, args.build, snr, args.prb_count, args.granule,
                      args.symbols, waveform) for index in range(args.draws)]
            figures[f"{snr:g}"] = summarize(pool.starmap(draw, tasks))

    print(f"build {args.build}, {args.draws} draws, {args.waveform}, {args.prb_count} PRBs per "
          f"draw, granule {args.granule}, first pass")
    print("model measured: the bit-true model against the double-precision model. The RTL is "
          "not simulated here. Its figures equal these where it is bit-exact to the bit-true "
          "model, which the top-level case tests check")
    for snr, table in figures.items():
        for kind, row in table.items():
            print(f"SNR {snr} dB {kind:8s}: bit-true {np.mean(row['bit_true_db']):7.3f} dB, "
                  f"ideal {np.mean(row['ideal_db']):7.3f} dB, mean difference "
                  f"{row['mean_difference_db']:+.3f} dB, mean of the worst layer "
                  f"{row['worst_difference_db']:+.3f} dB, worst layer of a single draw "
                  f"{row['worst_draw_difference_db']:+.3f} dB")
    if args.json:
        pathlib.Path(args.json).write_text(json.dumps(figures, indent=1) + "\n")

    # Accuracy target per layer
    misses = []
    for snr, table in figures.items():
        for kind, row in table.items():
            if not abs(row["worst_difference_db"]) <= LAYER_MEAN_LIMIT_DB:
                misses.append(f"SNR {snr} dB {kind}: mean of the worst layer "
                              f"{row['worst_difference_db']:+.3f} dB beyond "
                              f"{LAYER_MEAN_LIMIT_DB} dB")
            if not abs(row["worst_draw_difference_db"]) <= WORST_LAYER_LIMIT_DB:
                misses.append(f"SNR {snr} dB {kind}: worst layer of a draw "
                              f"{row['worst_draw_difference_db']:+.3f} dB beyond "
                              f"{WORST_LAYER_LIMIT_DB} dB")
    for miss in misses:
        print(f"MISS {miss}")
    if misses:
        return 1
    print(f"every layer's mean within {LAYER_MEAN_LIMIT_DB} dB and every layer of every draw "
          f"within {WORST_LAYER_LIMIT_DB} dB at every SNR")
    return 0


if __name__ == "__main__":
    sys.exit(main())
