#!/usr/bin/env python3
# ============================================================================
# check_gram.py : bit-exact check of zm_gram dumps
# ============================================================================

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from zm_model import fixed, gram, report  # noqa: E402
from zm_model.report import CheckError  # noqa: E402

CLIENT_FIRSTPASS = 1
CLIENT_DOWNLINK = 2
ROW_DIGITS = 129
BEAT_DIGITS = 74

# gram_req_t and the tag of gram_beat_t, least significant field first
REQUEST_FIELDS = (("job_tag", 8), ("buffer", 1), ("num_layers", 5), ("chan_exp", 8),
                  ("first_granule", 10), ("num_granules", 10), ("granule", 4))
BEAT_FIELDS = (("beat", 5), ("exp", 8), ("client", 2), ("job_tag", 8), ("granule", 10),
               ("buffer", 1), ("num_layers", 5), ("error", 1))


def unpack(word, fields):
    values = {}
    for name, width in fields:
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def signed8(value):
    return value - 256 if value & 0x80 else value


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def read_requests(path):
    requests = []
    for number, line in report.read_lines(path):
        request = unpack(report.hex_field(line, 12, path, number), REQUEST_FIELDS)
        request["chan_exp"] = signed8(request["chan_exp"])
        request["line"] = number
        requests.append(request)
    return requests


def read_rows(path):
    rows = []
    for number, line in report.read_lines(path):
        if len(line) != ROW_DIGITS:
            raise CheckError(f"{path}:{number}: row of {len(line)} hex digits, expected "
                             f"{ROW_DIGITS}")
        error = report.hex_field(line[0], 1, path, number)
        data = report.hex_field(line[1:], ROW_DIGITS - 1, path, number)
        rows.append((number, error & 1, data))
    return rows


def row_parts(data):
    words = [(data >> (32 * layer)) & 0xFFFFFFFF for layer in range(gram.ROW_LAYERS)]
    parts = np.array([fixed.unpack_cplx16(word) for word in words], dtype=np.int64)
    return parts[:, 0], parts[:, 1]


def expected_matrices(requests, rows, rows_path, client, options):
    """Expected beats per matrix and the store words and done beats of every job."""
    matrices = {}
    store = []
    done = []
    cursor = 0
    noise_beats = options.ant // 16
    for request in requests:
        weights = e_max = None
        noise_error = 0
        first_row = cursor
        if client == CLIENT_FIRSTPASS:
            beats = take(rows, cursor, noise_beats, rows_path, request)
            cursor += noise_beats
            variances = []
            for antenna in range(options.ant):
                word = (beats[antenna // 16][2] >> (32 * (antenna % 16))) & 0xFFFFFF
                variances.append(fixed.unpack_ufloat(word))
            noise_error = max(beat[1] for beat in beats)
            weights, e_max = gram.antenna_weights(variances)
        for position in range(request["num_granules"]):
            granule_rows = take(rows, cursor, options.ant, rows_path, request)
            cursor += options.ant
            parts = [row_parts(row[2]) for row in granule_rows]
            h_re = np.array([part[0] for part in parts])
            h_im = np.array([part[1] for part in parts])
            g_re, g_im, exp_g, c_re, c_im = gram.granule_gram(
                h_re, h_im, request["num_layers"], options.layers, request["chan_exp"],
                weights, e_max)
            # Slot granules count four subcarriers, so an uplink granule of 12 takes three
            step = 3 if client == CLIENT_FIRSTPASS and request["granule"] == 12 else 1
            granule = (request["first_granule"] + step * position) & 0x3FF
            tag = {"error": noise_error | max(row[1] for row in granule_rows),
                   "num_layers": request["num_layers"], "buffer": request["buffer"],
                   "granule": granule, "job_tag": request["job_tag"], "client": client}
            key = (client, request["job_tag"], granule, request["buffer"])
            source = (f"{'uplink' if client == CLIENT_FIRSTPASS else 'downlink'} request "
                      f"line {request['line']} (chan_exp {request['chan_exp']}, num_layers "
                      f"{request['num_layers']}), granule {granule} from rows "
                      f"{granule_rows[0][0]}..{granule_rows[-1][0]}")
            matrices.setdefault(key, []).append(
                {"tag": tag, "exp": exp_g & 0xFF, "g_re": g_re, "g_im": g_im, "source": source,
                 "first_row": first_row})
            if client == CLIENT_FIRSTPASS:
                for word in range(options.ant // 4):
                    data = 0
                    for r in range(4):
                        row = 0
                        for layer in range(gram.ROW_LAYERS):
                            antenna = 4 * word + r
                            row |= fixed.pack_cplx16(c_re[antenna, layer],
                                                     c_im[antenna, layer]) << (32 * layer)
                        data |= row << (512 * r)
                    address = gram.store_address(request["buffer"], granule, word, options.ant)
                    store.append((address, data, source))
        if client == CLIENT_FIRSTPASS:
            done.append(((gram.store_exponent(e_max, request["chan_exp"]) & 0xFF) << 9
                         | request["buffer"] << 8 | request["job_tag"],
                         f"uplink request line {request['line']}"))
    if cursor != len(rows):
        raise CheckError(f"{rows_path}: {len(rows) - cursor} rows beyond the requests")
    return matrices, store, done


def take(rows, start, count, path, request):
    if start + count > len(rows):
        raise CheckError(f"{path}: rows end inside the job of request line {request['line']}")
    return rows[start:start + count]


# ----------------------------------------------------------------------------
# Dumps
# ----------------------------------------------------------------------------
def read_gram(path):
    """Matrices seen on each port, grouped by the last flag."""
    ports = {0: [], 1: []}
    current = {0: [], 1: []}
    for number, line in report.read_lines(path):
        words = line.split()
        if len(words) != 5 or words[0] != "G":
            raise CheckError(f"{path}:{number}: expected 'G cycle port last beat'")
        port = int(words[2])
        if port not in ports:
            raise CheckError(f"{path}:{number}: port {port}")
        last = int(words[3])
        current[port].append((number, last, report.hex_field(words[4], BEAT_DIGITS, path,
                                                              number)))
        if last:
            ports[port].append(current[port])
            current[port] = []
    for port in ports:
        if current[port]:
            raise CheckError(f"{path}: port {port} ends inside a matrix")
    return ports


def check_matrix(result, expected, beats, options, port):
    entries = gram.upper_triangle(options.layers)
    per_beat = options.ant // 8
    count = len(entries) // per_beat
    if len(beats) != count:
        result.fail(f"gram.txt:{beats[0][0]}: matrix of {len(beats)} beats, expected {count}")
        return
    for index, (number, last, word) in enumerate(beats):
        fields = unpack(word >> 256, BEAT_FIELDS)
        seen_tag = {name: fields[name] for name in expected["tag"]}
        result.compare((expected["tag"], expected["exp"], index, int(index == count - 1)),
                       (seen_tag, fields["exp"], fields["beat"], last),
                       f"gram.txt:{number} port {port} {expected['source']} (tag, exp, beat, "
                       f"last)")
        for i in range(8):
            re, im = fixed.unpack_cplx16((word >> (32 * i)) & 0xFFFFFFFF)
            if i >= per_beat:
                result.compare((0, 0), (re, im), f"gram.txt:{number} unused entry {i}")
                continue
            p, q = entries[per_beat * index + i]
            result.compare((int(expected["g_re"][p, q]), int(expected["g_im"][p, q])), (re, im),
                           f"gram.txt:{number} port {port} {expected['source']} entry ({p},{q})")


def check(result, options):
    events = [line.split() for _, line in report.read_lines("events.txt")]
    resets = sum(1 for words in events if words and words[0] == "R")

    ul_matrices, store, done = expected_matrices(read_requests("ul_req.hex"),
                                                 read_rows("ul_rows.hex"), "ul_rows.hex",
                                                 CLIENT_FIRSTPASS, options)
    dl_matrices, _, _ = expected_matrices(read_requests("dl_req.hex"), read_rows("dl_rows.hex"),
                                          "dl_rows.hex", CLIENT_DOWNLINK, options)
    expected = {**ul_matrices, **dl_matrices}
    if not expected:
        raise CheckError("no request in ul_req.hex or dl_req.hex")

    # every matrix once per port, or at most once per reset epoch after a reset
    for port, seen_list in read_gram("gram.txt").items():
        used = {}
        for beats in seen_list:
            fields = unpack(beats[0][2] >> 256, BEAT_FIELDS)
            key = (fields["client"], fields["job_tag"], fields["granule"], fields["buffer"])
            candidates = expected.get(key)
            if not candidates:
                result.fail(f"gram.txt:{beats[0][0]} port {port}: matrix {key} was never "
                            f"requested")
                continue
            turn = used.get(key, 0)
            used[key] = turn + 1
            if turn >= len(candidates) and not resets:
                result.fail(f"gram.txt:{beats[0][0]} port {port}: matrix {key} repeated")
                continue
            check_matrix(result, candidates[min(turn, len(candidates) - 1)], beats, options,
                         port)
        if not resets:
            for key, candidates in expected.items():
                if port == 1 and key[0] == CLIENT_DOWNLINK:
                    continue
                if used.get(key, 0) < len(candidates):
                    result.fail(f"port {port}: matrix {key} from {candidates[0]['source']} "
                                f"never left")

    # channel store words and store_done beats in job order
    seen_store = []
    for number, line in report.read_lines("store.txt"):
        words = line.split()
        if len(words) != 4 or words[0] != "C":
            raise CheckError(f"store.txt:{number}: expected 'C cycle addr data'")
        seen_store.append((number, int(words[2]), report.hex_field(words[3], 512, "store.txt",
                                                                    number)))
    seen_done = []
    for number, line in report.read_lines("done.txt"):
        words = line.split()
        if len(words) != 3 or words[0] != "D":
            raise CheckError(f"done.txt:{number}: expected 'D cycle done'")
        seen_done.append((number, report.hex_field(words[2], 5, "done.txt", number)))

    if resets:
        by_address = {}
        for address, data, source in store:
            by_address.setdefault(address, []).append(data)
        for number, address, data in seen_store:
            result.compare(True, data in by_address.get(address, []),
                           f"store.txt:{number} address {address} matches a modelled word")
        done_words = {word for word, _ in done}
        for number, word in seen_done:
            result.compare(True, word in done_words,
                           f"done.txt:{number} gram_done_t {word:05x} matches a modelled job")
        return
    if len(seen_store) != len(store):
        result.fail(f"store.txt has {len(seen_store)} words, expected {len(store)}")
    for (number, address, data), (want_address, want_data, source) in zip(seen_store, store):
        result.compare(want_address, address, f"store.txt:{number} {source} address")
        result.compare(first_difference(want_data, data), None,
                       f"store.txt:{number} {source} first differing part (row, layer, part, "
                       f"expected, seen)")
    if len(seen_done) != len(done):
        result.fail(f"done.txt has {len(seen_done)} beats, expected {len(done)}")
    for (number, word), (want, source) in zip(seen_done, done):
        result.compare(f"{want:05x}", f"{word:05x}", f"done.txt:{number} {source} gram_done_t")


def first_difference(expected, seen):
    """(row, layer, part, expected, seen) of the first differing 16-bit part, or None."""
    for part in range(128):
        want = (expected >> (16 * part)) & 0xFFFF
        got = (seen >> (16 * part)) & 0xFFFF
        if want != got:
            row, offset = divmod(part, 32)
            layer, half = divmod(offset, 2)
            return row, layer, "im" if half else "re", want, got
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ant", type=int, default=64, choices=(32, 64))
    parser.add_argument("--layers", type=int, default=16, choices=(8, 16))
    options = parser.parse_args()
    return report.run("zm_gram", lambda result: check(result, options))


if __name__ == "__main__":
    sys.exit(main())
