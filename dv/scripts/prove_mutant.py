#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# prove_mutant.py : equivalence proof of one waived mutant
# ----------------------------------------------------------------------------
"""Prove that a mutant of dv/mutants/table.tsv is equivalent to the design.

prove_mutant.py ID   writes the row's mutant of its file to build/mutants/ID/,
                     runs eqy on dv/mutants/ID.eqy, which reads the design as
                     gold and that copy as gate, and passes only when eqy
                     reports PASS.
"""

import argparse
import csv
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id")
    parser.add_argument("-j", dest="jobs", type=int, default=2)
    options = parser.parse_args()

    with open(TABLE, newline="") as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t") if row["id"] == options.id]
    if not rows:
        sys.exit(f"prove: no row {options.id} in the table")
    row = rows[0]
    config = ROOT / "dv" / "mutants" / f"{options.id}.eqy"
    if not config.exists():
        sys.exit(f"prove: no proof configuration {config.relative_to(ROOT)}")

    # Mutant copy, from the row's old text at its line
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        sys.exit(f"prove: old text of {options.id} not found at {row['file']}:{row['line']}")
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    work = ROOT / "build" / "mutants" / options.id
    work.mkdir(parents=True, exist_ok=True)
    (work / source.name).write_text("".join(lines))

    result = subprocess.run(["eqy", "-f", "-j", str(options.jobs), "-d", str(work / "eqy"),
                             str(config)], cwd=ROOT, capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    # eqy leaves a file named after its result in its work folder
    states = [name for name in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR")
              if (work / "eqy" / name).exists()]
    state = states[0] if len(states) == 1 else "ERROR"
    print(f"{options.id} {state} ({(work / 'eqy.log').relative_to(ROOT)})")
    return 0 if result.returncode == 0 and state == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
