#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# mutants.py : draw and run the one-line RTL mutants
# ----------------------------------------------------------------------------
"""Draw one-line faults into dv/mutants/table.tsv and run them.

draw UNIT COUNT TEST [--files PATTERN]
                 picks COUNT new lines of rtl/UNIT/*.sv with shuf, half of
                 them control lines and half datapath lines, and applies the
                 first operator of OPERATORS that changes each line. Rows are
                 only ever appended.
run [ID ...]     applies each row to a copy of the repository, runs the row's
                 test there, and expects it to fail. A row whose old text is
                 gone or whose copy does not build is an error, never a kill.
                 The simulation gets +stop_on_fail, with which a testbench
                 ends at its first failing check.

Before the first row of each testbench, the unchanged testbench is built
in the repository's own build folder, the one make test uses, so that the
row compiles find every object the fault does not change in the shared
ccache folder build/ccache, and a make test beside it finds the model
built. The first row then runs before the other rows of its testbench.
Each row's output goes to build/mutants/ID.log, and its wall and processor
times to build/mutants/times.txt.
"""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
LOGS = ROOT / "build" / "mutants"
STAGES = ("base", "verilate", "compile", "pre", "simulate", "post")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver", "known"]

# Fixed operator list, tried in order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=\s*'0", "<= '1"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r">>>", ">>"),
    (r"<<", ">>"),
    (r"&(?!&)", "|"),
    (r"\|(?!\|)", "&"),
    (r"\^", "&"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|pointer|ptr|last|req|gnt|grant|credit|full|empty|busy|done|"
    r"enable|start|abort|flush|halt|head|tail|error")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|logic|localparam|parameter|"
                  r"typedef|end\b|begin\b|else\s*begin|`|\)|\(|assert|assume|cover|property|"
                  r"endproperty|bind|genvar|function|endfunction|case|endcase|default)")


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({key: row.get(key, "") for key in FIELDS})


def mutate(text):
    code = text.split("//", 1)[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():] + text[len(code):]
    return None


def candidates(unit, kind, taken, pattern):
    found = []
    for path in sorted((ROOT / "rtl" / unit).glob(pattern)):
        if path.name.endswith("_checker.sv"):
            continue
        if "generated" in "".join(path.read_text().splitlines()[:5]).lower():
            continue
        relative = str(path.relative_to(ROOT))
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.match(text) or not text.strip() or (relative, str(number)) in taken:
                continue
            if mutate(text) is None:
                continue
            is_control = bool(CONTROL_WORDS.search(text.split("//", 1)[0]))
            if (kind == "control") == is_control:
                found.append(f"{relative}:{number}")
    return found


def draw(unit, count, test, pattern, start):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"][1:]) for row in rows] or [0]) + 1
    for index in range(count):
        kinds = ["control", "data"] if start == "control" else ["data", "control"]
        kind = kinds[index % 2]
        other = "data" if kind == "control" else "control"
        pool = candidates(unit, kind, taken, pattern) or candidates(unit, other, taken, pattern)
        if not pool:
            sys.exit(f"no line left to mutate in rtl/{unit}")
        picked = subprocess.run(["shuf", "-n", "1"], input="\n".join(pool), text=True,
                                capture_output=True, check=True).stdout.strip()
        relative, number = picked.rsplit(":", 1)
        old = (ROOT / relative).read_text().splitlines()[int(number) - 1]
        new = mutate(old)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": relative, "line": number,
                     "kind": kind, "old": old.strip(), "new": new.strip(), "test": test,
                     "waiver": ""})
        taken.add((relative, number))
        next_id += 1
    write_table(rows)


def cache_environment():
    """The copies lie inside this repository, so one base folder serves them all."""
    return dict(os.environ,
                CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build" / "ccache")),
                CCACHE_BASEDIR=os.environ.get("CCACHE_BASEDIR", str(ROOT)))


def build_base(row):
    """Build the unchanged testbench of a row in the repository, return its processor seconds."""
    log = LOGS / f"base_{row['id']}.log"
    with open(log, "w") as handle:
        process = subprocess.Popen([sys.executable, "dv/scripts/run_tests.py", "--all", "--build-only",
                                    "-k", f"^{row['test']}$", "-j", "1"],
                                   cwd=ROOT, env=cache_environment(), stdout=handle, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(process.pid, 0)
    return os.waitstatus_to_exitcode(status) == 0, usage.ru_utime + usage.ru_stime


def run_one(row, base=False):
    """Return the row, its state, the reason and its times in seconds."""
    times = {"wall": 0.0, "cpu": 0.0}
    started = time.monotonic()
    if base:
        built, times["base"] = build_base(row)
        if not built:
            times["cpu"] = times["base"]
            times["wall"] = time.monotonic() - started
            return row, "error", "unchanged testbench does not build", times
    work = pathlib.Path(tempfile.mkdtemp(prefix=f"mutant_{row['id']}_", dir=ROOT / "build"))
    try:
        for folder in ("rtl", "dv", "sw"):
            shutil.copytree(ROOT / folder, work / folder)
        path = work / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        number = int(row["line"]) - 1
        if number >= len(lines) or lines[number].strip() != row["old"]:
            return row, "error", "old text not found at its line", times
        indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
        lines[number] = indent + row["new"] + "\n"
        path.write_text("".join(lines))

        environment = cache_environment()
        log = LOGS / f"{row['id']}.log"
        with open(log, "w") as handle:
            process = subprocess.Popen([sys.executable, "dv/scripts/run_tests.py", "--all",
                                        "-k", f"^{row['test']}$", "-j", "1", "--plus=+stop_on_fail"],
                                       cwd=work, env=environment, stdout=handle, stderr=subprocess.STDOUT)
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
        times["cpu"] = times.get("base", 0.0) + usage.ru_utime + usage.ru_stime
        stages = work / "build" / "test" / "times.tsv"
        if stages.exists():
            for line in stages.read_text().splitlines()[1:]:
                stage, wall, cpu = line.split("\t")[2:5]
                times[stage] = times.get(stage, 0.0) + float(cpu)
        output = log.read_text(errors="replace")
        if "BUILD FAILED" in output:
            return row, "error", "mutant does not build", times
        if re.search(r"wall-clock limit|(pre command|post check) over", output):
            return row, "error", "wall-clock time-out is no kill", times
        if re.search(r"^test: 0 passed, 1 failed", output, re.M):
            return row, "killed", "", times
        if re.search(r"^test: 1 passed, 0 failed", output, re.M):
            return row, "survived", "", times
        return row, "error", "no result line from the test run", times
    finally:
        shutil.rmtree(work, ignore_errors=True)
        times["wall"] = time.monotonic() - started


def write_times(rows, times):
    lines = ["processor seconds per stage, and wall and processor seconds of each row", "",
             f"{'row':5} {'test':32} " + " ".join(f"{stage:>9}" for stage in STAGES)
             + f" {'wall':>9} {'processor':>9}"]
    for row in rows:
        spent = times[row["id"]]
        lines.append(f"{row['id']:5} {row['test']:32} "
                     + " ".join(f"{spent.get(stage, 0.0):9.0f}" for stage in STAGES)
                     + f" {spent['wall']:9.0f} {spent['cpu']:9.0f}")
    lines.append(f"{'sum':5} {'':32} "
                 + " ".join(f"{sum(times[row['id']].get(stage, 0.0) for row in rows):9.0f}" for stage in STAGES)
                 + f" {'':>9} {sum(times[row['id']]['cpu'] for row in rows):9.0f}")
    (LOGS / "times.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines), flush=True)


def run(ids, jobs):
    rows = [row for row in read_table() if not ids or row["id"] in ids]
    if not rows:
        print("mutants: the table has no row to run")
        return 1
    LOGS.mkdir(parents=True, exist_ok=True)
    outcome = {}
    times = {}

    # Later rows of a testbench wait for its first row, whose objects they reuse
    sys.path.insert(0, str(ROOT / "dv" / "scripts"))
    import run_tests
    keys = {test["name"]: run_tests.build_key(test) for test in run_tests.parse_lists(None, "all")}
    waiting = {}
    for row in rows:
        waiting.setdefault(keys.get(row["test"], row["test"]), []).append(row)
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        running = {pool.submit(run_one, later.pop(0), True) for later in waiting.values()}
        while running:
            done, running = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                row, state, reason, spent = future.result()
                outcome[row["id"]] = (state, reason)
                times[row["id"]] = spent
                print(f"{row['id']} {state:8} {row['file']}:{row['line']} {row['test']} {reason}", flush=True)
                key = keys.get(row["test"], row["test"])
                running |= {pool.submit(run_one, later) for later in waiting[key]}
                waiting[key] = []
    write_times(rows, times)
    killed = sum(1 for state, _ in outcome.values() if state == "killed")
    waived = [row for row in rows if outcome[row["id"]][0] == "survived" and row["waiver"]]
    # A waiver that rests on a passing eqy proof of the row does not count towards the two
    proved = [row for row in waived if row["waiver"].startswith("Proved equivalent by eqy")]
    known = [row for row in rows if outcome[row["id"]][0] == "survived" and row.get("known")
             and row not in waived]
    bad = [row for row in rows if outcome[row["id"]][0] != "killed" and row not in waived
           and row not in known]
    for row in waived:
        print(f"{row['id']} waived: {row['waiver']}")
    for row in known:
        print(f"{row['id']} survives, listed as a known issue: {row['known']}")
    print(f"mutants: {killed} passed, {len(bad)} failed")
    return 0 if not bad and len(waived) - len(proved) <= 2 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("unit")
    drawing.add_argument("count", type=int)
    drawing.add_argument("test")
    drawing.add_argument("--files", default="*.sv", help="file name pattern within the unit")
    drawing.add_argument("--start", choices=["control", "data"], default="control")
    running = sub.add_parser("run")
    running.add_argument("ids", nargs="*")
    running.add_argument("-j", dest="jobs", type=int, default=os.cpu_count() or 2)
    options = parser.parse_args()
    if options.command == "draw":
        draw(options.unit, options.count, options.test, options.files, options.start)
        return 0
    return run(options.ids, options.jobs)


if __name__ == "__main__":
    sys.exit(main())
