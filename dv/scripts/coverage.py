#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# coverage.py : merge and check the coverage of make test
# ----------------------------------------------------------------------------
"""Merge the coverage of the tests of make test and check it.

Reads the coverage.dat of every simulation of run_tests.py --coverage in
build/cov, merges them with verilator_coverage into build/cov/merged.dat and
writes build/cov/merged.info and the annotated sources in build/cov/annotated.

Line and branch figures count the design files of rtl/zm_files.f, checkers
excluded. A line is a source line of a block, hit when a block or branch on
it ran. A branch point is one block, if or else arm or case item, summed over
instances and parameter sets. The cover points of the verification plan are
read from the user coverage. The check fails below the limit on lines or
branch points, on a plan point not hit and not excluded, on a missing
coverage file and on an exclusion that matches nothing.
"""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
COVERAGE = ROOT / "build" / "cov"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
LIMIT = 90.0

sys.path.insert(0, str(ROOT / "dv" / "scripts"))
import run_tests  # noqa: E402

# Plan point, then the cover properties or covergroup bins that count it
PLAN = [
    ("Reset in an APB setup phase", ["reset_in_apb_setup"]),
    ("Reset in an APB access phase", ["reset_in_apb_access"]),
    ("Stream beats back to back", ["beats_back_to_back"]),
    ("Read returned out of order", ["read_out_of_order"]),
    ("Read and write in an error range", ["read_error_response", "write_error_response"]),
    ("Job ring halted and resumed", ["job_ring_resumed"]),
    ("Stall on every stream port", ["stall_ul_samples", "stall_llr", "stall_dl_symbols",
                                    "stall_dl_samples"]),
    ("Every status code in a completion",
     [f"completion_status_cg.status.{name}" for name in (
         "ok", "aborted", "slot_missing", "input_error", "axi_error", "rej_type", "rej_prb",
         "rej_layers", "rej_passes", "rej_granule", "rej_mod", "rej_overlap", "rej_last",
         "rej_jobs", "rej_dup", "rej_factors", "rej_done")]),
    ("Erasure block with and without error", ["erasure_with_error", "erasure_without_error"]),
    ("Every DFT size class and modulation",
     [f"job_modulation_cg.kind.{wave}_{mod}" for wave in ("ofdm", "dfts")
      for mod in ("qpsk", "qam16", "qam64", "qam256")]
     + [f"dft_size_cg.size.{size}" for size in ("two", "three", "five", "both")]),
    ("Neumann fallback to exact", ["neumann_fallback"]),
]


def file_list(path, seen):
    """The .sv files of a Verilator file list and of the lists it names."""
    files = []
    words = (ROOT / path).read_text().split()
    for index, word in enumerate(words):
        if word.endswith(".sv") and words[index - 1] != "-f":
            files.append(word)
        elif word == "-f" and words[index + 1] not in seen:
            seen.add(words[index + 1])
            files += file_list(words[index + 1], seen)
    return files


def design_files():
    checkers = set(file_list("rtl/zm_checkers.f", set()))
    return [f for f in dict.fromkeys(file_list("rtl/zm_files.f", set())) if f not in checkers]


def simulations():
    """Run folder of every simulation of make test, as run_tests.py groups them."""
    folders = {}
    for test in run_tests.parse_lists(None, ""):
        stimulus = (run_tests.build_key(test), test.get("pre", ""), test.get("plus", ""),
                    test.get("timeout", "900"))
        folders.setdefault(stimulus, test["name"])
    return [COVERAGE / "run" / name for name in folders.values()]


def read_points(path):
    """Coverage points of a Verilator coverage file as (fields, count)."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        found = re.match(r"C '(.*)' (\d+)$", line)
        if not found:
            if line.startswith("C "):
                sys.exit(f"coverage: cannot parse line of {path}: {line[:80]}")
            continue
        fields = dict(item.split("\x02", 1) for item in found.group(1).split("\x01") if item)
        points.append((fields, int(found.group(2))))
    return points


def lines_of(fields):
    lines = {int(fields["l"])}
    for part in fields.get("S", "").split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions():
    """Excluded source lines and plan points, each with its reason."""
    lines = {}
    points = {}
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        where = f"{EXCLUSIONS.relative_to(ROOT)}:{number}"
        if words[0] == "cover" and len(words) == 3:
            points[words[1]] = (words[2], where)
            continue
        found = re.match(r"(\S+):(\d+)(?:-(\d+))?$", words[0])
        if not found or len(words) < 2:
            sys.exit(f"coverage: {where}: need 'file:line[-line] reason' or 'cover name reason'")
        first = int(found.group(2))
        last = int(found.group(3) or first)
        for line in range(first, last + 1):
            lines[(found.group(1), line)] = (" ".join(words[1:]), where)
    return lines, points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--limit", type=float, default=LIMIT)
    options = parser.parse_args()
    errors = []

    data = []
    for folder in simulations():
        if (folder / "coverage.dat").exists():
            data.append(folder / "coverage.dat")
        else:
            errors.append(f"no coverage data in {folder.relative_to(ROOT)}")
    if not data:
        print("coverage: no coverage data, run make coverage")
        return 1
    merged = COVERAGE / "merged.dat"
    for command in (["verilator_coverage", "--write", str(merged), *map(str, data)],
                    ["verilator_coverage", "--write-info", str(COVERAGE / "merged.info"),
                     str(merged)],
                    ["verilator_coverage", "--annotate", str(COVERAGE / "annotated"),
                     "--annotate-min", "1", str(merged)]):
        run = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if run.returncode != 0:
            print(run.stdout + run.stderr)
            print(f"coverage: {command[0]} {command[1]} failed")
            return 1

    design = set(design_files())
    excluded_lines, excluded_points = read_exclusions()
    used = set()

    # Branch points summed over instances, lines hit by any point on them
    branches = collections.Counter()
    lines = {}
    user = collections.Counter()
    for fields, count in read_points(merged):
        kind = fields.get("t", "")
        if kind in ("user", "covergroup"):
            name = fields["h"] if kind == "covergroup" else fields["o"]
            user[name] += count
            continue
        source = fields.get("f", "")
        if kind not in ("line", "branch") or source not in design:
            continue
        where = (source, int(fields["l"]))
        if where in excluded_lines:
            used.add(where)
            continue
        branches[(source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))] += count
        for line in lines_of(fields):
            if (source, line) in excluded_lines:
                used.add((source, line))
                continue
            lines[(source, line)] = lines.get((source, line), 0) + count

    for where, (reason, place) in excluded_lines.items():
        if where not in used:
            errors.append(f"{place}: exclusion {where[0]}:{where[1]} matches no coverage point")

    def unit(source):
        parts = pathlib.PurePath(source).parts
        return parts[1] if len(parts) > 2 else "top"

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in lines.items():
        table[unit(source)][0] += count > 0
        table[unit(source)][1] += 1
    for (source, *_), count in branches.items():
        table[unit(source)][2] += count > 0
        table[unit(source)][3] += 1
    excluded_count = collections.Counter(unit(source) for source, _ in excluded_lines)

    print(f"{'unit':10} {'lines':>15} {'%':>6} {'branch points':>15} {'%':>6} {'excl. lines':>11}")
    for name in sorted(table):
        line_hit, line_total, branch_hit, branch_total = table[name]
        print(f"{name:10} {line_hit:7}/{line_total:<7} {percent(line_hit, line_total):6.1f} "
              f"{branch_hit:7}/{branch_total:<7} {percent(branch_hit, branch_total):6.1f} "
              f"{excluded_count[name]:11}")
    line_hit, line_total, branch_hit, branch_total = (sum(row[i] for row in table.values())
                                                      for i in range(4))
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"{'total':10} {line_hit:7}/{line_total:<7} {line_percent:6.1f} "
          f"{branch_hit:7}/{branch_total:<7} {branch_percent:6.1f} {len(excluded_lines):11}")

    print()
    print(f"{'cover point':52} {'count':>9}")
    for point, names in PLAN:
        for name in names:
            count = user.get(name)
            if name in excluded_points:
                state = f"excluded ({excluded_points[name][0]})"
            elif count is None:
                state = "MISSING"
                errors.append(f"cover point {name} ({point}) not in the coverage data")
            elif count == 0:
                state = "NOT HIT"
                errors.append(f"cover point {name} ({point}) not hit")
            else:
                state = ""
            print(f"{name:52} {'-' if count is None else count:>9} {state}")
    for name in excluded_points:
        if not any(name in names for _, names in PLAN):
            errors.append(f"exclusion of cover point {name}, which the plan does not have")

    missed = sorted(where for where, count in lines.items() if count == 0)
    (COVERAGE / "missed_lines.txt").write_text("".join(f"{f}:{l}\n" for f, l in missed))
    missed_branches = sorted(key for key, count in branches.items() if count == 0)
    (COVERAGE / "missed_branches.txt").write_text(
        "".join(f"{f}:{l} column {n} {o}\n" for f, l, n, o in missed_branches))

    if line_percent < options.limit:
        errors.append(f"line coverage {line_percent:.1f}% below {options.limit}%")
    if branch_percent < options.limit:
        errors.append(f"branch coverage {branch_percent:.1f}% below {options.limit}%")
    for error in errors:
        print(f"coverage: {error}")
    print(f"coverage: {len(data)} simulations merged, "
          f"{'FAILED' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
