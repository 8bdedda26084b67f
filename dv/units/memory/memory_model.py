"""Reference model of the SLC data banks, the memory image and the write queue."""

import random
from collections import deque
from dataclasses import dataclass, field

LINE_BYTES = 64
LINE_BITS = 512
BEAT_BITS = 128
BEATS = 4
WAYS = 8
FULL_STRB = (1 << LINE_BYTES) - 1
BEAT_MASK = (1 << BEAT_BITS) - 1

SLC_READ_TO_ENTRY = 0
SLC_READ_TO_VICTIM = 1
SLC_WRITE = 2
ACCESS_NAME = {SLC_READ_TO_ENTRY: "SlcReadToEntry", SLC_READ_TO_VICTIM: "SlcReadToVictim",
               SLC_WRITE: "SlcWrite"}

KIND_VICTIM = 0
KIND_BACK_INVAL = 1
KIND_NO_ALLOC = 2
KIND_PERSIST = 3
KIND_NAME = {KIND_VICTIM: "MemWriteVictim", KIND_BACK_INVAL: "MemWriteBackInval",
             KIND_NO_ALLOC: "MemWriteNoAlloc", KIND_PERSIST: "MemWritePersist"}

ERR_OKAY = 0
ERR_DATA = 1

_byte_masks = {}


def byte_mask(strb):
    """Bit mask of the bytes selected by a 64-bit strobe."""
    mask = _byte_masks.get(strb)
    if mask is None:
        mask = 0
        for index in range(LINE_BYTES):
            if strb >> index & 1:
                mask |= 0xFF << (8 * index)
        if len(_byte_masks) < 4096:
            _byte_masks[strb] = mask
    return mask


def merge(old, new, strb):
    mask = byte_mask(strb)
    return (old & ~mask) | (new & mask)


def differing_bytes(seen, expected, known):
    """Byte numbers where two lines differ among the known bytes."""
    diff = (seen ^ expected) & byte_mask(known)
    return [index for index in range(LINE_BYTES) if diff >> (8 * index) & 0xFF]


def beat_of(line_data, beat):
    return (line_data >> (BEAT_BITS * beat)) & BEAT_MASK


def initial_line(seed, line):
    """DRAM content before any write, the same for the DRAM model and the reference."""
    return random.Random(seed * 1_000_003 + line).getrandbits(LINE_BITS)


def short(value, width=LINE_BITS):
    text = f"{value:0{width // 4}x}"
    return text if len(text) <= 24 else f"{text[:8]}..{text[-8:]}"


# SLC data array

class SlcDataModel:
    def __init__(self, slc_kib):
        self.sets = slc_kib * 1024 // (LINE_BYTES * WAYS)
        self.rows = {}

    def row(self, line, way):
        return (line % self.sets, way)

    def write(self, line, way, data, strb):
        old, known = self.rows.get(self.row(line, way), (0, 0))
        self.rows[self.row(line, way)] = (merge(old, data, strb), known | strb)

    def read(self, line, way):
        return self.rows.get(self.row(line, way), (0, 0))

    def known(self, line, way):
        return self.read(line, way)[1] == FULL_STRB

    def forget(self):
        self.rows.clear()


# Memory image and write queue

@dataclass
class Write:
    """A line write, in the order the tracker issued it."""
    number: int
    source: str
    kind: int
    entry: int
    line: int
    data: int
    strb: int
    known: int
    cycle: int
    queued: int = None
    issued: int = None
    b_cycle: int = None
    b_error: bool = False
    done: int = None
    aw_cycle: int = None
    request: object = None
    ident: int = None
    dropped: bool = False

    @property
    def full(self):
        return self.strb == FULL_STRB

    def describe(self):
        return (f"{self.source} write #{self.number} {KIND_NAME[self.kind]} entry {self.entry} "
                f"line {self.line:#x} strb {self.strb:016x} (cycle {self.cycle})")


@dataclass
class Read:
    entry: int
    line: int
    cycle: int
    expected: int
    known: int
    youngest: Write = None
    beats: list = field(default_factory=list)
    from_queue: list = field(default_factory=list)
    errors: list = field(default_factory=list)
    ar_cycle: int = None
    r_beats: int = 0
    dram_error: bool = False
    stale: bool = False
    done: int = None


class MemoryModel:
    def __init__(self, seed):
        self.seed = seed
        self.image = {}
        self.known = {}
        self.writes = []
        self.by_line = {}
        self.queue = []
        self.issue_order = []
        self.aw_index = 0
        self.w_index = 0
        self.b_index = 0
        self.done_index = 0

    def line_image(self, line):
        if line not in self.image:
            self.image[line] = initial_line(self.seed, line)
            self.known[line] = FULL_STRB
        return self.image[line], self.known[line]

    def issue(self, source, kind, entry, line, data, strb, known, cycle):
        """A write takes its place in memory order when the tracker issues it."""
        write = Write(len(self.writes), source, kind, entry, line, data, strb, known, cycle)
        self.writes.append(write)
        self.by_line.setdefault(line, []).append(write)
        image, image_known = self.line_image(line)
        self.image[line] = merge(image, data, strb)
        self.known[line] = (image_known & ~strb) | (known & strb)
        return write

    def read(self, entry, line, cycle):
        image, known = self.line_image(line)
        pending = [w for w in self.by_line.get(line, []) if w.b_cycle is None and not w.dropped]
        return Read(entry, line, cycle, image, known, pending[-1] if pending else None)

    def enter_queue(self, write, cycle):
        write.queued = cycle
        self.queue.append(write)

    def next_issue(self, index, accept):
        """The write that the index-th AW or W burst must carry.

        Writes that entered the queue in one cycle may leave in either order,
        so the first of them that accept() takes is chosen."""
        if index < len(self.issue_order):
            write = self.issue_order[index]
            return write if accept(write) else None
        waiting = [w for w in self.queue if w.issued is None]
        if not waiting:
            return None
        cycle = waiting[0].queued
        for write in waiting:
            if write.queued != cycle:
                break
            if accept(write):
                write.issued = len(self.issue_order)
                self.issue_order.append(write)
                return write
        return None

    def outstanding(self):
        return [w for w in self.queue if w.b_cycle is None and not w.dropped]

    def replacement(self, write):
        """The write that carries a dropped write's line to DRAM: the first write of
        its line from it on, in queue order, that was not dropped."""
        for later in self.by_line[write.line]:
            if later.number >= write.number and later.queued is not None and not later.dropped:
                return later
        return None


class VictimBuffer:
    """Victim reads from acceptance until they leave for the write queue."""

    def __init__(self):
        self.entries = deque()

    def held(self, cycle):
        return [w for w in self.entries if w.cycle < cycle]

    def __len__(self):
        return len(self.entries)


class CheckFailure(AssertionError):
    """A mismatch, told as the stimulus, what was expected and what was seen."""

    def __init__(self, cycle, stimulus, expected, seen):
        self.cycle = cycle
        self.stimulus = stimulus
        self.expected = expected
        self.seen = seen
        super().__init__(f"cycle {cycle}: {stimulus}; expected {expected}; seen {seen}")
