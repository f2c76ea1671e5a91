#!/usr/bin/env python3
# ============================================================================
# check_share.py : downlink share figures of a top-level run
# ============================================================================
"""Read the share lines of a top-level log and check that the guarantee was met and used.

The bound checkers of zm_inv and zm_gram fail the simulation on a grant
against the arbitration rules. This check adds that the rule was actually
reached: the downlink waited behind the full share of uplink grants at
least once in each unit, and never behind more.
"""

import argparse
import pathlib
import re
import sys

INV = re.compile(r"^share: zm_inv (\d+) downlink grants, (\d+) by the share, (\d+) during a "
                 r"feedback re-inversion, (\d+) uplink grants while the downlink waited, "
                 r"longest run (\d+)\s*$")
GRAM = re.compile(r"^share: zm_gram (\d+) downlink granules, (\d+) gaps checked, (\d+) with the "
                  r"full share of uplink granules, longest run (\d+)\s*$")
SHARE = re.compile(r"^dl_share (\d+)\s*$")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("log", nargs="?", default="sim.log", type=pathlib.Path)
    parser.add_argument("--config", default="case/config.txt", type=pathlib.Path)
    args = parser.parse_args()

    if not args.log.is_file() or not args.config.is_file():
        print(f"share: no log {args.log} or no configuration {args.config}")
        return 1
    lines = args.log.read_text(errors="replace").splitlines()
    inv = [match.groups() for match in map(INV.match, lines) if match]
    gram = [match.groups() for match in map(GRAM.match, lines) if match]
    share = [match.group(1) for match in map(SHARE.match, args.config.read_text().splitlines())
             if match]
    if len(inv) != 1 or len(gram) != 1 or len(share) != 1:
        print("share: the zm_inv line, the zm_gram line or the dl_share setting is missing")
        return 1
    share = max(1, int(share[0]))
    inv_grants, inv_share, _, _, inv_run = map(int, inv[0])
    gram_granules, gram_gaps, gram_full, gram_run = map(int, gram[0])

    failures = []
    if inv_grants == 0 or gram_granules == 0:
        failures.append("no downlink grant in zm_inv or zm_gram")
    if inv_run > share - 1:
        failures.append(f"zm_inv passed {inv_run} uplink grants while the downlink waited")
    if gram_run > share - 1:
        failures.append(f"zm_gram passed {gram_run} uplink granules while the downlink waited")
    if inv_share == 0:
        failures.append("zm_inv never granted the downlink by its share")
    if gram_full == 0:
        failures.append("zm_gram never passed the full share of uplink granules")
    print(f"share: N = {share}, zm_inv {inv_grants} downlink grants of which {inv_share} by the "
          f"share, longest run {inv_run}; zm_gram {gram_granules} downlink granules, "
          f"{gram_gaps} gaps checked, {gram_full} at the full share, longest run {gram_run}")
    for failure in failures:
        print(f"share: FAILED, {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
