#!/usr/bin/env python3
# ============================================================================
# check_invariants.py : gamma and inverse residual invariants of a case
# ============================================================================
"""Check gamma_p and the inverse residual of every pass of a top-level case.

The model's figures come from CASE/invariants.txt and the engine's from the
"figures:" lines of the simulation log. Bounds are those of the zm_inv and
zm_dfe specifications.
"""

import argparse
import pathlib
import sys

GAMMA_ONE = 16384
GAMMA_TOLERANCE = 2.0**-10
STATED_BOUND = 2.0**-3
BELOW_BOUND_CONDITION = 1e3
FLAGGED_CONDITION = 3e4


def read_model(path, errors):
    passes, inversions = [], []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        try:
            if fields[0] == "pass" and len(fields) == 8:
                passes.append(tuple(int(f) for f in fields[1:5]) + (float(fields[5]),
                              int(fields[6]), int(fields[7])))
                continue
            if fields[0] == "inversion" and len(fields) == 10:
                inversions.append(tuple(int(f) for f in fields[1:6]) + (
                    float(fields[6]), float(fields[7]), int(fields[8]), int(fields[9])))
                continue
        except (IndexError, ValueError):
            pass
        errors.append(f"{path} line {number} cannot be parsed")
    return passes, inversions


def read_engine(path, errors):
    records = {}
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.startswith("figures:"):
            continue
        fields = line.split()
        try:
            tag, slot, status = int(fields[2]), int(fields[4]), int(fields[6])
            residual_count = int(fields[10])
            gamma = [int(value) for value in fields[12:28]]
        except (IndexError, ValueError):
            errors.append(f"{path} line {number} cannot be parsed")
            continue
        if len(gamma) != 16:
            errors.append(f"{path} line {number} cannot be parsed")
            continue
        records[tag, slot, status] = (residual_count, gamma)
    return records


def expected_ok_jobs(path):
    jobs = set()
    for line in path.read_text().splitlines():
        word = int(line.split()[0], 16)
        if word & 0xFF == 0x81 and word >> 24 == 0:
            jobs.add((word >> 8 & 0xFF, word >> 16 & 0xFF))
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", type=pathlib.Path)
    parser.add_argument("log", type=pathlib.Path)
    args = parser.parse_args()

    errors = []
    for path in (args.case / "invariants.txt", args.case / "config.txt",
                 args.case / "expect_cpl.txt", args.log):
        if not path.is_file():
            print(f"check_invariants: FAILED, {path} missing")
            return 1
    config = dict(line.split()[:2] for line in (args.case / "config.txt").read_text().splitlines()
                  if len(line.split()) >= 2)
    bound = int(config["resid_bound"]) / 2.0**16
    passes, inversions = read_model(args.case / "invariants.txt", errors)
    engine = read_engine(args.log, errors)

    # gamma_p of every pass in the model
    for tag, slot, pass_number, layer, gain, field, _ in passes:
        if abs(gain - 1.0) > GAMMA_TOLERANCE:
            errors.append(f"tag {tag} slot {slot} pass {pass_number} layer {layer}: "
                          f"gamma {gain:.6f} not within 2^-10 of 1")

    # residual against the condition number, both modes
    counts = {"below": 0, "between": 0, "flagged": 0, "neumann": 0}
    flags = {}
    for tag, slot, pass_number, granule, mode, condition, residual, flag, fallback in inversions:
        where = f"tag {tag} slot {slot} pass {pass_number} granule {granule} mode {mode}"
        flags[tag, slot] = flags.get((tag, slot), 0) + flag
        if flag != int(residual > bound):
            errors.append(f"{where}: flag {flag} with residual {residual:.3e} and bound {bound:.3e}")
        if mode and not fallback:
            counts["neumann"] += 1
            if residual > bound:
                errors.append(f"{where}: Neumann result delivered with residual {residual:.3e}")
        if condition <= BELOW_BOUND_CONDITION:
            counts["below"] += 1
            if residual >= STATED_BOUND:
                errors.append(f"{where}: residual {residual:.3e} at condition {condition:.3g}")
        elif condition >= FLAGGED_CONDITION:
            counts["flagged"] += 1
            if residual <= STATED_BOUND or not flag:
                errors.append(f"{where}: residual {residual:.3e} flag {flag} at condition "
                              f"{condition:.3g}")
        else:
            counts["between"] += 1

    # the engine's final-pass figures
    final = {}
    for tag, slot, pass_number, layer, gain, field, last in passes:
        if last:
            final.setdefault((tag, slot), {})[layer] = field
    checked = 0
    for job in sorted(expected_ok_jobs(args.case / "expect_cpl.txt")):
        if job not in final:
            continue
        if (job[0], job[1], 0) not in engine:
            errors.append(f"tag {job[0]} slot {job[1]}: no OK record in the log")
            continue
        residual_count, gamma = engine[job[0], job[1], 0]
        if residual_count != flags.get(job, 0):
            errors.append(f"tag {job[0]} slot {job[1]}: residual_count {residual_count}, "
                          f"{flags.get(job, 0)} inversions above the bound")
        for layer, field in final[job].items():
            checked += 1
            if gamma[layer] != field or abs(gamma[layer] - GAMMA_ONE) > GAMMA_ONE * GAMMA_TOLERANCE:
                errors.append(f"tag {job[0]} slot {job[1]} layer {layer}: engine gamma "
                              f"{gamma[layer]}, model {field}")

    print(f"check_invariants: {len(passes)} pass gammas, {len(inversions)} inversions "
          f"({counts['below']} up to condition 1e3, {counts['between']} between, "
          f"{counts['flagged']} from 3e4, {counts['neumann']} Neumann results delivered), "
          f"{checked} engine gammas of {len(final)} jobs")
    if not passes or not inversions:
        errors.append("no multi-pass job in the case")
    for error in errors[:20]:
        print(f"check_invariants: {error}")
    if errors:
        print(f"check_invariants: FAILED, {len(errors)} errors")
        return 1
    print("check_invariants: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
