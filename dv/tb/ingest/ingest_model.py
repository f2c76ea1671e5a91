# ============================================================================
# ingest_model.py : reference model of the antenna stream rules
# ============================================================================

NUM_SYMBOL = 14
ACCEPTED, DROPPED, CORRUPT, STRAY = 0, 1, 2, 3


class Beat:
    __slots__ = ("gap", "last", "start", "slot", "mark", "exp", "data")

    def __init__(self, gap, last, start, slot, mark, exp, data):
        self.gap, self.last, self.start, self.slot = gap, last, start, slot
        self.mark, self.exp, self.data = mark, exp, data

    def line(self):
        return (f"B {self.gap} {self.last} {self.start} {self.slot} {self.mark} "
                f"{self.exp:016x} {self.data}")


RESET = "X"


def read_stream(path):
    entries = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split()
            if not words:
                continue
            if words[0] == "X":
                entries.append(RESET)
            elif words[0] == "B" and len(words) == 8:
                entries.append(Beat(int(words[1]), int(words[2]), int(words[3]), int(words[4]),
                                    int(words[5]), int(words[6], 16), words[7].lower()))
            else:
                raise ValueError(f"{path}:{number}: unparsed line")
    return entries


def read_answers(path):
    answers = []
    with open(path) as handle:
        for raw in handle:
            words = raw.split()
            if words:
                answers.append((int(words[0]), int(words[1])))
    return answers


class Model:
    """Runs the stream through the framing rules of the unit."""

    def __init__(self, num_ant, num_sc):
        self.groups = num_ant // 16
        self.num_sc = num_sc
        self.queries = []
        self.events = []
        self.dones = []
        self.log = []
        self.rows = {}
        self.exps = {}

    def run(self, entries, answers):
        state = "idle"
        answer_index = 0
        buffer = symbol = group = sc = 0
        opened = False
        slot = 0
        for entry in entries:
            if entry is RESET:
                state = "idle"
                opened = False
                self.log.append(("reset",))
                continue
            beat = entry
            # A slot start inside a slot ends it and begins the next slot
            if state == "write" and beat.start:
                self.events.append((CORRUPT, buffer, slot))
                if opened:
                    self.log.append(("return", buffer, symbol))
                opened = False
                state = "discard"
            if state in ("idle", "discard"):
                if beat.start:
                    self.queries.append(beat.slot)
                    accept, answer_buffer = answers[answer_index]
                    answer_index += 1
                    slot = beat.slot
                    if accept:
                        self.events.append((ACCEPTED, answer_buffer, slot))
                        state = "write"
                        buffer, symbol, group, sc = answer_buffer, 0, 0, 0
                        opened = False
                    else:
                        self.events.append((DROPPED, None, slot))
                        state = "discard"
                        continue
                else:
                    if state == "idle":
                        self.events.append((STRAY, 0, 0))
                    state = "discard"
                    continue
            # A beat of an accepted slot
            if beat.last != (sc == self.num_sc - 1):
                self.events.append((CORRUPT, buffer, slot))
                if opened:
                    self.log.append(("return", buffer, symbol))
                opened = False
                state = "discard"
                continue
            if sc == 0 and group == 0:
                self.log.append(("open", buffer, symbol, beat.mark))
                opened = True
            self.rows[(buffer, symbol, sc, group)] = beat.data
            if sc % 12 == 0:
                self.exps[(buffer, symbol, sc // 12, group)] = beat.exp
            if sc == self.num_sc - 1:
                sc = 0
                if group == self.groups - 1:
                    group = 0
                    self.dones.append((buffer, symbol))
                    self.log.append(("done", buffer, symbol))
                    opened = False
                    symbol += 1
                    if symbol == NUM_SYMBOL:
                        state = "idle"
                else:
                    group += 1
            else:
                sc += 1
        self.answers_used = answer_index
        return self
