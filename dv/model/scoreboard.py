"""Per-address coherence order and the line-state invariants across the clusters."""

from .encodings import DIRTY_STATES, UNIQUE_STATES, State, VALID_DATA_STATES, merge


class CoherenceError(AssertionError):
    pass


class Scoreboard:
    """Keeps the write order of every line and checks what each observer reads.

    A cluster store is appended at its cycle. An IO write is in flight from
    its address to its response, and takes its place in the order the first
    time a read shows its bytes, or at its response. That is exact as long as
    no one gains a line without reading it (MakeUnique) while an IO write to
    it is in flight, and at most one IO write per line is in flight."""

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

    def versions(self, line):
        if line not in self.history:
            self.history[line] = [self.initial(line)]
            self.writers[line] = [None]
        return self.history[line]

    def current(self, line):
        return self.versions(line)[-1]

    def reset(self, image):
        """After a reset, every line restarts from what memory holds."""
        self.history = {line: [bytes(data)] for line, data in image.items()}
        self.writers = {line: [None] for line in image}
        self.last_read.clear()
        self.last_write.clear()
        self.pending.clear()

    def fail(self, message):
        self.errors.append(message)
        raise CoherenceError(message)

    def write(self, observer, line, data):
        versions = self.versions(line)
        versions.append(bytes(data))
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
        observer, data, strobe = self.pending.pop(line)
        self.write(observer, line, merge(self.current(line), data, strobe))

    def settle(self, line, offset, data):
        """Place an in-flight IO write when a read shows its bytes."""
        if line not in self.pending:
            return
        _, written, strobe = self.pending[line]
        merged = merge(self.current(line), written, strobe)
        if merged[offset:offset + len(data)] == data and self.current(line)[offset:offset + len(data)] != data:
            self.commit(line)

    def version_of(self, line, data):
        versions = self.versions(line)
        for index in range(len(versions) - 1, -1, -1):
            if versions[index] == data:
                return index
        return None

    def read(self, observer, line, data, latest=True, what="read"):
        """Check a read. With latest set, the value must be the newest write,
        which holds whenever the home serialized the read after every write
        that the testbench has seen."""
        self.reads += 1
        data = bytes(data)
        self.settle(line, 0, data)
        versions = self.versions(line)
        index = self.version_of(line, data)
        if index is None:
            self.fail(f"{what} by {observer} of line {line:#x} returned a value never written "
                      f"(got {data[:16].hex()}.., newest {versions[-1][:16].hex()}..)")
        previous = self.last_read.get((observer, line), 0)
        if index < previous:
            self.fail(f"CoRR: {observer} read version {index} of line {line:#x} after version {previous}")
        own = self.last_write.get((observer, line), 0)
        if index < own:
            self.fail(f"CoWR: {observer} read version {index} of line {line:#x} after writing version {own}")
        if latest and index != len(versions) - 1:
            self.fail(f"stale {what} by {observer} of line {line:#x}: version {index} of "
                      f"{len(versions) - 1} (written by {self.writers[line][index]})")
        self.last_read[(observer, line)] = index
        return index

    def read_part(self, observer, line, offset, data, latest=True, since=None):
        """A read of some bytes of a line, as AXI masters do. With since set,
        any version from that index on may be returned, because writes may
        have landed between the read's serialization and its data."""
        self.reads += 1
        data = bytes(data)
        self.settle(line, offset, data)
        versions = self.versions(line)
        matches = [index for index, value in enumerate(versions) if value[offset:offset + len(data)] == data]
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
        self.last_read[(observer, line)] = index
        return index

    def check_final(self, line, data, where="memory"):
        """The final image must hold the last write. An older write there means
        two writes landed out of coherence order."""
        data = bytes(data)
        versions = self.versions(line)
        if data == versions[-1]:
            return
        index = self.version_of(line, data)
        if index is None:
            self.fail(f"final {where} of line {line:#x} holds a value never written "
                      f"(got {data[:16].hex()}.., expected {versions[-1][:16].hex()}..)")
        self.fail(f"CoWW: final {where} of line {line:#x} holds version {index} of "
                  f"{len(versions) - 1} (written by {self.writers[line][index]})")

    def lines(self):
        return list(self.history)


def check_line_states(line, states, datas=None, current=None):
    """Single writer or many readers, at most one dirty owner, and every copy
    that holds data agrees with the newest write. Returns a message or None."""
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
            if state in VALID_DATA_STATES and datas[cluster] != current:
                return f"line {line:#x} in cluster {cluster} ({State(state).name}) differs from the newest write"
    return None
