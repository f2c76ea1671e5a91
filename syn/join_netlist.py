#!/usr/bin/env python3
# ============================================================================
# join_netlist.py : unit netlist joined with its leaf netlists
# ============================================================================
"""Join the netlists of the leaf blocks and of the unit for timing."""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^\s*module\s+\\?([\w$.\[\]]+)", re.MULTILINE)
OVERRIDE = re.compile(r"\.(\w+)\(([^()]*)\)")


class JoinError(Exception):
    pass


def literal(text):
    """Integer value of a Verilog constant such as 32'd16 or 1'h1."""
    match = re.fullmatch(r"\s*(?:\d+)?'s?([bdho])([0-9a-fA-F_]+)\s*|\s*(\d+)\s*", text)
    if match is None:
        raise JoinError(f"parameter value {text} not understood")
    if match.group(3) is not None:
        return int(match.group(3))
    base = {"b": 2, "d": 10, "h": 16, "o": 8}[match.group(1)]
    return int(match.group(2).replace("_", ""), base)


def netlist_name(variant):
    return re.sub(r"\W", "_", variant)


def join(leaves, unit):
    """Rename each leaf instance to the netlist of its parameter set."""
    counts = {variant: 0 for variant, _, _ in leaves}
    modules = sorted({module for _, module, _ in leaves}, key=len, reverse=True)
    instance = re.compile(
        r"^(\s*)\\?(" + "|".join(re.escape(module) for module in modules) + r")\s*"
        r"(#\((?:[^()]|\([^()]*\))*\))?\s*(?=\\?\S+\s*\()",
        re.MULTILINE,
    )

    def rename(match):
        indent, module, block = match.groups()
        overrides = {name: literal(value) for name, value in OVERRIDE.findall(block or "")}
        for variant, leaf_module, params in leaves:
            if leaf_module == module and all(overrides.get(k) == v for k, v in params.items()):
                counts[variant] += 1
                return f"{indent}{netlist_name(variant)} "
        raise JoinError(f"no leaf netlist for {module} with {overrides}")

    unit = instance.sub(rename, unit)
    for variant, count in counts.items():
        if count == 0:
            raise JoinError(f"no instance of {variant} in the unit")
    return unit, counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--counts", required=True)
    parser.add_argument("--leaf", nargs=4, action="append", default=[],
                        metavar=("VARIANT", "MODULE", "NETLIST", "PARAMS"),
                        help="leaf netlist and the parameters it was synthesized with")
    parser.add_argument("unit", help="netlist of the unit with the leaves as black boxes")
    args = parser.parse_args()

    try:
        leaves = []
        parts = []
        for variant, module, path, params in args.leaf:
            text = Path(path).read_text()
            if MODULE.findall(text) != [module]:
                raise JoinError(f"{path} is not one module {module}")
            text = MODULE.sub(lambda m: m.group(0).replace(module, netlist_name(variant)), text, count=1)
            parts.append(text)
            pairs = (item.split("=") for item in params.split())
            leaves.append((variant, module, {name: literal(value) for name, value in pairs}))

        # Each leaf instance in a flat unit netlist stands for one instance of
        # the design, which the cell count relies on
        unit = Path(args.unit).read_text()
        if len(MODULE.findall(unit)) != 1:
            raise JoinError(f"{args.unit} is not flat")
        unit, counts = join(leaves, unit) if leaves else (unit, {})
        parts.append(unit)
    except (OSError, JoinError) as error:
        print(f"join_netlist: {error}", file=sys.stderr)
        return 1

    Path(args.out).write_text("\n".join(parts))
    Path(args.counts).write_text("".join(f"{variant} {count}\n" for variant, count in counts.items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
