#!/usr/bin/env python3
# ============================================================================
# gen_dl_burst.py : one uplink slot run twice, downlink burst beside it
# ============================================================================
"""Write a case whose uplink slot is sent twice, with the downlink beside the second.

The case definition holds one descriptor and one slot, and "repeat_run"
gives the tag and slot number of the second run. The second run reads the
same channel and noise tables and carries the same samples, so the two runs
differ only in their tags, slot numbers, slot-store buffers and spill sets.
The second descriptor is posted once the first run has completed.
"""

import argparse
import dataclasses
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import gen_top_case  # noqa: E402
from gen_dl_case import add_downlink, write_downlink  # noqa: E402
from zm_model.memory import Beat  # noqa: E402

SLOT_START_BIT = 64
SLOT_NUM_SHIFT = 65


def repeat_run(case, config, memory, beats, jobs):
    """Add the second run's descriptor and slot to the ring, stream and settings."""
    if len(case["descriptors"]) != 1 or len(case["slots"]) != 1 or "repeat_run" not in case:
        raise SystemExit("a repeated run needs one descriptor, one slot and repeat_run")
    if 0 not in jobs:
        raise SystemExit("the descriptor of the first run is not a transmitted uplink job")
    second = dataclasses.replace(jobs[0].desc, tag=case["repeat_run"]["tag"],
                                 slot_num=case["repeat_run"]["slot_num"])
    if config["ul_ring_size"] < 2:
        raise SystemExit("the uplink ring holds fewer than two descriptors")
    memory.write_words(config["ul_ring_base"] + 64, second.words())

    user = beats[0].user & ~(0xFF << SLOT_NUM_SHIFT) | (second.slot_num & 0xFF) << SLOT_NUM_SHIFT
    if not user >> SLOT_START_BIT & 1:
        raise SystemExit("the stream does not begin with a slot start")
    repeated = [Beat(user, beats[0].last, beats[0].data)] + list(beats[1:])
    config["ul_desc_count"] = 2
    config["slots"] = 2
    config["cpl_ring_size"] = gen_top_case.ring_size(3)
    config["watchdog_cycles"] += 2 * len(repeated)
    config["model_posts"] = [(1, 0), (1, 1)]
    return beats + repeated


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--case", default="dl_burst_feedback")
    parser.add_argument("--build", choices=sorted(gen_top_case.top.BUILDS), default="small")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    args = parser.parse_args()

    case = gen_top_case.load_case(args.case)
    config, memory, beats, jobs = gen_top_case.build_case(case, args.build, args.seed)
    beats = repeat_run(case, config, memory, beats, jobs)
    result = gen_top_case.expected(config, memory, beats, case)
    config["expect_drop_slots"] = result.dropped_slots
    downlink = add_downlink(case, args.seed, config, memory)
    gen_top_case.write_case(args.out, config, memory, beats, result)
    write_downlink(args.out, downlink)
    print(f"{args.case} {args.build} seed {args.seed}: {len(result.blocks)} LLR blocks, "
          f"{len(result.completions)} completions, {len(beats)} stream beats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
