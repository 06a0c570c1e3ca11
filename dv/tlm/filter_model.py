# Remote-sharer filter model

import re
from dataclasses import dataclass
from pathlib import Path

DEFS_FILE = Path(__file__).resolve().parents[2] / "rtl" / "include" / "mcb_defs.vh"


def read_localparam(name):
    match = re.search(rf"localparam\s+integer\s+{name}\s*=\s*(\d+)\s*;", DEFS_FILE.read_text())
    if match is None:
        raise KeyError(f"{name} not found in {DEFS_FILE.name}")
    return int(match.group(1))


LINE_SHIFT = read_localparam("MCB_LINE_OFFSET_W")
WAYS = read_localparam("MCB_FILTER_WAYS")

# Proxy operations
ALLOC = 0
UPDATE = 1
RELEASE = 2
OP_NAMES = {ALLOC: "ALLOC", UPDATE: "UPDATE", RELEASE: "RELEASE"}

# Response status
HIT = 0
ALLOCATED = 1
VICTIM = 2
RETRY = 3
MISS = 1
ALLOC_STATUS_NAMES = {HIT: "HIT", ALLOCATED: "ALLOCATED", VICTIM: "VICTIM", RETRY: "RETRY"}
UPDATE_STATUS_NAMES = {HIT: "HIT", MISS: "MISS"}


def status_name(op, status):
    names = ALLOC_STATUS_NAMES if op == ALLOC else UPDATE_STATUS_NAMES
    return names.get(status, str(status))


@dataclass
class Way:
    line: int
    presence: int
    unique: int = 0
    reserved: bool = False
    touched: int = 0

    def describe(self, busy=False):
        flags = "".join(flag for flag, on in (("B", busy), ("R", self.reserved)) if on)
        return f"line {self.line:#x} p{self.presence:b} u{self.unique}{(' ' + flags) if flags else ''}"


@dataclass(frozen=True)
class Outcome:
    status: int
    presence: int
    unique: int
    eligible: tuple = ()


class FilterSet:
    """Valid ways of one set, keyed by line, and the line touched last by the pseudo-LRU."""

    def __init__(self):
        self.ways = {}
        self.recent = None

    def snapshot(self):
        return {line: (way.presence, way.unique) for line, way in self.ways.items()}


class FilterModel:
    """Set contents and busy marks of mcb_filter at operation level.

    Way positions are not modelled. The design names its victim, and the
    model checks that choice against the eligibility rules and two tree
    pseudo-LRU properties. The way touched last is never chosen while another
    way is eligible. With every way eligible, each tree level on the victim's
    path has a sibling subtree touched more recently than the victim, so at
    least log2(WAYS) other ways were touched after it.

    A busy mark belongs to a request tag and names a line, which stands for
    its way because a marked way is never victimised or invalidated. A way is
    busy while any mark names it.
    """

    def __init__(self, sets, presence_width, ways=WAYS):
        self.sets = sets
        self.ways = ways
        self.presence_width = presence_width
        self.presence_mask = (1 << presence_width) - 1
        self.has_unique = presence_width > 1
        self.contents = {}
        self.marks = {}
        self.touches = 0
        self.levels = ways.bit_length() - 1

    # Addressing
    @staticmethod
    def line_of(address):
        return address >> LINE_SHIFT

    def index_of(self, line):
        return line % self.sets

    def set_of(self, line):
        index = self.index_of(line)
        if index not in self.contents:
            self.contents[index] = FilterSet()
        return self.contents[index]

    def lookup(self, line):
        way = self.set_of(line).ways.get(line)
        if way is None:
            return False, 0, 0
        return True, way.presence, way.unique

    def snapshot(self, index):
        entry = self.contents.get(index)
        return entry.snapshot() if entry else {}

    # Busy marks
    def busy(self, line):
        return line in self.marks.values()

    def marked_tags(self, line):
        return sorted(tag for tag, marked in self.marks.items() if marked == line)

    def eligible(self, way):
        return not way.reserved and not self.busy(way.line)

    def free(self, tag):
        """Clear one tag's mark, as the free port does; return the line it named."""
        return self.marks.pop(tag, None)

    def describe_set(self, line):
        entry = self.set_of(line)
        busy = set(self.marks.values())
        return ", ".join(way.describe(way.line in busy) for way in entry.ways.values()) or "empty"

    # Proxy ALLOC; one refused a victim answers RETRY where it would have named one
    def predict_alloc(self, line, no_victim=False):
        entry = self.set_of(line)
        way = entry.ways.get(line)
        if way is not None:
            return Outcome(HIT, way.presence, way.unique)
        if len(entry.ways) < self.ways:
            return Outcome(ALLOCATED, 0, 0)
        eligible = tuple(candidate.line for candidate in entry.ways.values() if self.eligible(candidate))
        return Outcome(VICTIM if eligible and not no_victim else RETRY, 0, 0, eligible)

    def alloc(self, line, set_mask, tag, victim_line=None, no_victim=False):
        """Apply an ALLOC. For a VICTIM outcome the caller passes the design's victim."""
        outcome = self.predict_alloc(line, no_victim)
        entry = self.set_of(line)
        set_mask &= self.presence_mask
        self.touches += 1
        if outcome.status == HIT:
            way = entry.ways[line]
            way.presence |= set_mask
            way.touched = self.touches
        elif outcome.status == ALLOCATED:
            entry.ways[line] = Way(line, set_mask, 0, touched=self.touches)
        elif outcome.status == VICTIM:
            del entry.ways[victim_line]
            entry.ways[line] = Way(line, set_mask, 0, reserved=True, touched=self.touches)
        if outcome.status != RETRY:
            self.marks[tag] = line
            entry.recent = line
        return outcome

    def victim_faults(self, line, victim_line):
        """Reasons why victim_line is not a legal victim for an ALLOC of line."""
        entry = self.set_of(line)
        if self.index_of(victim_line) != self.index_of(line):
            return [f"victim {victim_line:#x} is in set {self.index_of(victim_line)}, not set {self.index_of(line)}"]
        way = entry.ways.get(victim_line)
        if way is None:
            return [f"victim {victim_line:#x} is not valid in set {self.index_of(line)}"]
        faults = []
        if self.busy(victim_line):
            faults.append(f"victim {victim_line:#x} is busy (marked by tags {self.marked_tags(victim_line)})")
        if way.reserved:
            faults.append(f"victim {victim_line:#x} is reserved")
        others = [candidate for candidate in entry.ways.values() if self.eligible(candidate) and candidate.line != victim_line]
        if victim_line == entry.recent and others:
            faults.append(
                f"victim {victim_line:#x} is the way touched last while {len(others)} other ways are eligible"
            )
        if len(entry.ways) == self.ways and all(self.eligible(candidate) for candidate in entry.ways.values()):
            newer = sum(1 for candidate in entry.ways.values() if candidate.touched > way.touched)
            if newer < self.levels:
                faults.append(
                    f"victim {victim_line:#x} has only {newer} ways touched after it with every way eligible, "
                    f"a tree of {self.ways} ways needs {self.levels}"
                )
        return faults

    # UPDATE, RELEASE and the snoop-engine update. A proxy UPDATE with mark marks the way it hits
    # when the way keeps presence, and one with unmark ends its tag's mark.
    def update(self, line, clear_mask, set_mask, unique_write, unique_value, release=False, tag=None, mark=False,
               unmark=False):
        if (release or unmark) and tag is not None:
            self.marks.pop(tag, None)
        entry = self.set_of(line)
        way = entry.ways.get(line)
        if way is None:
            return Outcome(MISS, 0, 0)
        outcome = Outcome(HIT, way.presence, way.unique)
        way.presence = (way.presence & ~clear_mask & self.presence_mask) | (set_mask & self.presence_mask)
        if unique_write and self.has_unique:
            way.unique = unique_value & 1
        if release:
            way.reserved = False
        if way.presence == 0 and self.eligible(way):
            del entry.ways[line]
            if entry.recent == line:
                entry.recent = None
        elif mark and way.presence != 0 and tag is not None:
            self.marks[tag] = line
        return outcome
