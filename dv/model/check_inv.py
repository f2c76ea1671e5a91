#!/usr/bin/env python3
# ============================================================================
# check_inv.py : bit-exact check of zm_inv dumps
# ============================================================================

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from zm_model import inv, report  # noqa: E402
from zm_model.report import CheckError  # noqa: E402

ROW_LAYERS = 16
ENTRIES = ROW_LAYERS * (ROW_LAYERS + 1) // 2


def signed(value, width):
    return value - (1 << width) if value & (1 << (width - 1)) else value


def hex_values(line, count, path, number):
    words = line.split()
    if len(words) != count:
        raise CheckError(f"{path}:{number}: expected {count} fields, found {len(words)}")
    try:
        return [int(word, 16) for word in words]
    except ValueError:
        raise CheckError(f"{path}:{number}: field is not hexadecimal")


# ----------------------------------------------------------------------------
# Dumps
# ----------------------------------------------------------------------------
def read_requests(path):
    requests = []
    for number, line in report.read_lines(path):
        values = hex_values(line, 8 + ROW_LAYERS + 2 * ENTRIES, path, number)
        gram = [[(0, 0)] * ROW_LAYERS for _ in range(ROW_LAYERS)]
        cursor = 8 + ROW_LAYERS
        for p in range(ROW_LAYERS):
            for q in range(p, ROW_LAYERS):
                gram[p][q] = (signed(values[cursor], 16), signed(values[cursor + 1], 16))
                cursor += 2
        requests.append({"line": number, "tag": tuple(values[0:4]), "num_layers": values[4],
                         "gram_exp": signed(values[5], 8), "diag_mant": values[6],
                         "diag_exp": signed(values[7], 8),
                         "layer_scale": values[8:8 + ROW_LAYERS], "gram": gram})
    return requests


def read_modes(path, requests):
    """inv_mode and neumann_factors of every request, exact mode without the file."""
    if not pathlib.Path(path).is_file():
        return
    lines = list(report.read_lines(path))
    if len(lines) != len(requests):
        raise CheckError(f"{path}: {len(lines)} lines for {len(requests)} requests")
    for request, (number, line) in zip(requests, lines):
        request["inv_mode"], request["neumann_factors"] = hex_values(line, 2, path, number)


def read_settings(path):
    """pivot_min and resid_bound as the testbench programmed them."""
    settings = {}
    for number, line in report.read_lines(path):
        words = line.split()
        if words[0] == "pivot_min" and len(words) == 2:
            settings["pivot_min"] = hex_values(" ".join(words[1:]), 1, path, number)[0]
        elif words[0] == "resid_bound" and len(words) == 3:
            mant, exp = hex_values(" ".join(words[1:]), 2, path, number)
            settings["resid_bound"] = (mant, signed(exp, 8))
        else:
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
    if set(settings) != {"pivot_min", "resid_bound"}:
        raise CheckError(f"{path}: pivot_min or resid_bound is missing")
    return settings


def read_accepted(path):
    epochs = [[]]
    for number, line in report.read_lines(path):
        if line == "reset":
            epochs.append([])
            continue
        try:
            epochs[-1].append(int(line))
        except ValueError:
            raise CheckError(f"{path}:{number}: '{line}' is neither an index nor 'reset'")
    return epochs


def read_results(path, size, resets):
    """Results of size beats, rows from size - 1 down to 0."""
    results = []
    current = []
    for number, line in report.read_lines(path):
        # the testbench marks each reset here as well, and a result cut by it is dropped
        if line == "reset" and resets:
            current = []
            continue
        values = hex_values(line, 13 + 2 * ROW_LAYERS, path, number)
        beat = {"line": number, "tag": tuple(values[0:4]), "row": values[4],
                "row_exp": signed(values[5], 8), "diag": (values[6], signed(values[7], 8)),
                "fallback": values[8], "singular_count": values[9],
                "ill_conditioned": values[10], "residual": (values[11], signed(values[12], 8)),
                "x": [(signed(values[13 + 2 * q], 16), signed(values[14 + 2 * q], 16))
                      for q in range(ROW_LAYERS)]}
        if beat["row"] != size - 1 - len(current):
            if not resets:
                raise CheckError(f"{path}:{number}: row {beat['row']} where row "
                                 f"{size - 1 - len(current)} was due")
            current = []
            if beat["row"] != size - 1:
                continue
        current.append(beat)
        if len(current) == size:
            results.append(current)
            current = []
    if current and not resets:
        raise CheckError(f"{path}: the last result has {len(current)} of {size} beats")
    return results


# ----------------------------------------------------------------------------
# Comparison
# ----------------------------------------------------------------------------
def compare_result(result, request, beats, options, settings):
    size = options.layers
    model = inv.invert(request, size, settings["pivot_min"], settings["resid_bound"])
    source = f"request line {request['line']} tag {request['tag']}"
    for beat in beats:
        p = beat["row"]
        where = f"results.hex:{beat['line']} {source} row {p}"
        result.compare(request["tag"], beat["tag"], f"{where} tag")
        result.compare((model["row_exp"][p], model["diag"][p], model["fallback"],
                        model["singular_count"], model["ill_conditioned"], model["residual"]),
                       (beat["row_exp"], beat["diag"], beat["fallback"], beat["singular_count"],
                        beat["ill_conditioned"], beat["residual"]),
                       f"{where} (row_exp, diag, fallback, singular_count, ill_conditioned, "
                       f"residual)")
        for q in range(ROW_LAYERS):
            want = model["x"][p][q] if p <= q < size else (0, 0)
            result.compare(want, beat["x"][q], f"{where} x[{p}][{q}]")


def check(result, options):
    requests = read_requests("requests.hex")
    read_modes("modes.hex", requests)
    settings = read_settings("settings.txt")
    epochs = read_accepted("accepted.txt")
    resets = len(epochs) - 1
    results = read_results("results.hex", options.layers, resets)
    if not requests:
        raise CheckError("requests.hex holds no request")

    # results follow acceptance order, and only work accepted before the last reset may be lost
    order = [(epoch, index) for epoch, indices in enumerate(epochs) for index in indices]
    cursor = 0
    for beats in results:
        while cursor < len(order):
            epoch, index = order[cursor]
            if index >= len(requests):
                raise CheckError(f"accepted.txt names request {index}, requests.hex has "
                                 f"{len(requests)}")
            if requests[index]["tag"] == beats[0]["tag"] or epoch == resets:
                break
            cursor += 1
        if cursor >= len(order):
            result.fail(f"results.hex:{beats[0]['line']}: result with tag {beats[0]['tag']} "
                        f"matches no accepted request")
            return
        compare_result(result, requests[order[cursor][1]], beats, options, settings)
        cursor += 1
    missing = [index for epoch, index in order[cursor:] if epoch == resets]
    if missing:
        result.fail(f"{len(missing)} requests accepted after the last reset have no result, "
                    f"the first is request {missing[0]}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--layers", type=int, default=16, choices=(8, 16))
    options = parser.parse_args()
    return report.run("zm_inv", lambda result: check(result, options))


if __name__ == "__main__":
    sys.exit(main())
