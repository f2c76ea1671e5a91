# ============================================================================
# test_check_throughput.py : terms of the throughput log checker
# ============================================================================

import pathlib
import subprocess
import sys

import pytest

CHECKER = pathlib.Path(__file__).resolve().parents[2] / "scripts" / "check_throughput.py"
SLOT_CYCLES = 245_760


def slot_table(last_llrs, latency=271_000, stall=0, start=150_258):
    lines = ["measure: slot  start cycle  period  stall (port)  last beat  last LLR  latency  blocks"]
    count = len(last_llrs)
    for slot, last_llr in enumerate(last_llrs):
        period = str(SLOT_CYCLES) if slot + 1 < count else "-"
        lines.append(f"measure: {slot:4d}  {start + slot * SLOT_CYCLES:11d}  {period:>6}  {stall:12d}  "
                     f"{last_llr - latency:9d}  {last_llr:8d}  {latency:7d}  448/448")
    lines.append(f"measure: {count} slots, {count} slot starts, {stall * count} input stall cycles, "
                 "longest period 245760 (target 245760), longest last-LLR latency 271000 "
                 "(target 491520), 0 slots with blocks missing")
    return lines


def paced_log(last_llrs, margin=4421, port_stall=0):
    lines = ["measure: pace starts at cycle 150257, slot period 245760 cycles"]
    lines += slot_table(last_llrs)
    lines.append("measure: dl slot  stall  lag  gaps  dliq stall  last dliq  margin  beats")
    for slot in range(len(last_llrs)):
        lines.append(f"measure: dl {slot:4d}  137595    4     0           0    {400_000 + slot:9d}  "
                     f"{margin:6d}  183456/183456")
    lines.append(f"measure: downlink slots {len(last_llrs)}, 1 symbol beats taken, 1 antenna beats, "
                 "0 slots late or short")
    lines.append(f"measure: CNT_IN_STALL {port_stall} at the end, {port_stall} stall cycles seen at "
                 "the port")
    return lines


def capacity_log(last_llrs, beats="183456/183456"):
    lines = slot_table(last_llrs, latency=400_000, stall=60_000)
    lines.append("measure: capacity run, input periods and latencies reported and not checked")
    lines.append("measure: dl rate slot  stall  gaps  dliq stall  last dliq  beats")
    for slot in range(len(last_llrs)):
        lines.append(f"measure: dl rate {slot:4d}  137595     0           0  {500_000 + slot:9d}  "
                     f"{beats}")
    lines.append(f"measure: downlink slots {len(last_llrs)} at the input rate, 1 symbol beats taken, "
                 "1 antenna beats, 0 slots short")
    return lines


def run(tmp_path, lines, *terms):
    log = tmp_path / "sim.log"
    log.write_text("\n".join(lines) + "\n")
    result = subprocess.run([sys.executable, str(CHECKER), *terms, str(log)],
                            capture_output=True, text=True, check=False)
    return result.returncode, result.stdout


# Periods above the slot period one by one, mean below it
UNEVEN = [662_949, 908_278, 1_154_639, 1_400_321, 1_646_000, 1_891_700, 2_128_549, 2_372_312]


def test_paced_mean_below_target_passes(tmp_path):
    code, out = run(tmp_path, paced_log(UNEVEN), "--terms", "paced")
    assert code == 0, out
    assert "244194.7 per slot over 7" in out


def test_paced_mean_above_target_fails(tmp_path):
    last = [662_949 + slot * (SLOT_CYCLES + 1) for slot in range(8)]
    code, out = run(tmp_path, paced_log(last), "--terms", "paced")
    assert code == 1 and "mean output period 245761.0" in out


@pytest.mark.parametrize("change", ["stall", "margin", "unparsed", "missing row", "no stall count"])
def test_paced_faults_fail(tmp_path, change):
    lines = paced_log(UNEVEN, port_stall=4 if change == "stall" else 0,
                      margin=-1 if change == "margin" else 4421)
    if change == "unparsed":
        lines[3] = lines[3].replace("448/448", "448 of 448")
    if change == "missing row":
        del lines[4]
    if change == "no stall count":
        lines = [line for line in lines if "CNT_IN_STALL" not in line]
    code, out = run(tmp_path, lines, "--terms", "paced")
    assert code == 1, out


def test_latency_above_limit_fails(tmp_path):
    lines = paced_log(UNEVEN)
    lines = [line.replace("  271000  448/448", "  491521  448/448") for line in lines]
    code, out = run(tmp_path, lines, "--terms", "paced")
    assert code == 1 and "latency 491521" in out


def test_capacity_terms(tmp_path):
    steady = [450_000 + slot * 245_000 for slot in range(6)]
    assert run(tmp_path, capacity_log(steady), "--terms", "capacity")[0] == 0
    slow = [450_000 + slot * 246_000 for slot in range(6)]
    assert run(tmp_path, capacity_log(slow), "--terms", "capacity")[0] == 1
    short = capacity_log(steady, beats="183000/183456")
    assert run(tmp_path, short, "--terms", "capacity")[0] == 1
    assert run(tmp_path, paced_log(steady), "--terms", "capacity")[0] == 1


def test_terms_follow_the_log(tmp_path):
    assert run(tmp_path, paced_log(UNEVEN))[0] == 0
    assert "capacity terms met" in run(tmp_path, capacity_log(UNEVEN[:6]))[1]


def test_full_rate_terms_keep_per_slot_periods(tmp_path):
    code, out = run(tmp_path, slot_table(UNEVEN), "--terms", "full")
    assert code == 1 and "slot 2: output period 246361" in out
