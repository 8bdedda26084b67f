"""Per-address coherence order and the line-state invariants across the clusters."""

from .encodings import DIRTY_STATES, UNIQUE_STATES, State, VALID_DATA_STATES, merge


class CoherenceError(AssertionError):
    pass


class Unsettled:
    """The value of a line after a dirty cluster copy was dropped: whatever
    the home held, which is one of candidates, each a (source index, value)
    pair, until a read shows which one."""

    def __init__(self, candidates, cause):
        self.candidates = list(candidates)
        self.cause = cause

    def values(self):
        return [value for _, value in self.candidates]

    def describe(self):
        return f"the home's copy after {self.cause}, one of versions {[index for index, _ in self.candidates]}"


def values_of(entry):
    return [entry] if isinstance(entry, bytes) else entry.values()


def merge_entry(entry, data, strobe):
    if isinstance(entry, bytes) or strobe == (1 << len(data)) - 1:
        return merge(values_of(entry)[0], data, strobe)
    return Unsettled([(index, merge(value, data, strobe)) for index, value in entry.candidates], entry.cause)


class Scoreboard:
    """Keeps the write order of every line and checks what each observer reads.

    A cluster store is appended at its cycle. An IO write is in flight from
    its address to its response, and takes its place in the order the first
    time a read shows its bytes, or at its response. That is exact as long as
    no one gains a line without reading it (MakeUnique) while an IO write to
    it is in flight, and at most one IO write per line is in flight.

    The scoreboard also keeps the versions that reached the home (received)
    and the newest one the home must still hold (floor). A non-snoopable
    read sees the home's copy or a line passed along the chain, and a
    dropped dirty copy leaves the line with the home's copy as its value."""

    def __init__(self, initial):
        self.initial = initial
        self.history = {}
        self.writers = {}
        self.last_read = {}
        self.last_write = {}
        self.errors = []
        self.reads = 0
        self.writes = 0
        self.pending = {}
        self.received = {}
        self.floor = {}
        self.drops = 0

    def versions(self, line):
        if line not in self.history:
            self.history[line] = [self.initial(line)]
            self.writers[line] = [None]
            self.received[line] = {0}
            self.floor[line] = 0
        return self.history[line]

    def current(self, line):
        return self.versions(line)[-1]

    def reset(self, image):
        """After a reset, every line restarts from what memory holds."""
        self.history = {line: [bytes(data)] for line, data in image.items()}
        self.writers = {line: [None] for line in image}
        self.received = {line: {0} for line in image}
        self.floor = {line: 0 for line in image}
        self.last_read.clear()
        self.last_write.clear()
        self.pending.clear()

    def fail(self, message):
        self.errors.append(message)
        raise CoherenceError(message)

    def write(self, observer, line, data):
        versions = self.versions(line)
        versions.append(data if isinstance(data, Unsettled) else bytes(data))
        self.writers[line].append(observer)
        self.last_write[(observer, line)] = len(versions) - 1
        self.writes += 1

    def io_write_begin(self, observer, line, data, strobe):
        if line in self.pending:
            self.fail(f"two IO writes of line {line:#x} in flight")
        self.pending[line] = (observer, bytes(data), strobe)

    def io_write_end(self, line):
        if line in self.pending:
            self.commit(line)

    def commit(self, line):
        """The home holds an IO write once it lands, also when it was merged
        into a line whose value is still one of several."""
        observer, data, strobe = self.pending.pop(line)
        self.write(observer, line, merge_entry(self.current(line), data, strobe))
        self.keep(line, len(self.history[line]) - 1)

    def settle(self, line, offset, data):
        """Place an in-flight IO write when a read shows its bytes."""
        if line not in self.pending:
            return
        _, written, strobe = self.pending[line]
        end = offset + len(data)
        current = self.current(line)
        merged = merge_entry(current, written, strobe)
        if any(value[offset:end] == data for value in values_of(merged)) and \
                not any(value[offset:end] == data for value in values_of(current)):
            self.commit(line)

    def version_of(self, line, data):
        versions = self.versions(line)
        for index in range(len(versions) - 1, -1, -1):
            if versions[index] == data:
                return index
        return None

    def matches(self, line, offset, data):
        """Versions, settled or not, that show data at offset."""
        end = offset + len(data)
        return [index for index, entry in enumerate(self.versions(line))
                if any(value[offset:end] == data for value in values_of(entry))]

    def resolve(self, line, index, offset, data):
        """A read showed which candidate an unsettled version is. That value
        is then the home's copy."""
        entry = self.history[line][index]
        if isinstance(entry, bytes):
            return
        end = offset + len(data)
        entry.candidates = [item for item in entry.candidates if item[1][offset:end] == data]
        if len(entry.candidates) == 1 or len(data) == len(entry.candidates[0][1]):
            self.history[line][index] = entry.candidates[0][1]
            self.keep(line, index)

    # What the home holds

    def keep(self, line, index):
        """The home holds version index and will hold nothing older."""
        self.versions(line)
        self.received[line].add(index)
        if index <= self.floor[line]:
            return
        self.floor[line] = index
        for entry in self.history[line][index + 1:]:
            if isinstance(entry, Unsettled):
                newer = [item for item in entry.candidates if item[0] >= index]
                if newer:
                    entry.candidates = newer

    def receive(self, line, data, kept, what):
        """A line value reached the home: snoop data, write-back data or an
        IO write. With kept set the home must hold it from now on."""
        index = self.version_of(line, bytes(data))
        if index is None:
            self.fail(f"{what} of line {line:#x} carries a value never written ({bytes(data)[:16].hex()}..)")
        self.received[line].add(index)
        if kept:
            self.keep(line, index)

    def drop(self, line, cause):
        """A dirty cluster copy was dropped without reaching the home, so the
        line's value is now the home's copy: a version the home received,
        no older than the floor. A received version that is still unsettled
        (an IO write merged into the home's copy) adds each value it can
        have."""
        versions = self.versions(line)
        floor = self.floor[line]
        candidates = [(index, value) for index in sorted(self.received[line]) if index >= floor
                      for value in values_of(versions[index])]
        self.write(cause, line, Unsettled(candidates, cause))
        self.drops += 1

    def home_floor(self, line):
        self.versions(line)
        return self.floor[line]

    def home_read(self, observer, line, offset, data, floor):
        """A non-snoopable read returns the home's copy, or the line that the
        transaction ahead of it on the chain passed on: a received version no
        older than the floor when the read started."""
        self.reads += 1
        data = bytes(data)
        matches = self.home_matches(line, offset, data, floor)
        if not matches:
            # An older version that shows the same bytes wins over an IO write
            # in flight, because the home's copy can be older than the newest
            self.settle(line, offset, data)
            matches = self.home_matches(line, offset, data, floor)
        versions = self.versions(line)
        end = offset + len(data)
        if not matches:
            held = sorted(index for index, entry in enumerate(versions) if index >= floor and
                          (index in self.received[line] or isinstance(entry, Unsettled)))
            older = [index for index in self.matches(line, offset, data) if index < floor]
            seen = f"version {older[-1]}" if older else "a value never written"
            self.fail(f"non-snoopable read by {observer} of line {line:#x} bytes {offset}..{end - 1} returned "
                      f"{seen}, but the home held one of versions {held} (newest {len(versions) - 1})")
        return matches[0]

    def home_matches(self, line, offset, data, floor):
        versions = self.versions(line)
        end = offset + len(data)
        held = sorted(index for index, entry in enumerate(versions) if index >= floor and
                      (index in self.received[line] or isinstance(entry, Unsettled)))
        return [index for index in held if any(value[offset:end] == data for value in values_of(versions[index]))]

    def read(self, observer, line, data, latest=True, what="read"):
        """Check a read. With latest set, the value must be the newest write,
        which holds whenever the home serialized the read after every write
        that the testbench has seen."""
        self.reads += 1
        data = bytes(data)
        self.settle(line, 0, data)
        versions = self.versions(line)
        found = self.matches(line, 0, data)
        if not found:
            self.fail(f"{what} by {observer} of line {line:#x} returned a value never written "
                      f"(got {data[:16].hex()}.., newest {self.describe(line, len(versions) - 1)})")
        index = found[-1]
        previous = self.last_read.get((observer, line), 0)
        if index < previous:
            self.fail(f"CoRR: {observer} read version {index} of line {line:#x} after version {previous}")
        own = self.last_write.get((observer, line), 0)
        if index < own:
            self.fail(f"CoWR: {observer} read version {index} of line {line:#x} after writing version {own}")
        if latest and index != len(versions) - 1:
            self.fail(f"stale {what} by {observer} of line {line:#x}: version {index} of "
                      f"{len(versions) - 1} (written by {self.writers[line][index]}), newest "
                      f"{self.describe(line, len(versions) - 1)}")
        self.resolve(line, index, 0, data)
        self.last_read[(observer, line)] = index
        return index

    def describe(self, line, index):
        entry = self.history[line][index]
        if isinstance(entry, Unsettled):
            return entry.describe()
        return f"{entry[:16].hex()}.."

    def read_part(self, observer, line, offset, data, latest=True, since=None):
        """A read of some bytes of a line, as AXI masters do. With since set,
        any version from that index on may be returned, because writes may
        have landed between the read's serialization and its data."""
        self.reads += 1
        data = bytes(data)
        self.settle(line, offset, data)
        versions = self.versions(line)
        matches = self.matches(line, offset, data)
        if not matches:
            self.fail(f"read by {observer} of line {line:#x} bytes {offset}..{offset + len(data) - 1} "
                      f"returned a value never written")
        index = matches[-1]
        previous = self.last_read.get((observer, line), 0)
        if index < previous:
            self.fail(f"CoRR: {observer} read version {index} of line {line:#x} after version {previous}")
        if since is not None:
            if index < since:
                self.fail(f"stale read by {observer} of line {line:#x}: version {index}, older than "
                          f"version {since} that was newest when the read started")
        elif latest and index != len(versions) - 1:
            self.fail(f"stale read by {observer} of line {line:#x}: version {index} of {len(versions) - 1}")
        self.resolve(line, index, offset, data)
        self.last_read[(observer, line)] = index
        return index

    def check_final(self, line, data, where="memory"):
        """The final image must hold the last write. An older write there means
        two writes landed out of coherence order."""
        data = bytes(data)
        versions = self.versions(line)
        if data in values_of(versions[-1]):
            self.resolve(line, len(versions) - 1, 0, data)
            return
        index = self.version_of(line, data)
        if index is None:
            self.fail(f"final {where} of line {line:#x} holds a value never written "
                      f"(got {data[:16].hex()}.., expected {self.describe(line, len(versions) - 1)})")
        self.fail(f"CoWW: final {where} of line {line:#x} holds version {index} of "
                  f"{len(versions) - 1} (written by {self.writers[line][index]})")

    def lines(self):
        return list(self.history)


def check_line_states(line, states, datas=None, current=None, exempt=()):
    """Single writer or many readers, at most one dirty owner, and every copy
    that holds data agrees with the newest write, except the copies in
    exempt. Returns a message or None."""
    unique = [cluster for cluster, state in enumerate(states) if state in UNIQUE_STATES]
    valid = [cluster for cluster, state in enumerate(states) if state != State.I]
    dirty = [cluster for cluster, state in enumerate(states) if state in DIRTY_STATES]
    names = ", ".join(f"{cluster}:{State(state).name}" for cluster, state in enumerate(states))
    if unique and len(valid) > 1:
        return f"line {line:#x} has a unique copy beside others ({names})"
    if len(dirty) > 1:
        return f"line {line:#x} has more than one dirty owner ({names})"
    if datas is not None and current is not None:
        for cluster, state in enumerate(states):
            if state in VALID_DATA_STATES and datas[cluster] != current and cluster not in exempt:
                return f"line {line:#x} in cluster {cluster} ({State(state).name}) differs from the newest write"
    return None
