#!/usr/bin/env python3
# ============================================================================
# dlw_check.py : zm_dlw order, counts and accuracy checks
# ============================================================================
"""Check the dumps of tb_dlw: order, counts and last flags from the job
records, accuracy against double precision from the table rows and the
inverter results that zm_dlw took, and every weight beat and done record
against the bit-true model given the same rows and inverter results."""

import argparse
import json
import pathlib
import sys

import numpy as np

ACCURACY = 2.0**-10

RESP_FIELDS = [
    ("fallback", 1), ("client", 2), ("job", 8), ("granule", 10), ("slot_buf", 1), ("row", 4),
    ("row_exp", 8), ("diag", 24), ("singular_count", 5), ("ill_conditioned", 1),
    ("residual", 24), ("x_row", 512),
]
WEIGHT_FIELDS = [
    ("kind", 1), ("tag", 8), ("slot_num", 8), ("prb_start", 9), ("prb_count", 9),
    ("num_layers", 5), ("aborted", 1), ("prb", 9), ("antenna", 6), ("exponent", 4),
    ("row", 512),
]
DONE_FIELDS = [
    ("tag", 8), ("slot_num", 8), ("error", 1), ("singular_count", 16), ("residual_count", 16),
    ("fallback_count", 16),
]


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def lanes(word, count):
    out = np.zeros(count, dtype=complex)
    for lane in range(count):
        part = (word >> (32 * lane)) & 0xFFFFFFFF
        out[lane] = signed(part & 0xFFFF, 16) + 1j * signed(part >> 16, 16)
    return out


def read_dump(path, tag, after):
    lines = []
    for raw in pathlib.Path(path).read_text().splitlines():
        words = raw.split()
        if not words or words[0] != tag:
            raise SystemExit(f"{path}: cannot parse '{raw}'")
        if int(words[1]) > after:
            lines.append(words)
    return lines


def check_flush(setup, rows, marks):
    """A job caught by the flush sends a prefix of its beats before the flush, at most one
    beat after it and its done record, and the job after the flush is checked in full
    against the bit-true model."""
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
    from zm_model import dlw as model
    ant, max_layers = setup["ant"], setup["layers"]
    jobs = setup["jobs"]
    job_words = [int(line, 16) for line in pathlib.Path("jobs.hex").read_text().split()]
    results = read_dump("inv.txt", "X", 0)
    weight_lines = read_dump("weights.txt", "W", 0)
    dones = [unpack(DONE_FIELDS, int(w[2], 16)) for w in read_dump("done.txt", "D", 0)]
    failures = []
    for name in ("F", "E", "L"):
        if name not in marks:
            failures.append(f"events.txt has no {name} line")
    if failures:
        print("\n".join(failures) + "\nTEST FAILED")
        return 1
    compared = 0

    for number, job in enumerate(jobs):
        words = [int(w[2], 16) for w in results
                 if unpack(RESP_FIELDS, int(w[2], 16))["job"] == job["tag"]]
        prbs = len(words) // max_layers
        beats = []
        inside = False
        for cycle, last, word in ((int(w[1]), int(w[2]), int(w[3], 16)) for w in weight_lines):
            beat = unpack(WEIGHT_FIELDS, word)
            if beat["kind"] == 1:
                inside = beat["tag"] == job["tag"]
            if inside:
                beat["last"] = last
                beat["cycle"] = cycle
                beats.append(beat)
        caught = number == 0
        if caught:
            late = [b for b in beats if b["cycle"] > marks["F"]]
            if len(late) > 1:
                failures.append(f"job {job['tag']:#x}: {len(late)} beats taken after the flush")
            if prbs >= job["prb_count"]:
                failures.append(f"job {job['tag']:#x}: every PRB started, the flush came late")
            print(f"dlw_check: flushed job started {prbs} of {job['prb_count']} PRBs and sent "
                  f"{max(0, len(beats) - 1)} rows, {marks['L']} late rows dropped")
            if marks["L"] == 0:
                failures.append("no late row reached the unit after the flush")
        elif prbs != job["prb_count"] or len(beats) != 1 + prbs * ant:
            failures.append(f"job {job['tag']:#x}: {prbs} PRBs and {len(beats)} beats")
        record = model.Job.from_word(job_words[number])
        full = record.prb_count
        record.prb_count = max(prbs, 1)
        results_in = [model.result_from_beats(words[n * max_layers:(n + 1) * max_layers],
                                              max_layers) for n in range(prbs)]
        table = rows[job["first_row"]:job["first_row"] + record.prb_count * ant]
        if prbs:
            expected, done_model, _ = model.job_beats(record, table, ant, max_layers,
                                                      results=results_in)
            for offset, seen in enumerate(beats):
                want = dict(expected[offset])
                if offset == 0:
                    want["prb_count"] = full
                if not caught or offset < len(beats):
                    if offset >= len(expected) or not model.beats_match(
                            want, {**seen, "last": seen["last"] if not caught else want["last"]}):
                        failures.append(f"job {job['tag']:#x}: beat {offset} differs from the "
                                        "bit-true model")
                    compared += 1
        else:
            done_model = dict(singular_count=0, residual_count=0, fallback_count=0)
        done = next((d for d in dones if d["tag"] == job["tag"]), None)
        if done is None:
            failures.append(f"job {job['tag']:#x}: no done record")
            continue
        for name in ("singular_count", "residual_count", "fallback_count"):
            if done[name] != done_model[name]:
                failures.append(f"job {job['tag']:#x}: done {name} {done[name]} model "
                                f"{done_model[name]}")
        if done["error"] != 0:
            failures.append(f"job {job['tag']:#x}: done record with error")
    if [d["tag"] for d in dones] != [job["tag"] for job in jobs]:
        failures.append(f"done records {[d['tag'] for d in dones]} in the wrong order")
    for text in failures[:10]:
        print("MISMATCH", text)
    print(f"dlw_check: flush from cycle {marks['F']} to {marks['E']}, {compared} beats compared "
          "with the bit-true model")
    if failures or compared == 0:
        print(f"TEST FAILED ({len(failures)} mismatches)")
        return 1
    print("TEST PASSED")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--target", type=float, default=0.0,
                        help="largest cycles per PRB that the rate test accepts")
    args = parser.parse_args()

    setup = json.loads(pathlib.Path("jobs.json").read_text())
    ant, max_layers = setup["ant"], setup["layers"]
    config = setup["config"]
    rows = [int(line, 16) for line in pathlib.Path("rows.hex").read_text().split()]
    reset_cycle = 0
    prbs_cycles = None
    flush_marks = {}
    for raw in pathlib.Path("events.txt").read_text().splitlines():
        words = raw.split()
        if words[0] == "R":
            reset_cycle = int(words[1])
        elif words[0] == "P":
            prbs_cycles = (int(words[1]), int(words[2]))
        elif words[0] in ("F", "E", "L"):
            flush_marks[words[0]] = int(words[1])
        else:
            raise SystemExit(f"events.txt: cannot parse '{raw}'")
    if config.get("hold_job"):
        return check_flush(setup, rows, flush_marks)
    jobs = setup["jobs"][config.get("restart_job", 0) if reset_cycle else 0:]

    results = [unpack(RESP_FIELDS, int(w[2], 16)) for w in read_dump("inv.txt", "X", reset_cycle)]
    weight_lines = read_dump("weights.txt", "W", reset_cycle)
    weights = [(int(w[1]), unpack(WEIGHT_FIELDS, int(w[3], 16))) for w in weight_lines]
    weights_last = [int(w[2]) for w in weight_lines]
    dones = [unpack(DONE_FIELDS, int(w[2], 16)) for w in read_dump("done.txt", "D", reset_cycle)]
    failures = []

    def fail(text):
        if len(failures) < 10:
            print("MISMATCH", text)
        failures.append(text)

    # Results after a reset belong to PRBs started after it, in order
    result_index = 0
    if reset_cycle:
        # Drop results still in flight from before the reset: they name older tags
        first_tag = jobs[0]["tag"] if jobs else 0
        while result_index < len(results) and results[result_index]["job"] != first_tag:
            result_index += 1

    beat = 0
    worst = 0.0
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
    from zm_model import dlw as model
    job_words = [int(line, 16) for line in pathlib.Path("jobs.hex").read_text().split()]
    first_job = config.get("restart_job", 0) if reset_cycle else 0
    result_words = [int(w[2], 16) for w in read_dump("inv.txt", "X", reset_cycle)]
    compared = 0

    # Job intake and channel reads
    job_lines = []
    job_file = pathlib.Path("jobs.txt")
    if job_file.exists():
        job_lines = [line.split() for line in job_file.read_text().splitlines()]
    for words in job_lines:
        if words[0] not in ("J", "C") or len(words) != (4 if words[0] == "J" else 3):
            raise SystemExit(f"jobs.txt: cannot parse '{' '.join(words)}'")
    if not reset_cycle and job_lines:
        open_before = 0
        taken = [words for words in job_lines if words[0] == "J"]
        for words, job in zip(taken, jobs):
            if int(words[3]) != open_before:
                fail(f"job {job['tag']:#x}: slot_open {words[3]} when taken, expected "
                     f"{open_before}")
            open_before = 1 - job["last_in_slot"]
        read_tags = {int(words[2]) for words in job_lines if words[0] == "C"}
        for job in jobs:
            if job["aborted"] and job["tag"] in read_tags:
                fail(f"job {job['tag']:#x}: channel read for a job that came aborted")

    for number, job in enumerate(jobs):
        layers = job["num_layers"]
        powers = np.array(job["powers"][:layers], dtype=float) / 2.0**14
        if beat >= len(weights):
            fail(f"job {job['tag']:#x}: no job record")
            break
        record = weights[beat][1]
        beat += 1
        expect = dict(kind=1, tag=job["tag"], slot_num=job["slot_num"],
                      prb_start=job["prb_start"], prb_count=job["prb_count"],
                      num_layers=layers,
                      aborted=job.get("expect_aborted", 0) or job.get("aborted", 0))
        for name, value in expect.items():
            if record[name] != value:
                fail(f"job {job['tag']:#x}: record {name} {record[name]} expected {value}")
        # A job that came aborted sends its record alone and a done record with zero counts
        if job.get("aborted", 0):
            compared += 1
            if number >= len(dones):
                fail(f"job {job['tag']:#x}: no done record")
                continue
            expect = dict(tag=job["tag"], slot_num=job["slot_num"], error=0, singular_count=0,
                          residual_count=0, fallback_count=0)
            for name, value in expect.items():
                if dones[number][name] != value:
                    fail(f"job {job['tag']:#x}: done {name} {dones[number][name]} expected "
                         f"{value}")
            continue
        singular = residual = fallback = 0
        job_rows = []
        job_results = []
        for n in range(job["prb_count"]):
            xrows = results[result_index:result_index + max_layers]
            result_index += max_layers
            if len(xrows) < max_layers:
                fail(f"job {job['tag']:#x} PRB {n}: result missing")
                break
            job_results.append(xrows)
            singular += xrows[-1]["singular_count"]
            residual += xrows[-1]["ill_conditioned"]
            fallback += xrows[-1]["fallback"]
            x = np.zeros((max_layers, max_layers), dtype=complex)
            exps = np.zeros(max_layers)
            for entry in xrows:
                exps[entry["row"]] = signed(entry["row_exp"], 8)
            for entry in xrows:
                p = entry["row"]
                values = lanes(entry["x_row"], max_layers)
                for q in range(p, max_layers):
                    x[p, q] = values[q] * 2.0**(exps[p] + exps[q] - 15)
                    x[q, p] = np.conj(x[p, q])
            x = x[:layers, :layers]
            first = job["first_row"] + n * ant
            h = np.array([lanes(rows[first + a], max_layers)[:layers] for a in range(ant)])
            w = np.conj(h) @ x
            f_ideal = w * np.sqrt(powers)[None, :]
            norm = np.linalg.norm(f_ideal)
            if norm > 0:
                f_ideal /= norm
            f_seen = np.zeros((ant, layers), dtype=complex)
            exponent = None
            prb_rows = []
            for a in range(ant):
                if beat >= len(weights):
                    fail(f"job {job['tag']:#x} PRB {n}: row {a} missing")
                    break
                row = weights[beat][1]
                beat += 1
                prb_rows.append(row)
                if row["kind"] != 0 or row["prb"] != job["prb_start"] + n or row["antenna"] != a:
                    fail(f"job {job['tag']:#x} PRB {n}: beat {beat - 1} is not row {a}")
                    continue
                if exponent is None:
                    exponent = row["exponent"]
                elif row["exponent"] != exponent:
                    fail(f"job {job['tag']:#x} PRB {n}: exponent changes within the PRB")
                job_last = n == job["prb_count"] - 1 and a == ant - 1
                want_aborted = job.get("error", 0) if job_last else 0
                if row["aborted"] != want_aborted:
                    fail(f"job {job['tag']:#x} PRB {n} row {a}: aborted {row['aborted']} "
                         f"expected {want_aborted}")
                values = lanes(row["row"], 16)
                if np.any(values[layers:] != 0):
                    fail(f"job {job['tag']:#x} PRB {n}: lanes above the layer count not zero")
                f_seen[a] = values[:layers] * 2.0**-(15 + row["exponent"])
            job_rows.append(prb_rows)
            if norm > 0 and exponent is not None:
                error = np.linalg.norm(f_seen - f_ideal)
                worst = max(worst, error)
                if error > ACCURACY:
                    fail(f"job {job['tag']:#x} PRB {n}: relative error {error:.3e}")
                top = np.max(np.abs(np.concatenate([f_seen.real.ravel(), f_seen.imag.ravel()])))
                top *= 2.0**(15 + exponent)
                if exponent not in (0, 15) and not 16384 <= top <= 32767:
                    fail(f"job {job['tag']:#x} PRB {n}: largest weight {top} with exponent "
                         f"{exponent}")
        if number >= len(dones):
            fail(f"job {job['tag']:#x}: no done record")
            continue
        done = dones[number]
        expect = dict(tag=job["tag"], slot_num=job["slot_num"], error=job.get("error", 0),
                      singular_count=singular, residual_count=residual, fallback_count=fallback)
        for name, value in expect.items():
            if done[name] != value:
                fail(f"job {job['tag']:#x}: done {name} {done[name]} expected {value}")
        # Bit-true model with the inverter results that zm_dlw took
        words = result_words[(result_index - job["prb_count"] * max_layers) * 1:result_index]
        results_in = [model.result_from_beats(words[n * max_layers:(n + 1) * max_layers],
                                              max_layers)
                      for n in range(len(words) // max_layers)]
        if len(results_in) == job["prb_count"]:
            record_model = model.Job.from_word(job_words[first_job + number])
            record_model.aborted = job.get("expect_aborted", 0)
            table = rows[job["first_row"]:job["first_row"] + job["prb_count"] * ant]
            expected, done_model, _ = model.job_beats(record_model, table, ant, max_layers,
                                                      results=results_in)
            done_model["error"] = job.get("error", 0)
            start = beat - len(expected)
            for offset, want in enumerate(expected):
                seen = dict(weights[start + offset][1])
                seen["last"] = weights_last[start + offset]
                if not model.beats_match(want, seen):
                    fail(f"job {job['tag']:#x}: beat {offset} differs from the bit-true model")
                compared += 1
            for name, value in done_model.items():
                if done[name] != value:
                    fail(f"job {job['tag']:#x}: done {name} {done[name]} model {value}")

    # last flags
    last_flags = weights_last
    expected_last = []
    for job in jobs:
        count = 1 if job.get("aborted", 0) else 1 + job["prb_count"] * ant
        expected_last += [0] * (count - 1) + [job["last_in_slot"]]
    if last_flags != expected_last[:len(last_flags)]:
        fail("last flags differ from the slot ends")
    if beat != len(weights):
        fail(f"{len(weights) - beat} weight beats beyond the expected ones")
    if len(dones) != len(jobs):
        fail(f"{len(dones)} done records for {len(jobs)} jobs")
    if prbs_cycles:
        rate = (prbs_cycles[1] + 1) / prbs_cycles[0]
        print(f"dlw_check: {prbs_cycles[0]} PRBs, {rate:.2f} cycles per PRB from the first to "
              f"the last weight row")
        if args.target and rate > args.target:
            fail(f"{rate:.2f} cycles per PRB against the target of {args.target:.0f}")
    elif args.target:
        fail("no rate figure in events.txt")
    print(f"dlw_check: {len(jobs)} jobs, worst relative error {worst:.3e} against {ACCURACY:.3e}, "
          f"{compared} beats compared with the bit-true model")
    if failures or beat == 0 or compared != beat:
        print(f"TEST FAILED ({len(failures)} mismatches)")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
