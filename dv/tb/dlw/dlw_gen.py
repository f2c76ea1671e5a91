#!/usr/bin/env python3
# ============================================================================
# dlw_gen.py : zm_dlw testbench stimulus
# ============================================================================
"""Write jobs.hex, rows.hex, jobs.json and tb_config.txt for tb_dlw."""

import argparse
import json

import numpy as np

ROW_BYTES = 64
CHAN_EXP = -12
CHAN_SCALE = 2.0**12 / np.sqrt(2.0)

# dlw_job_t fields, most significant first
JOB_FIELDS = [
    ("tag", 8), ("slot_num", 8), ("last_in_slot", 1), ("aborted", 1), ("inv_mode", 1),
    ("neumann_factors", 3), ("prb_start", 9), ("prb_count", 9), ("num_layers", 5),
    ("alpha_exp", 8), ("alpha_mant", 16), ("chan_exp", 8), ("layer_power", 256),
    ("chan_addr", 64),
]


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values[name]) & ((1 << width) - 1))
    return word


def to_ufloat(value):
    """Mantissa and exponent of a positive value, mantissa normalized."""
    if value <= 0:
        return 0, 0
    exponent = int(np.floor(np.log2(value)))
    mant = int(round(value / 2.0**(exponent - 15)))
    if mant >= 1 << 16:
        mant >>= 1
        exponent += 1
    return mant, exponent


def cplx_word(values):
    word = 0
    for lane, value in enumerate(values):
        re = int(value.real) & 0xFFFF
        im = int(value.imag) & 0xFFFF
        word |= ((im << 16) | re) << (32 * lane)
    return word


def draw_channel(rng, antennas, layers):
    h = (rng.standard_normal((antennas, layers)) +
         1j * rng.standard_normal((antennas, layers))) * CHAN_SCALE
    return np.clip(np.round(h.real), -32768, 32767) + 1j * np.clip(np.round(h.imag), -32768, 32767)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="random")
    parser.add_argument("--ant", type=int, default=64)
    parser.add_argument("--layers", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    ant, max_layers = args.ant, args.layers

    config = {"job_gap": 20, "req_stall": 20, "data_gap": 10, "latency": 30, "out_stall": 30,
              "done_stall": 30, "hold": 300, "pivot_min": 4, "max_cycles": 400000}
    # Each slot is a list of jobs: (layers, prbs, mode, factors, alpha, powers, twins)
    slots = []

    def job(layers, prbs, mode=0, factors=1, alpha=None, powers=None, twins=False, open_slot=False,
            aborted=False):
        if alpha is None:
            alpha = layers * 0.01
        if powers is None:
            powers = rng.uniform(0.25, 2.0, layers)
        return dict(layers=layers, prbs=prbs, mode=mode, factors=factors, alpha=alpha,
                    powers=list(powers), twins=twins, open_slot=open_slot, aborted=aborted)

    case = args.case
    if case in ("random", "reset", "backpressure"):
        for _ in range(3 if case != "reset" else 4):
            slots.append([job(int(rng.integers(1, max_layers + 1)), int(rng.integers(1, 4)),
                              mode=int(rng.integers(0, 2)), factors=int(rng.integers(1, 5)))
                          for _ in range(int(rng.integers(1, 3)))])
        if case == "backpressure":
            config.update(job_gap=40, req_stall=40, data_gap=40, out_stall=70, done_stall=70)
        if case == "reset":
            config["restart_job"] = len(slots[0]) + len(slots[1])
    elif case == "exact":
        slots = [[job(max_layers, 3), job(max_layers // 2, 2)], [job(1, 2)]]
    elif case == "neumann":
        slots = [[job(max_layers // 4, 2, mode=1, factors=f) for f in (1, 2)],
                 [job(max_layers // 4, 2, mode=1, factors=f) for f in (3, 4)],
                 [job(max_layers, 2, mode=1, factors=3)]]
    elif case == "twins":
        slots = [[job(max_layers, 2, alpha=0.0, twins=True)],
                 [job(max_layers // 2, 2, alpha=0.0, twins=True, mode=1, factors=2)]]
        config["pivot_min"] = 0x40
    elif case == "powers":
        zero = [1.0] * max_layers
        zero[1] = 0.0
        slots = [[job(max_layers, 1, powers=[0.25 + 3.5 * (l % 2) for l in range(max_layers)])],
                 [job(max_layers, 1, powers=zero), job(2, 2, alpha=0.0)],
                 [job(max_layers - 1, 2, powers=[3.99] * max_layers)]]
    elif case == "many_jobs":
        # More jobs than the job table holds, with short jobs ahead of a slow sink, so that
        # the issue of PRBs reaches a table entry whose job has not yet left
        slots = [[job(int(rng.integers(1, max_layers + 1)), 1) for _ in range(6)],
                 [job(max_layers, 2), job(1, 1)]]
        config.update(job_gap=0, req_stall=0, data_gap=0, out_stall=60, hold=100)
    elif case == "fail":
        slots = [[job(max_layers, 3), job(max_layers // 2, 2)], [job(1, 2)]]
    elif case == "flush":
        # a long job caught by the flush, and a job offered after it
        slots = [[job(max_layers, 24)], [job(max_layers, 2)]]
        config.update(job_gap=0, hold=100)
    elif case == "flush_open":
        # the flush cuts a slot whose last job has not come, and the job after it opens a slot
        slots = [[job(max_layers, 24, open_slot=True)], [job(max_layers, 2)]]
        config.update(job_gap=0, hold=100, free_wait=400)
    elif case == "aborted":
        # jobs that come aborted, last in one slot and first in the next, send only their record
        slots = [[job(max_layers, 2), job(max_layers, 3, aborted=True)],
                 [job(max_layers // 2, 4, aborted=True), job(max_layers // 2, 2)]]
    elif case == "rate":
        slots = [[job(max_layers, 40)]]
        config.update(job_gap=0, req_stall=0, data_gap=0, out_stall=0, done_stall=0,
                      latency=30)
    else:
        raise SystemExit(f"unknown case {case}")

    jobs = []
    rows = []
    tag = 0x20
    prb = 5
    for slot_number, slot in enumerate(slots):
        for index, spec in enumerate(slot):
            layers = spec["layers"]
            first_row = len(rows)
            error_prb = None
            if case == "random" and slot_number == 1 and index == 0:
                error_prb = 0
            if case == "fail" and slot_number == 0 and index == 0:
                error_prb = 1
            for n in range(spec["prbs"]):
                h = draw_channel(rng, ant, max_layers)
                if spec["twins"]:
                    h[:, 1] = h[:, 0]
                # Lanes at or above the layer count carry noise that must be ignored
                h[:, layers:] = rng.integers(-32768, 32767, (ant, max_layers - layers)) * (1 + 1j)
                for a in range(ant):
                    word = cplx_word(h[a, :max_layers])
                    error = 1 if (error_prb == n and a == 3) else 0
                    rows.append((error << 512) | word)
            # alpha is in the units of H H^H with H = h 2^chan_exp
            alpha_mant, alpha_exp = to_ufloat(spec["alpha"])
            powers = [min(65535, int(round(p * 2**14))) for p in spec["powers"]]
            powers += [int(rng.integers(0, 65536))] * (16 - len(powers))
            record = dict(tag=tag, slot_num=10 + slot_number,
                          last_in_slot=int(index == len(slot) - 1 and not spec["open_slot"]),
                          aborted=int(spec["aborted"]),
                          inv_mode=spec["mode"], neumann_factors=spec["factors"],
                          prb_start=prb, prb_count=spec["prbs"], num_layers=layers,
                          alpha_exp=alpha_exp, alpha_mant=alpha_mant, chan_exp=CHAN_EXP,
                          layer_power=sum(p << (16 * l) for l, p in enumerate(powers)),
                          chan_addr=first_row * ROW_BYTES, first_row=first_row,
                          powers=powers, error=int(error_prb is not None))
            jobs.append(record)
            tag += 1
            prb += spec["prbs"] + 1

    if case == "reset":
        config["reset_at"] = 2500 if ant == 64 else 1200
        config["expect_done"] = len(jobs) - config["restart_job"]
    if case in ("flush", "flush_open"):
        # the flush falls while a channel read is outstanding, so that late rows are dropped
        config.update(flush_at=700 if ant == 32 else 2300, flush_min=50, hold_job=1)
    if case == "random":
        config["abort_at"] = 40
        config["abort_tag"] = jobs[0]["tag"]
        jobs[0]["expect_aborted"] = 1
    config["jobs"] = len(jobs)

    with open("jobs.hex", "w") as out:
        for record in jobs:
            out.write(f"{pack(JOB_FIELDS, record):0100x}\n")
    with open("rows.hex", "w") as out:
        for row in rows:
            out.write(f"{row:0129x}\n")
    with open("jobs.json", "w") as out:
        json.dump({"ant": ant, "layers": max_layers, "config": config, "jobs": jobs}, out,
                  indent=1)
    with open("tb_config.txt", "w") as out:
        for name, value in config.items():
            out.write(f"{name} {value}\n")


if __name__ == "__main__":
    main()
