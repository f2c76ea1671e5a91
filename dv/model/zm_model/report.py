# ============================================================================
# report.py : mismatch log and exit status of the checkers
# ============================================================================

class CheckError(Exception):
    """A dump that is missing or cannot be parsed."""


class Report:
    def __init__(self, unit, limit=10):
        self.unit = unit
        self.limit = limit
        self.compared = 0
        self.mismatches = 0
        self.notes = []

    def compare(self, expected, seen, case):
        self.compared += 1
        if expected == seen:
            return True
        self.mismatches += 1
        if self.mismatches <= self.limit:
            print(f"MISMATCH {self.unit}: {case}: expected {expected}, seen {seen}")
        return False

    def fail(self, message):
        self.mismatches += 1
        if self.mismatches <= self.limit:
            print(f"MISMATCH {self.unit}: {message}")

    def finish(self):
        if self.compared == 0 and self.mismatches == 0:
            print(f"{self.unit} bit-exact check: FAILED, nothing was compared")
            return 1
        if self.mismatches:
            print(f"{self.unit} bit-exact check: FAILED, {self.mismatches} mismatches "
                  f"in {self.compared} words")
            return 1
        print(f"{self.unit} bit-exact check: passed, {self.compared} words")
        return 0


def read_lines(path):
    try:
        with open(path) as handle:
            lines = [line.split("#", 1)[0].strip() for line in handle]
    except OSError as error:
        raise CheckError(f"cannot read {path}: {error.strerror}")
    return [(number, line) for number, line in enumerate(lines, 1) if line]


def run(unit, main):
    """Call main(report) and turn every dump problem into a failed check."""
    report = Report(unit)
    try:
        main(report)
    except CheckError as error:
        print(f"{unit} bit-exact check: FAILED, {error}")
        return 1
    return report.finish()


def hex_field(text, digits, path, number):
    if len(text) != digits:
        raise CheckError(f"{path}:{number}: field '{text}' is not {digits} hex digits")
    try:
        return int(text, 16)
    except ValueError:
        raise CheckError(f"{path}:{number}: field '{text}' is not hexadecimal")


def int_fields(line, count, path, number, at_least=False):
    words = line.split()
    if (len(words) < count) if at_least else (len(words) != count):
        raise CheckError(f"{path}:{number}: expected {count} fields, found {len(words)}")
    try:
        return [int(word) for word in words]
    except ValueError:
        raise CheckError(f"{path}:{number}: non-integer field")

