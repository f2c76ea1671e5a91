#!/usr/bin/env python3
# ============================================================================
# summary.py : synthesis figures of one unit from the flow reports
# ============================================================================
"""Collect cells, area, memory, run time and worst setup path of one unit, or
print the table of several units from their summaries (--table)."""

import argparse
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def find(pattern, text, name):
    match = re.search(pattern, text, re.MULTILINE)
    if match is None:
        raise ReportError(f"no {name} in the report")
    return match


def read_stat(path):
    text = Path(path).read_text()
    area = float(find(r"Chip area for (?:top )?module '\\?[\w$]+':\s*([\d.]+)", text, "chip area").group(1))
    cells = find(r"^\s*(?:Number of cells:\s*(\d+)|(\d+)\s+[\d.E+-]*\s*cells)\s*$", text, "cell count")
    return int(cells.group(1) or cells.group(2)), area


def read_macros(path, libs):
    """Count of each macro in a cell report and its area from the Liberty views."""
    text = Path(path).read_text()
    counts = {}
    for count, name in re.findall(r"^\s*(\d+)\s+\S+\s+(fake\w+)\s*$", text, re.MULTILINE):
        counts[name] = counts.get(name, 0) + int(count)
    areas = {}
    for lib in libs:
        if Path(lib).name.startswith("fake"):
            lib_text = Path(lib).read_text()
            cell = find(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", lib_text, f"cell in {lib}").group(1)
            areas[cell] = float(find(r"^\s*area\s*:\s*([\d.]+)", lib_text, f"area in {lib}").group(1))
    for name in counts:
        if name not in areas:
            raise ReportError(f"no Liberty view of macro {name}")
    return {name: (count, areas[name]) for name, count in counts.items()}


def read_time(path):
    """Peak memory in kB and wall-clock time in seconds of one measured command."""
    text = Path(path).read_text()
    peak_kb = int(find(r"Maximum resident set size \(kbytes\):\s*(\d+)", text, "peak memory").group(1))
    status = int(find(r"Exit status:\s*(\d+)", text, "exit status").group(1))
    if status != 0:
        raise ReportError(f"{path}: the command exited with status {status}")
    clock = find(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\):\s*([\d:.]+)", text, "run time")
    seconds = 0.0
    for part in clock.group(1).split(":"):
        seconds = 60 * seconds + float(part)
    return peak_kb, seconds


def read_counts(path):
    counts = {}
    for line in Path(path).read_text().splitlines():
        name, count = line.split()
        counts[name] = int(count)
    return counts


def read_timing(path):
    text = Path(path).read_text()
    slack = float(find(r"^worst slack max\s+(-?[\d.]+)", text, "worst slack").group(1))
    tns = float(find(r"^tns max\s+(-?[\d.]+)", text, "total negative slack").group(1))
    start = find(r"^Startpoint:\s*(\S+)", text, "startpoint").group(1)
    end = find(r"^Endpoint:\s*(\S+)", text, "endpoint").group(1)
    arrival = float(find(r"^\s*(-?[\d.]+)\s+data arrival time", text, "arrival").group(1))
    return slack, tns, start, end, arrival


def read_internal(path):
    text = Path(path).read_text()
    return float(find(r"^internal worst slack max\s+(-?[\d.]+)", text, "internal worst slack").group(1))


def read_summary(path):
    fields = {}
    for line in Path(path).read_text().splitlines():
        name, _, value = line.partition(" ")
        fields[name] = value.strip()
    return fields


def table(build, units):
    """One row per unit. A unit without a summary or with negative slack fails."""
    status = 0
    print(f"{'unit':<14} {'cells':>10} {'worst_ps':>9} {'internal_ps':>11}  result")
    for unit in units:
        path = Path("build/synth") / f"{unit}-{build}" / "summary.txt"
        try:
            fields = read_summary(path)
            cells = int(fields["cells"])
            slack = float(fields["worst_setup_slack_ps"])
            internal = float(fields["internal_setup_slack_ps"])
        except (OSError, KeyError, ValueError) as error:
            print(f"{unit:<14} {'-':>10} {'-':>9} {'-':>11}  no figures ({error})")
            status = 1
            continue
        result = "meets the clock" if slack >= 0 else "misses the clock"
        if slack < 0:
            status = 1
        print(f"{unit:<14} {cells:>10} {slack:>9.1f} {internal:>11.1f}  {result}")
    return status


def main():
    if "--table" in sys.argv[1:]:
        parser = argparse.ArgumentParser(description=__doc__)
        parser.add_argument("--table", action="store_true", required=True)
        parser.add_argument("--build", required=True)
        parser.add_argument("units", nargs="+")
        args = parser.parse_args()
        return table(args.build, args.units)

    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--stat", required=True)
    parser.add_argument("--time", required=True)
    parser.add_argument("--timing", required=True)
    parser.add_argument("--timing-time", required=True)
    parser.add_argument("--leaf", nargs=5, action="append", default=[],
                        metavar=("CELL", "STAT", "TIME", "TIMING", "TIMING_TIME"),
                        help="leaf block synthesized once, with its reports")
    parser.add_argument("--leaf-counts", help="instances of each leaf in the unit")
    parser.add_argument("--libs", default="", help="Liberty files of the run, for macro areas")
    args = parser.parse_args()

    try:
        cells, area = read_stat(args.stat)
        macros = read_macros(args.stat, args.libs.split())
        peak_kb, seconds = read_time(args.time)
        timing_kb, timing_seconds = read_time(args.timing_time)
        slack, tns, start, end, arrival = read_timing(args.timing)
        internal = read_internal(args.timing)
        counts = read_counts(args.leaf_counts) if args.leaf else {}

        # A leaf's own paths repeat in each of its instances
        for name, stat, time, timing, timing_time in args.leaf:
            if name not in counts:
                raise ReportError(f"no instance count of {name}")
            leaf_cells, leaf_area = read_stat(stat)
            for macro, (count, macro_area) in read_macros(stat, args.libs.split()).items():
                known = macros.get(macro, (0, macro_area))[0]
                macros[macro] = (known + counts[name] * count, macro_area)
            cells += counts[name] * (leaf_cells - 1)
            area += counts[name] * leaf_area
            leaf_kb, leaf_seconds = read_time(time)
            peak_kb = max(peak_kb, leaf_kb)
            seconds += leaf_seconds
            leaf_timing_kb, leaf_timing_seconds = read_time(timing_time)
            timing_kb = max(timing_kb, leaf_timing_kb)
            timing_seconds += leaf_timing_seconds
            leaf_slack, leaf_tns, leaf_start, leaf_end, leaf_arrival = read_timing(timing)
            tns += counts[name] * leaf_tns
            internal = min(internal, leaf_slack)
            if leaf_slack < slack:
                slack, arrival = leaf_slack, leaf_arrival
                start, end = f"{name}/{leaf_start}", f"{name}/{leaf_end}"
    except (OSError, ValueError, ReportError) as error:
        print(f"summary: {args.unit}-{args.build}: {error}", file=sys.stderr)
        return 1

    macro_area = sum(count * each for count, each in macros.values())
    macro_list = ", ".join(f"{count} {name}" for name, (count, _) in sorted(macros.items()))
    rows = [
        ("unit", args.unit),
        ("build", args.build),
        ("cells", f"{cells}"),
        ("area_um2", f"{area:.1f}"),
        ("logic_area_um2", f"{area - macro_area:.1f}"),
        ("macro_area_um2", f"{macro_area:.1f}"),
        ("macros", macro_list or "none"),
        ("peak_memory_mb", f"{peak_kb / 1024:.0f}"),
        ("run_time_s", f"{seconds:.0f}"),
        ("timing_memory_mb", f"{timing_kb / 1024:.0f}"),
        ("timing_time_s", f"{timing_seconds:.0f}"),
        ("worst_setup_slack_ps", f"{slack:.1f}"),
        ("total_negative_slack_ps", f"{tns:.1f}"),
        ("internal_setup_slack_ps", f"{internal:.1f}"),
        ("worst_path_arrival_ps", f"{arrival:.1f}"),
        ("worst_path_start", start),
        ("worst_path_end", end),
    ]
    for name, value in rows:
        print(f"{name:<24} {value}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
