#!/usr/bin/env python3
# ============================================================================
# gen_gram.py : zm_gram test vectors and testbench settings
# ============================================================================
"""Write the requests, noise tables and channel rows of one zm_gram test.

Files written in the current folder: ul_req.hex, dl_req.hex, ul_rows.hex,
dl_rows.hex, tb_config.txt and jobs.npz (the tables, read by check_gram.py).
"""

import argparse
import json

import numpy as np

STORE_GRANULES = 819
PRBS = 273


def slot_granules(prb_start, prbs, granule_size):
    """Slot granule indices of a job, in 4-subcarrier units from subcarrier 0."""
    if granule_size == 12:
        return [3 * (prb_start + g) for g in range(prbs)]
    return [3 * prb_start + g for g in range(3 * prbs)]


def pack_request(job):
    value = job["granule_size"]
    value = (value << 10) | job["num_granules"]
    value = (value << 10) | job["first_granule"]
    value = (value << 8) | (job["chan_exp"] & 0xFF)
    value = (value << 5) | job["num_layers"]
    value = (value << 1) | job["buffer"]
    value = (value << 8) | job["tag"]
    return f"{value:012x}"


def pack_row(row, error, last=0):
    value = (last << 1) | error
    for layer in reversed(range(16)):
        re, im = int(row[layer].real), int(row[layer].imag)
        value = (value << 32) | ((im & 0xFFFF) << 16) | (re & 0xFFFF)
    return f"{value:0129x}"


def pack_noise(mant, exp, first, error, last=0):
    value = (last << 1) | error
    for word in reversed(range(16)):
        value = (value << 32) | ((int(exp[first + word]) & 0xFF) << 16) | int(mant[first + word])
    return f"{value:0129x}"


class Generator:
    def __init__(self, options):
        self.options = options
        self.rng = np.random.default_rng(options.seed)
        self.jobs = {"ul": [], "dl": []}
        self.tags = {"ul": 0, "dl": 128}
        self.next_prb = {0: 0, 1: 0}

    def channel(self, granules, layers, kind="random"):
        ant = self.options.ant
        shape = (granules, ant, 16)
        scale = 2.0 ** self.options.chan_bits
        h = self.rng.normal(0, scale, shape) + 1j * self.rng.normal(0, scale, shape)
        h = np.clip(np.round(h.real), -32768, 32767) + 1j * np.clip(np.round(h.imag), -32768, 32767)
        if kind == "special":
            h[:, 3, :] = 0
            h[:, 17 % ant, :] = 0
            full = self.rng.choice([-32768, 32767], shape) + 1j * self.rng.choice([-32768, 32767], shape)
            h[:, 5, :] = full[:, 5, :]
            h[:, 6, :] = -32768 - 32768j
            h[:, 7, :] = 32767 + 32767j
        if kind in ("special", "identical"):
            h[:, :, 1] = h[:, :, 0]
        # Layers the job does not use carry junk that the unit must drop
        junk = self.rng.integers(-32768, 32768, shape) + 1j * self.rng.integers(-32768, 32768, shape)
        h[:, :, layers:] = junk[:, :, layers:]
        return h

    def noise(self, kind="random"):
        ant = self.options.ant
        mant = self.rng.integers(0x8002, 0x10000, ant)
        exp = self.options.noise_exp + self.rng.integers(-3, 4, ant)
        if kind == "special":
            mant[9] = 0
            exp[10] = exp[10] + 24
            mant[11] = 0xFFFF
        return mant, exp

    def add_ul(self, layers, granule_size, prbs, kind="random", error_row=None, noise_error=False,
               buffer=None, given=None):
        granules = prbs * 12 // granule_size
        if buffer is None:
            buffer = len(self.jobs["ul"]) % 2
        prb_start = self.next_prb[buffer]
        self.next_prb[buffer] += prbs
        assert self.next_prb[buffer] <= PRBS
        mant, exp = self.noise(kind)
        job = {
            "tag": self.tags["ul"], "buffer": buffer, "first_granule": 3 * prb_start,
            "slot_granules": slot_granules(prb_start, prbs, granule_size),
            "num_granules": granules, "num_layers": layers,
            "chan_exp": int(self.rng.integers(-3, 6)), "granule_size": granule_size,
            "h": self.channel(granules, layers, kind), "mant": mant, "exp": exp,
            "error_row": error_row, "noise_error": noise_error,
            "given": granules if given is None else given,
        }
        self.tags["ul"] += 1
        self.jobs["ul"].append(job)

    def add_dl(self, layers, prbs, kind="random", error_row=None):
        first = int(self.rng.integers(0, PRBS - prbs))
        job = {
            "tag": self.tags["dl"], "buffer": len(self.jobs["dl"]) % 2,
            "first_granule": first, "slot_granules": list(range(first, first + prbs)),
            "num_granules": prbs,
            "num_layers": layers, "chan_exp": int(self.rng.integers(-3, 6)), "granule_size": 12,
            "h": self.channel(prbs, layers, kind), "error_row": error_row, "noise_error": False,
            "given": prbs,
        }
        self.tags["dl"] += 1
        self.jobs["dl"].append(job)

    def write(self, settings):
        ant = self.options.ant
        counts = {}
        for client in ("ul", "dl"):
            requests, rows, starts = [], [], []
            for job in self.jobs[client]:
                starts.append((len(requests), len(rows)))
                requests.append(pack_request(job))
                # A request ended early has last on its final beat
                cut = job["given"] < job["num_granules"]
                if client == "ul":
                    for beat in range(ant // 16):
                        last = int(cut and job["given"] == 0 and beat == ant // 16 - 1)
                        rows.append(pack_noise(job["mant"], job["exp"], 16 * beat,
                                               int(job["noise_error"] and beat == 0), last))
                for granule in range(job["given"]):
                    for antenna in range(ant):
                        error = int(job["error_row"] == (granule, antenna))
                        last = int(cut and granule == job["given"] - 1 and antenna == ant - 1)
                        rows.append(pack_row(job["h"][granule, antenna], error, last))
            for name, lines in ((f"{client}_req.hex", requests), (f"{client}_rows.hex", rows)):
                with open(name, "w") as handle:
                    handle.write("\n".join(lines) + ("\n" if lines else ""))
            counts[client] = (len(requests), len(rows), starts)
        restart = self.options.restart_job
        config = dict(settings)
        config["ul_req"], config["ul_rows"] = counts["ul"][0], counts["ul"][1]
        config["dl_req"], config["dl_rows"] = counts["dl"][0], counts["dl"][1]
        active = {c: self.jobs[c][restart:] if restart else self.jobs[c] for c in ("ul", "dl")}
        if restart:
            for client in ("ul", "dl"):
                config[f"{client}_restart_req"], config[f"{client}_restart_row"] = \
                    counts[client][2][restart]
        config["matrices"] = sum(j["num_granules"] for c in active for j in active[c])
        config["done"] = sum(1 for j in active["ul"] if j["given"] == j["num_granules"])
        with open("tb_config.txt", "w") as handle:
            for key, value in config.items():
                handle.write(f"{key} {value}\n")
        arrays, meta = {}, {"ant": ant, "layers": self.options.layers, "restart": restart,
                            "share_check": self.options.share_check,
                            "perf": self.options.perf, "hold": self.options.hold_meta,
                            "jobs": {}}
        for client in ("ul", "dl"):
            meta["jobs"][client] = []
            for index, job in enumerate(self.jobs[client]):
                arrays[f"{client}{index}_h"] = job["h"]
                if client == "ul":
                    arrays[f"{client}{index}_mant"] = job["mant"]
                    arrays[f"{client}{index}_exp"] = job["exp"]
                meta["jobs"][client].append({k: v for k, v in job.items()
                                             if k not in ("h", "mant", "exp")})
        np.savez("jobs.npz", **arrays)
        with open("jobs.json", "w") as handle:
            json.dump(meta, handle, default=lambda x: x.tolist() if hasattr(x, "tolist") else x)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--ant", type=int, default=64)
    parser.add_argument("--layers", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--chan-bits", type=float, default=12.5)
    parser.add_argument("--noise-exp", type=int, default=20)
    parser.add_argument("--stall", type=int, default=20)
    parser.add_argument("--gap", type=int, default=10)
    parser.add_argument("--share", type=int, default=4)
    parser.add_argument("--hold", choices=("ul", "dl"), default="dl")
    options = parser.parse_args()
    options.hold_meta = None
    options.restart_job = 0
    options.share_check = 0
    options.perf = 0

    gen = Generator(options)
    top = options.layers
    settings = {"req_gap": options.gap, "row_gap": options.gap, "gram_stall": options.stall,
                "spill_stall": options.stall, "store_stall": options.stall,
                "done_stall": options.stall, "share": options.share}
    if options.case == "random":
        for layers, size, prbs in ((top, 4, 3), (min(8, top), 12, 4), (1, 4, 2), (top, 12, 2)):
            gen.add_ul(layers, size, prbs)
        for layers, prbs in ((top, 3), (min(8, top), 2), (1, 2)):
            gen.add_dl(layers, prbs)
    elif options.case == "special":
        gen.add_ul(top, 4, 2, "special", error_row=(2, 9))
        gen.add_ul(top, 12, 2, "special", noise_error=True)
        gen.add_dl(top, 3, "special", error_row=(1, 0))
    elif options.case == "identical":
        gen.add_ul(top, 4, 2, "identical")
        gen.add_ul(2, 12, 3, "identical")
        gen.add_dl(top, 3, "identical")
    elif options.case == "downlink":
        for layers, prbs in ((top, 4), (min(8, top), 3), (1, 2), (top, 3)):
            gen.add_dl(layers, prbs)
    elif options.case == "mix":
        for _ in range(4):
            gen.add_ul(top, 4, 3)
        for _ in range(4):
            gen.add_dl(top, 4)
        settings.update(req_gap=0, row_gap=0, gram_stall=0, spill_stall=0, store_stall=0,
                        done_stall=0)
        options.share_check = options.share
    elif options.case == "hold":
        # One output held for a window while both clients have granules to come
        for _ in range(3):
            gen.add_ul(top, 4, 6)
        for _ in range(3):
            gen.add_dl(top, 6)
        window = 40 * (options.ant * top * (top + 1) // 2 // (options.ant // 8)) // 8
        settings.update(req_gap=0, row_gap=0, gram_stall=0, spill_stall=0, store_stall=0,
                        done_stall=0)
        settings[f"{options.hold}_hold_from"] = 100
        settings[f"{options.hold}_hold_cycles"] = window
        options.hold_meta = {"client": options.hold, "from": 100, "cycles": window}
        options.share_check = options.share
    elif options.case == "cancel":
        # Requests ended after some granules and after the noise beats alone
        gen.add_ul(top, 4, 3, given=4)
        gen.add_ul(top, 12, 2, given=0)
        gen.add_ul(top, 4, 2)
        gen.add_ul(min(8, top), 12, 3, given=1)
        gen.add_dl(top, 3)
        gen.add_dl(min(8, top), 2)
    elif options.case == "cancel_perf":
        # Granules without rows leave at one matrix per NG + 1 cycles
        gen.add_ul(top, 4, 40, given=0)
        settings.update(req_gap=0, row_gap=0, gram_stall=0, spill_stall=0, store_stall=0,
                        done_stall=0)
        options.perf = top * (top + 1) // 2 // (options.ant // 8) + 1
    elif options.case == "perf":
        gen.add_ul(top, 4, 40)
        settings.update(req_gap=0, row_gap=0, gram_stall=0, spill_stall=0, store_stall=0,
                        done_stall=0)
        options.perf = 1
    elif options.case == "short":
        for _ in range(30):
            gen.add_ul(top, 12, 1)
        settings.update(req_gap=0, row_gap=0, gram_stall=0, spill_stall=0, store_stall=0,
                        done_stall=0)
        options.perf = 1
    elif options.case == "slot":
        gen.add_ul(top, 4, 10, buffer=0)
        gen.add_ul(min(8, top), 12, 10, buffer=0)
        gen.add_ul(top, 12, 3, buffer=1)
        gen.add_ul(top, 4, 2, buffer=1)
    elif options.case == "reset":
        gen.add_ul(top, 4, 4)
        gen.add_dl(top, 3)
        gen.add_ul(top, 12, 2)
        gen.add_dl(min(8, top), 2)
        options.restart_job = 1
        settings["reset_at"] = 300 if options.ant == 64 else 150
    else:
        parser.error(f"unknown case {options.case}")
    gen.write(settings)


if __name__ == "__main__":
    main()
