#!/usr/bin/env python3
# ============================================================================
# check_feedback_bound.py : feedback figures of a case within 1 dB
# ============================================================================
"""Fail when a feedback-pass figure of a case is past 1 dB of double precision.

The figures come from CASE/feedback_bound.txt, which the case generator
writes from the bit-true model. Run after the simulation, so that the
bit-exact comparison of the engine with the model is made first.
"""

import argparse
import pathlib
import sys

FIGURES = ("gain", "weight", "kappa")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", type=pathlib.Path)
    args = parser.parse_args()

    path = args.case / "feedback_bound.txt"
    if not path.is_file():
        print(f"check_feedback_bound: FAILED, {path} missing")
        return 1
    bound = None
    rows = []
    errors = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        try:
            if fields[0] == "bound" and len(fields) == 2:
                bound = float(fields[1])
                continue
            if fields[0] == "figure" and len(fields) == 8:
                rows.append(tuple(int(f) for f in fields[1:5]) +
                            tuple(float(f) for f in fields[5:8]))
                continue
        except (IndexError, ValueError):
            pass
        errors.append(f"{path} line {number} cannot be parsed")
    if bound is None:
        errors.append(f"{path} has no bound line")
    if not rows:
        errors.append(f"{path} has no figures")
    for tag, pass_number, layer, scale, *values in rows:
        if bound is not None and not all(value <= bound for value in values):
            errors.append(f"tag {tag} pass {pass_number} layer {layer} s_p {scale}: " + ", ".join(
                f"{name} {100 * value:.2f}%" for name, value in zip(FIGURES, values)))
    worst = [max((row[4 + index] for row in rows), default=float("nan"))
             for index in range(len(FIGURES))]
    print("check_feedback_bound: worst " + ", ".join(
        f"{name} {100 * value:.2f}%" for name, value in zip(FIGURES, worst)))
    for error in errors:
        print(f"check_feedback_bound: {error}")
    if errors:
        print(f"check_feedback_bound: FAILED, {len(errors)} errors")
        return 1
    print(f"check_feedback_bound: passed, {len(rows)} layer passes within 1 dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
