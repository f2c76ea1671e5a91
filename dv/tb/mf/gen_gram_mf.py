#!/usr/bin/env python3
# ============================================================================
# gen_gram_mf.py : vectors for zm_gram feeding zm_mf through the store
# ============================================================================
"""Write gram_req.hex, rows.hex, mf_req.hex, slot.txt, exp.txt, tb_config.txt
and jobs.json with jobs.npz for one run of tb_gram_mf."""

import argparse
import json
import os
import sys

import numpy as np

from slot_views import beat_address, exp_address

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.environ["ZM_ROOT"], "dv", "tb", "gram"))
sys.path.insert(0, os.path.join(os.environ["ZM_ROOT"], "dv", "tb", "mf"))
from gen_gram import pack_noise, pack_request, pack_row  # noqa: E402
from gen_mf import pack_cplx  # noqa: E402


def pack_mf_request(job, symbol):
    value = job["granule"]
    value = (value << 9) | job["prb_count"]
    value = (value << 9) | job["prb_start"]
    value = (value << 14) | 0x3FFF
    value = (value << 4) | symbol
    value = (value << 1) | job["buffer"]
    value = (value << 8) | job["tag"]
    return f"{value:016x}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ant", type=int, default=64)
    parser.add_argument("--layers", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", default="pair")
    options = parser.parse_args()
    rng = np.random.default_rng(options.seed)
    ant, top = options.ant, options.layers

    if options.case == "pair":
        specs = [(0, 0, 2, 4, top, (0, 3)), (1, 6, 3, 12, max(1, top // 2), (1,))]
    elif options.case == "slot":
        specs = [(0, 0, 10, 4, top, (2,)), (0, 10, 10, 12, max(1, top // 2), (2,))]
    else:
        parser.error(f"unknown case {options.case}")
    gram_requests, rows, mf_requests, slot, exps, arrays, meta = [], [], [], {}, {}, {}, []
    writes = 0
    for tag, (buffer, prb_start, prb_count, granule, layers, symbols) in enumerate(specs):
        granules = prb_count * 12 // granule
        job = {"tag": tag, "buffer": buffer, "prb_start": prb_start, "prb_count": prb_count,
               "granule": granule, "granule_size": granule, "num_layers": layers,
               "num_granules": granules, "first_granule": 3 * prb_start,
               "chan_exp": int(rng.integers(-2, 4)),
               "symbols": list(symbols)}
        mant = rng.integers(0x8002, 0x10000, ant)
        exp = 20 + rng.integers(-3, 4, ant)
        h = rng.normal(0, 2 ** 12.5, (granules, ant, 16)) + 1j * rng.normal(0, 2 ** 12.5, (granules, ant, 16))
        h = np.clip(np.round(h.real), -32768, 32767) + 1j * np.clip(np.round(h.imag), -32768, 32767)
        gram_requests.append(pack_request(job))
        for beat in range(ant // 16):
            rows.append(pack_noise(mant, exp, 16 * beat, 0))
        for k in range(granules):
            for a in range(ant):
                rows.append(pack_row(h[k, a], 0))
        for symbol in symbols:
            mf_requests.append(pack_mf_request(job, symbol))
            count = prb_count * 12
            y = rng.normal(0, 2 ** 13, (count, ant)) + 1j * rng.normal(0, 2 ** 13, (count, ant))
            y = np.clip(np.round(y.real), -32768, 32767) + 1j * np.clip(np.round(y.imag), -32768, 32767)
            e = rng.integers(0, 16, (prb_count, ant))
            for i in range(count):
                for g in range(ant // 16):
                    slot[beat_address(buffer, symbol, prb_start * 12 + i, g)] = \
                        pack_cplx(y[i, 16 * g:16 * g + 16])
            for p in range(prb_count):
                exps[exp_address(buffer, symbol, prb_start + p)] = \
                    sum(int(e[p, a]) << (4 * a) for a in range(ant))
            arrays[f"y{tag}_{symbol}"] = y
            arrays[f"e{tag}_{symbol}"] = e
            writes += count
        arrays[f"h{tag}"] = h
        arrays[f"mant{tag}"] = mant
        arrays[f"exp{tag}"] = exp
        meta.append(job)

    for name, lines in (("gram_req.hex", gram_requests), ("rows.hex", rows), ("mf_req.hex", mf_requests)):
        with open(name, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    for name, table, digits in (("slot.txt", slot, 128), ("exp.txt", exps, ant)):
        with open(name, "w") as handle:
            for addr in sorted(table):
                handle.write(f"{addr} {table[addr]:0{digits}x}\n")
    with open("tb_config.txt", "w") as handle:
        handle.write(f"gram_req {len(gram_requests)}\nrows {len(rows)}\n"
                     f"mf_req {len(mf_requests)}\nwrites {writes}\n")
    np.savez("jobs.npz", **arrays)
    with open("jobs.json", "w") as handle:
        json.dump({"ant": ant, "layers": top, "jobs": meta}, handle)


if __name__ == "__main__":
    main()
