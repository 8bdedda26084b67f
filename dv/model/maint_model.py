"""Reference model of the maintenance engine, on top of the home model."""

from dataclasses import dataclass, field
from enum import IntEnum

from .encodings import DIRTY_STATES, LINE_SHIFT, MAINT_REQUESTER, NUM_CLUSTERS, REGION_GRANULE_SHIFT, SLC_WAYS, Err
from .home_model import Outcome


class MaintOp(IntEnum):
    CLEAN_POC = 0
    CLEAN_PHYSICAL = 1
    CLEAN_INVALID = 2
    INVALIDATE = 3
    SLC_CLEAN_REGION = 4
    SLC_CLEAN_INVALID_REGION = 5
    SLC_CLEAN_WAYS = 6
    SLC_CLEAN_INVALID_WAYS = 7


BY_ADDRESS = (MaintOp.CLEAN_POC, MaintOp.CLEAN_PHYSICAL, MaintOp.CLEAN_INVALID, MaintOp.INVALIDATE)
REGION_WALKS = (MaintOp.SLC_CLEAN_REGION, MaintOp.SLC_CLEAN_INVALID_REGION)
WAY_WALKS = (MaintOp.SLC_CLEAN_WAYS, MaintOp.SLC_CLEAN_INVALID_WAYS)
SLC_INVALIDATING = (MaintOp.SLC_CLEAN_INVALID_REGION, MaintOp.SLC_CLEAN_INVALID_WAYS)

GRANULE_LINE_SHIFT = REGION_GRANULE_SHIFT - LINE_SHIFT
GRANULE_LINES = 1 << GRANULE_LINE_SHIFT
COUNTER_LIMIT = 0xFFFF_FFFF


@dataclass
class Command:
    op: MaintOp
    first: int = 0
    last: int = 0
    region: int = 0
    way_mask: int = 0

    def describe(self):
        op = MaintOp(self.op)
        if op in BY_ADDRESS:
            return f"{op.name} of lines {self.first:#x} to {self.last:#x}"
        if op in REGION_WALKS:
            return f"{op.name} of region {self.region}"
        return f"{op.name} of ways {self.way_mask:#04x}"


@dataclass
class LineResult:
    line: int
    outcome: Outcome
    dropped: bool = False
    persisted: bool = False


@dataclass
class CommandResult:
    command: Command
    lines: list = field(default_factory=list)
    results: list = field(default_factory=list)
    errors: int = 0
    first_error: tuple = None

    @property
    def lines_done(self):
        return min(len(self.results), COUNTER_LIMIT)

    @property
    def status_error(self):
        return self.errors > 0

    def snoops(self):
        return {result.line: result.outcome.snoops for result in self.results}


class MaintModel:
    """Turns a command into its line operations and applies each one to the
    home model, with requester 8 never present and never owner."""

    def __init__(self, home):
        self.home = home

    # Walk order

    def lines_of(self, command):
        op = MaintOp(command.op)
        if op in BY_ADDRESS:
            if command.last < command.first:
                return []
            return list(range(command.first, command.last + 1))
        if op in REGION_WALKS:
            region = self.home.regions[command.region]
            low = region.base << GRANULE_LINE_SHIFT
            high = ((region.limit + 1) << GRANULE_LINE_SHIFT) - 1
            return self.walk(op, lambda way, line: low <= line <= high)
        return self.walk(op, lambda way, line: (command.way_mask >> way) & 1)

    def walk(self, op, matches):
        """Matching lines set by set from set 0, in way order inside a set.
        Cleans take dirty lines, clean-and-invalidates every valid line."""
        slc = self.home.slc
        found = []
        for ways in slc.ways:
            for way in range(SLC_WAYS):
                entry = ways[way]
                if entry is None or not matches(way, entry[0]):
                    continue
                if op in SLC_INVALIDATING or entry[2]:
                    found.append(entry[0])
        return found

    # One command, alone on its lines

    def run(self, command, lines=None, dram_errors=(), late=None):
        """Apply every line operation in walk order. lines limits the command
        to a prefix of its walk, as an abort does, and late maps a line to the
        clusters that miss the snoop contract on it."""
        walk = self.lines_of(command)
        if lines is not None:
            walk = walk[:lines]
        result = CommandResult(command, lines=walk)
        for line in walk:
            result.results.append(self.line_operation(command.op, line, result, dram_errors,
                                                      late=(late or {}).get(line, ())))
        return result

    def line_operation(self, op, line, result=None, dram_errors=(), late=()):
        op = MaintOp(op)
        home = self.home
        home.late = set(late)
        err, index, region = home.check_region(MAINT_REQUESTER, line)
        entry = home.filter.entry(line)
        filter_before = (set(entry.presence), entry.owner) if entry is not None else (set(), None)
        outcome = Outcome(region=index)
        line_result = LineResult(line, outcome)
        if err != Err.OKAY:
            outcome.err = err
        elif op == MaintOp.CLEAN_POC:
            home.clean_shared(MAINT_REQUESTER, line, region, outcome)
        elif op == MaintOp.CLEAN_PHYSICAL:
            dram_before = home.dram.get(line)
            home.clean_physical(MAINT_REQUESTER, line, region, outcome)
            line_result.persisted = outcome.persisted
            if line in dram_errors:
                # A failed write leaves DRAM as it was, while the SLC line
                # is already marked clean
                outcome.err = Err.DATA
                if dram_before is None:
                    home.dram.pop(line, None)
                else:
                    home.dram[line] = dram_before
        elif op == MaintOp.CLEAN_INVALID:
            home.clean_invalid(MAINT_REQUESTER, line, region, outcome)
        elif op == MaintOp.INVALIDATE:
            dirty_before = self.dirty_in_cluster(line)
            home.make_invalid(MAINT_REQUESTER, line, region, outcome)
            line_result.dropped = dirty_before and not self.dirty_in_cluster(line)
        else:
            self.slc_operation(op, line)
        if outcome.timed_out:
            self.finish_timeout(line, filter_before, outcome)
        if result is not None and outcome.err != Err.OKAY:
            result.errors = min(result.errors + 1, COUNTER_LIMIT)
            if result.first_error is None:
                result.first_error = (line, outcome.err)
        return line_result

    def finish_timeout(self, line, before, outcome):
        """A round with a late cluster rewrites the filter as the snoop
        timeout rules say, also where the operation had removed the entry."""
        home = self.home
        entry = home.filter.entry(line)
        if entry is None:
            entry, victim = home.filter.allocate(line)
            if victim is not None:
                raise AssertionError(f"filter entry of {line:#x} came back over another line")
        home.finish_timeout(MAINT_REQUESTER, line, entry, before, outcome)

    def dirty_in_cluster(self, line):
        return any(self.home.copy_state(cluster, line) in DIRTY_STATES for cluster in range(NUM_CLUSTERS))

    def slc_operation(self, op, line):
        home = self.home
        entry = home.slc.lookup(line)
        if entry is None:
            return
        if entry[2]:
            home.dram[line] = entry[1]
            entry[2] = False
        if op in SLC_INVALIDATING:
            ways = home.slc.ways[home.slc.set_of(line)]
            ways[ways.index(entry)] = None
            del home.slc.index[line]
