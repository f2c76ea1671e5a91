#!/usr/bin/env python3
# ============================================================================
# measure_iteration.py : uncoded BER per pass, bit-true against double
# ============================================================================
"""Compare the uncoded BER of every pass of the bit-true model with the IB-DFE.

Both receivers see the same slot: the small build, two-bit converters, one
DFT-spread QPSK job on every layer. The bit-true figures come from the model
zm_model (the LLR codes of each pass), not from the RTL. The script exits with
status 1 when a pass's Eb/N0 at BER 1e-2 or 1e-3 differs by more than the
tolerance, when pass 2 is not below pass 1, or when a crossing is not found.
"""

import argparse
import multiprocessing
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import gen_top_case  # noqa: E402
from zm_ideal import constellation, link  # noqa: E402
from zm_ideal.measure_ber import crossing  # noqa: E402
from zm_model import top  # noqa: E402
from zm_model.memory import parse_stream  # noqa: E402

TARGETS = (1e-2, 1e-3)


def case_definition(args, snr_db):
    return {
        "description": "Iteration gain",
        "snr_db": snr_db,
        "adc_bits": 2,
        "gain_spread_db": 0.0,
        "descriptors": [{
            "tag": 1, "slot_num": 1, "last_in_slot": 1, "waveform": "dfts", "prb_start": 0,
            "prb_count": args.prb_count, "num_layers": "all", "granule": args.granule,
            "modulation": [2], "passes": args.passes,
        }],
        "slots": [{"slot_num": 1}],
    }


def bit_true_errors(memory, beats, settings, job, passes):
    """Bit errors of every pass from the model's LLR codes."""
    desc = top.read_descriptor(memory, gen_top_case.UL_RING_BASE)
    slot = parse_stream(beats, settings.num_ant)[0]
    tables = top.job_tables(memory, desc, settings)
    errors = np.zeros(passes, dtype=np.int64)

    def count(pass_number, symbol, layer, codes):
        decided = (np.asarray(codes).reshape(-1) < 0).astype(np.int8)
        errors[pass_number] += np.count_nonzero(decided != job.bits[symbol, layer])

    top.multi_pass(desc, settings, tables[:4], tables[4], slot, top.DeltaLanes(),
                   codes_seen=count)
    return errors


def double_errors(beats, settings, job, args):
    """Bit errors of every pass of the double-precision IB-DFE on the same samples."""
    slot = parse_stream(beats, settings.num_ant)[0]
    count = job.desc.subcarriers()
    first = 12 * job.desc.prb_start
    samples = slot.samples[:, first:first + count]
    exponents = np.repeat(slot.exponents[:, job.desc.prb_start:
                                         job.desc.prb_start + job.desc.prb_count], 12, axis=1)
    received = (samples[..., 0] + 1j * samples[..., 1]) * 2.0**exponents
    received = received / gen_top_case.SAMPLE_SCALE
    adc_gain, variance = job.receiver
    channel = job.channel * adc_gain[None, :, None]
    ideal = link.Job(num_ant=settings.num_ant, num_layer=job.desc.num_layers,
                     prb_count=job.desc.prb_count, bits_per_symbol=(2,), dft_spread=True,
                     passes=args.passes, granule=args.granule)
    errors = np.zeros(args.passes, dtype=np.int64)
    for record in link.detect(ideal, received, channel, variance):
        for layer, llr in enumerate(record["llr"]):
            sent = np.stack([job.bits[symbol, layer] for symbol in range(14)])
            errors[record["pass"]] += np.count_nonzero(constellation.hard_bits(llr) != sent)
    return errors


def run_point(task):
    args, ebn0, seed = task
    num_ant, num_layer = top.BUILDS["small"]
    snr_db = link.ebn0_to_snr_db(ebn0, 2, num_ant)
    case = case_definition(args, snr_db)
    config, memory, beats, jobs = gen_top_case.build_case(case, "small", seed)
    settings = top.Settings(num_ant, num_layer, config["ul_ring_base"],
                            config["ul_ring_size"], config["ul_desc_count"],
                            config["pivot_min"], config["resid_bound"])
    job = jobs[0]
    bits = sum(job.bits[key].size for key in job.bits)
    return (ebn0, bit_true_errors(memory, beats, settings, job, args.passes),
            double_errors(beats, settings, job, args), bits)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ebn0", type=float, nargs="+",
                        default=list(np.arange(3.0, 12.5, 1.0)))
    parser.add_argument("--slots", type=int, default=1)
    parser.add_argument("--passes", type=int, default=4)
    parser.add_argument("--prb-count", type=int, default=270)
    parser.add_argument("--granule", type=int, default=12)
    parser.add_argument("--tolerance", type=float, default=0.5)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()

    tasks = [(args, ebn0, args.seed + 1000 * slot + row)
             for row, ebn0 in enumerate(args.ebn0) for slot in range(args.slots)]
    with multiprocessing.Pool(min(args.jobs, 3)) as pool:
        results = pool.map(run_point, tasks)

    points = len(args.ebn0)
    model = np.zeros((points, args.passes))
    ideal = np.zeros((points, args.passes))
    total = np.zeros(points)
    for ebn0, bit_true, double, bits in results:
        row = args.ebn0.index(ebn0)
        model[row] += bit_true
        ideal[row] += double
        total[row] += bits
    model /= total[:, None]
    ideal /= total[:, None]

    print(f"Bit-true model (zm_model) against double-precision IB-DFE (zm_ideal), small build, "
          f"DFT-s QPSK on {args.prb_count} PRBs, granule {args.granule}, 2-bit inputs, "
          f"{args.slots} slot(s) per point, seed {args.seed}. No figure comes from the RTL.")
    print("Eb/N0 dB  " + "  ".join(f"model p{p + 1}  double p{p + 1}"
                                   for p in range(args.passes)))
    for row, ebn0 in enumerate(args.ebn0):
        print(f"{ebn0:8.2f}  " + "  ".join(f"{model[row, p]:9.2e}  {ideal[row, p]:9.2e}"
                                           for p in range(args.passes)))

    misses = []
    for target in TARGETS:
        for p in range(args.passes):
            at_model = crossing(args.ebn0, model[:, p], target)
            at_ideal = crossing(args.ebn0, ideal[:, p], target)
            difference = at_model - at_ideal
            print(f"BER {target:.0e} pass {p + 1}: bit-true {at_model:6.2f} dB, "
                  f"double {at_ideal:6.2f} dB, difference {difference:+.2f} dB")
            if not abs(difference) <= args.tolerance:
                misses.append(f"pass {p + 1} at BER {target:.0e} differs by {difference:+.2f} dB")
        if args.passes > 1:
            first = crossing(args.ebn0, model[:, 0], target)
            second = crossing(args.ebn0, model[:, 1], target)
            if not second < first:
                misses.append(f"pass 2 is not below pass 1 at BER {target:.0e}")
    if args.passes > 1:
        for row, ebn0 in enumerate(args.ebn0):
            if model[row, 0] > 0 and not model[row, 1] < model[row, 0]:
                misses.append(f"pass 2 is not below pass 1 at {ebn0:.2f} dB")
    for miss in misses:
        print(f"MISS: {miss}")
    print("measure-iteration: " + ("FAIL" if misses else "PASS"))
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
