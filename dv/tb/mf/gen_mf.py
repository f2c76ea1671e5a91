#!/usr/bin/env python3
# ============================================================================
# gen_mf.py : zm_mf test vectors and testbench settings
# ============================================================================
"""Write the requests, slot store samples, exponents and channel store words
of one zm_mf test: req.hex, slot.txt, exp.txt, chan.txt, tb_config.txt and
jobs.json with jobs.npz for check_mf.py."""

import argparse
import json

import numpy as np

from slot_views import beat_address, exp_address

GRANULES = 819


def pack_request(job, symbol):
    value = job["chan_exp"] & 0xFF
    value = (value << 4) | job["granule"]
    value = (value << 9) | job["prb_count"]
    value = (value << 9) | job["prb_start"]
    value = (value << 14) | job["mask"]
    value = (value << 4) | symbol
    value = (value << 1) | job["buffer"]
    value = (value << 8) | job["tag"]
    return f"{value:016x}"


def pack_cplx(values):
    word = 0
    for index, value in enumerate(values):
        word |= ((int(value.imag) & 0xFFFF) << 16 | (int(value.real) & 0xFFFF)) << (32 * index)
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--ant", type=int, default=64)
    parser.add_argument("--layers", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--stall", type=int, default=20)
    parser.add_argument("--granule", type=int, choices=(4, 12), default=4)
    options = parser.parse_args()
    rng = np.random.default_rng(options.seed)
    ant, top = options.ant, options.layers

    jobs = []
    settings = {"req_gap": 10, "gnt_stall": options.stall, "done_stall": options.stall}
    if options.case == "random":
        specs = [(0, 5, 4, 4, 0b10100000000101, (0, 2, 5)), (1, 40, 3, 12, 0x3FFF, (1, 2)),
                 (0, 100, 2, 4, 0x0004, (2, 3)), (1, 200, 1, 12, 0x3FFF, (13,))]
    elif options.case == "special":
        specs = [(0, 0, 3, 4, 0x3FFF, (0, 13)), (1, 272, 1, 12, 0x3FFF, (7,))]
    elif options.case == "perf":
        specs = [(0, 10, 40, 4, 0x3FFF, (3,))]
        settings.update(req_gap=0, gnt_stall=0, done_stall=0)
    elif options.case == "rate":
        # The PRBs of one slot in two jobs over two symbols, as the top level runs them
        specs = [(0, 0, 270, options.granule, 0x3FFF, (0, 1)),
                 (0, 270, 3, options.granule, 0x3FFF, (0, 1))]
        settings.update(req_gap=0, gnt_stall=0, done_stall=0)
    elif options.case == "reset":
        specs = [(0, 0, 6, 4, 0x3FFF, (1,)), (1, 30, 3, 12, 0x3FFF, (2, 4))]
        settings["reset_at"] = 150
        settings["restart_req"] = 1
    else:
        parser.error(f"unknown case {options.case}")

    slot, exps, chan = {}, {}, {}
    requests, arrays, meta = [], {}, []
    tag = 0
    for buffer, prb_start, prb_count, granule, mask, symbols in specs:
        layers = top if tag % 2 == 0 else max(1, top // 2)
        job = {"tag": tag, "buffer": buffer, "prb_start": prb_start, "prb_count": prb_count,
               "granule": granule, "mask": mask, "chan_exp": int(rng.integers(-20, -5)),
               "symbols": list(symbols), "layers": layers}
        tag += 1
        count = prb_count * 12 // granule
        # Slot granules count four subcarriers from subcarrier 0
        slot_granules = [3 * prb_start + k if granule == 4 else 3 * (prb_start + k)
                         for k in range(count)]
        c = (rng.normal(0, 2 ** 12.5, (count, ant, 16)) + 1j * rng.normal(0, 2 ** 12.5, (count, ant, 16)))
        c = np.clip(np.round(c.real), -32768, 32767) + 1j * np.clip(np.round(c.imag), -32768, 32767)
        c[:, :, layers:] = 0
        c[:, :, top:] = 0
        if options.case == "special":
            c[:, 2, :layers] = -32768 - 32768j
            c[:, 3, :] = 0
        for k in range(count):
            for word in range(ant // 4):
                chan[(buffer * GRANULES + slot_granules[k]) * (ant // 4) + word] = \
                    sum(pack_cplx(c[k, 4 * word + r]) << (512 * r) for r in range(4))
        arrays[f"c{job['tag']}"] = c
        for symbol in symbols:
            requests.append(pack_request(job, symbol))
            sc = np.arange(prb_start * 12, (prb_start + prb_count) * 12)
            y = rng.normal(0, 2 ** 13, (len(sc), ant)) + 1j * rng.normal(0, 2 ** 13, (len(sc), ant))
            y = np.clip(np.round(y.real), -32768, 32767) + 1j * np.clip(np.round(y.imag), -32768, 32767)
            e = rng.integers(0, 16, (prb_count, ant))
            if options.case == "special":
                y[:, 5] = 0
                y[:, 6] = -32768 - 32768j
                y[:, 7] = 32767 + 32767j
                e[:, 6] = 15
                e[:, 8] = 0
                y[0:4, :] = 0
                if symbol == 13:
                    e[:, :] = 0
            for i, s in enumerate(sc):
                for g in range(ant // 16):
                    slot[beat_address(buffer, symbol, s, g)] = pack_cplx(y[i, 16 * g:16 * g + 16])
            for p in range(prb_count):
                value = 0
                for a in range(ant):
                    value |= int(e[p, a]) << (4 * a)
                exps[exp_address(buffer, symbol, prb_start + p)] = value
            arrays[f"y{job['tag']}_{symbol}"] = y
            arrays[f"e{job['tag']}_{symbol}"] = e
        meta.append(job)

    with open("req.hex", "w") as handle:
        handle.write("\n".join(requests) + "\n")
    for name, table, digits in (("slot.txt", slot, 128), ("exp.txt", exps, ant),
                                ("chan.txt", chan, 512)):
        with open(name, "w") as handle:
            for addr in sorted(table):
                handle.write(f"{addr} {table[addr]:0{digits}x}\n")
    restart = settings.get("restart_req", 0)
    active = [(job, s) for job in meta for s in job["symbols"]][restart:]
    settings["req"] = len(requests)
    settings["writes"] = sum(job["prb_count"] * 12 for job, s in active if job["mask"] >> s & 1)
    settings["done"] = len(active)
    settings["max_cycles"] = 20000 + 40 * settings["writes"]
    with open("tb_config.txt", "w") as handle:
        for key, value in settings.items():
            handle.write(f"{key} {value}\n")
    np.savez("jobs.npz", **arrays)
    with open("jobs.json", "w") as handle:
        json.dump({"ant": ant, "layers": top, "restart": restart, "jobs": meta,
                   "perf": options.case in ("perf", "rate")}, handle)


if __name__ == "__main__":
    main()
