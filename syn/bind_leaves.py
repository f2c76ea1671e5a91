#!/usr/bin/env python3
# ============================================================================
# bind_leaves.py : leaf instances of a unit netlist bound to their runs
# ============================================================================
"""Rename each leaf instance of a flat unit netlist to the run of its parameter set."""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^\s*module\s+\\?([\w$.\[\]]+)", re.MULTILINE)
OVERRIDE = re.compile(r"\.(\w+)\(([^()]*)\)")


class BindError(Exception):
    pass


def literal(text):
    """Integer value of a Verilog constant such as 32'd16 or 1'h1."""
    match = re.fullmatch(r"\s*(?:\d+)?'s?([bdho])([0-9a-fA-F_]+)\s*|\s*(\d+)\s*", text)
    if match is None:
        raise BindError(f"parameter value {text} not understood")
    if match.group(3) is not None:
        return int(match.group(3))
    base = {"b": 2, "d": 10, "h": 16, "o": 8}[match.group(1)]
    return int(match.group(2).replace("_", ""), base)


def cell_name(variant):
    return re.sub(r"\W", "_", variant)


def bind(leaves, unit):
    counts = {variant: 0 for variant, _, _ in leaves}
    modules = sorted({module for _, module, _ in leaves}, key=len, reverse=True)
    instance = re.compile(
        r"^(\s*)\\?(" + "|".join(re.escape(module) for module in modules) + r")\s*"
        r"(#\((?:[^()]|\([^()]*\))*\))?\s*(?=\\?\S+\s*\()",
        re.MULTILINE,
    )

    # Timing reads no parameter overrides, so each instance names the cell of
    # the parameter set it was synthesized with
    def rename(match):
        indent, module, block = match.groups()
        overrides = {name: literal(value) for name, value in OVERRIDE.findall(block or "")}
        for variant, leaf_module, params in leaves:
            if leaf_module == module and all(overrides.get(k) == v for k, v in params.items()):
                counts[variant] += 1
                return f"{indent}{cell_name(variant)} "
        raise BindError(f"no leaf run for {module} with {overrides}")

    unit = instance.sub(rename, unit)
    for variant, count in counts.items():
        if count == 0:
            raise BindError(f"no instance of {variant} in the unit")
    return unit, counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--counts", required=True)
    parser.add_argument("--leaf", nargs=3, action="append", default=[],
                        metavar=("VARIANT", "MODULE", "PARAMS"),
                        help="leaf run and the parameters it was synthesized with")
    parser.add_argument("unit", help="netlist of the unit with the leaves as black boxes")
    args = parser.parse_args()

    try:
        leaves = []
        for variant, module, params in args.leaf:
            pairs = (item.split("=") for item in params.split())
            leaves.append((variant, module, {name: literal(value) for name, value in pairs}))

        # Each leaf instance in a flat unit netlist stands for one instance of
        # the design, which the cell count relies on
        unit = Path(args.unit).read_text()
        if len(MODULE.findall(unit)) != 1:
            raise BindError(f"{args.unit} is not flat")
        unit, counts = bind(leaves, unit) if leaves else (unit, {})
    except (OSError, BindError) as error:
        print(f"bind_leaves: {error}", file=sys.stderr)
        return 1

    Path(args.out).write_text(unit)
    Path(args.counts).write_text("".join(f"{cell_name(v)} {count}\n" for v, count in counts.items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
