# ============================================================================
# memory.py : sparse 64-byte beat memory and antenna stream framing
# ============================================================================

import dataclasses

import numpy as np

BEAT_BYTES = 64
NUM_SUBCARRIER = 3276
NUM_PRB = 273
NUM_SYMBOL = 14


class Memory:
    """System memory as 512-bit beats, little-endian, unlisted beats zero."""

    def __init__(self):
        self.beats = {}
        self.error_ranges = []

    def write(self, addr, data):
        data = bytes(data)
        if addr % BEAT_BYTES or len(data) % BEAT_BYTES:
            raise ValueError("memory writes are whole beats")
        for offset in range(0, len(data), BEAT_BYTES):
            self.beats[addr + offset] = int.from_bytes(data[offset:offset + BEAT_BYTES], "little")

    def write_words(self, addr, words):
        data = b"".join(int(word & 0xFFFFFFFF).to_bytes(4, "little") for word in words)
        data += bytes(-len(data) % BEAT_BYTES)
        self.write(addr, data)

    def read(self, addr, length):
        first = addr - addr % BEAT_BYTES
        last = addr + length
        chunks = []
        for beat in range(first, last, BEAT_BYTES):
            chunks.append(self.beats.get(beat, 0).to_bytes(BEAT_BYTES, "little"))
        data = b"".join(chunks)
        return data[addr - first:addr - first + length]

    def read_words(self, addr, count):
        data = self.read(addr, 4 * count)
        return [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(count)]

    def fails(self, addr, length):
        """True when a beat of the range lies in an error range."""
        first = addr - addr % BEAT_BYTES
        last = addr + length - 1
        return any(first <= high and low <= last for low, high in self.error_ranges)

    def lines(self):
        for addr in sorted(self.beats):
            yield f"{addr:016x} {self.beats[addr]:0128x}"


# ----------------------------------------------------------------------------
# Antenna stream
# ----------------------------------------------------------------------------
@dataclasses.dataclass
class Beat:
    user: int
    last: int
    data: int

    def line(self):
        return f"{self.user:020x} {self.last} {self.data:0128x}"


@dataclasses.dataclass
class SlotInput:
    slot_num: int
    samples: np.ndarray
    exponents: np.ndarray
    corrupt: bool = False
    complete: bool = False
    error_symbol: int = None

    def fail(self, position, groups):
        """Mark a framing error whose first missing beat is at position."""
        self.corrupt = True
        self.error_symbol = position // (NUM_SUBCARRIER * groups)


def slot_beats(slot_num, samples, exponents, num_ant):
    """Beats of one slot from samples (14, 3276, NUM_ANT, 2) and exponents (14, 273, NUM_ANT)."""
    beats = []
    groups = num_ant // 16
    lanes = np.arange(16)
    for symbol in range(NUM_SYMBOL):
        for group in range(groups):
            antennas = slice(16 * group, 16 * group + 16)
            parts = samples[symbol, :, antennas, :].astype(np.int64) & 0xFFFF
            words = parts[:, :, 0] | parts[:, :, 1] << 16
            exp_words = (exponents[symbol, :, antennas].astype(np.int64) & 0xF) << (4 * lanes)
            exp_values = [int(value) for value in exp_words.sum(axis=1)]
            for subcarrier in range(NUM_SUBCARRIER):
                data = int.from_bytes(words[subcarrier].astype("<u4").tobytes(), "little")
                user = exp_values[subcarrier // 12]
                if symbol == 0 and group == 0 and subcarrier == 0:
                    user |= 1 << 64 | (slot_num & 0xFF) << 65
                beats.append(Beat(user, int(subcarrier == NUM_SUBCARRIER - 1), data))
    return beats


def parse_stream(beats, num_ant):
    """Slots of the antenna stream with framing errors marked (interface section 4.4).

    A slot start inside a slot ends the open slot with a framing error, and
    its beat is the first beat of the new slot, whose own tlast check it
    then meets.
    """
    groups = num_ant // 16
    per_slot = NUM_SYMBOL * groups * NUM_SUBCARRIER
    slots = []
    current = None
    position = 0
    for beat in beats:
        slot_start = beat.user >> 64 & 1
        if slot_start:
            if current is not None and not current.complete and not current.corrupt:
                current.fail(position, groups)
            current = SlotInput(beat.user >> 65 & 0xFF,
                                np.zeros((NUM_SYMBOL, NUM_SUBCARRIER, num_ant, 2), np.int64),
                                np.zeros((NUM_SYMBOL, NUM_PRB, num_ant), np.int64))
            slots.append(current)
            position = 0
        if current is None or current.corrupt or current.complete:
            continue

        subcarrier = position % NUM_SUBCARRIER
        group = position // NUM_SUBCARRIER % groups
        symbol = position // (NUM_SUBCARRIER * groups)
        if beat.last != int(subcarrier == NUM_SUBCARRIER - 1):
            current.fail(position, groups)
            continue
        raw = np.frombuffer(beat.data.to_bytes(64, "little"), dtype="<i2").reshape(16, 2)
        current.samples[symbol, subcarrier, 16 * group:16 * group + 16] = raw
        if subcarrier % 12 == 0:
            nibbles = [(beat.user >> (4 * lane)) & 0xF for lane in range(16)]
            current.exponents[symbol, subcarrier // 12, 16 * group:16 * group + 16] = nibbles
        position += 1
        if position == per_slot:
            current.complete = True
    if current is not None and not current.complete and not current.corrupt:
        current.fail(position, groups)
    return slots
