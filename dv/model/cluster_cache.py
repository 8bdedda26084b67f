"""Line states of one cluster cache and its snoop answers."""

import random
from dataclasses import dataclass

from .encodings import LINE_BYTES, Snp, State, UNIQUE_STATES


@dataclass
class SnoopAnswer:
    state: State
    data: bytes = None
    pass_dirty: bool = False


def snoop_answer(state, opcode, data):
    """State after a snoop, and the data the cluster returns with its response."""
    if opcode == Snp.SHARED:
        if state == State.UD:
            return SnoopAnswer(State.SD, data, False)
        if state == State.SD:
            return SnoopAnswer(State.SD, data, False)
        if state == State.UC:
            return SnoopAnswer(State.SC, data, False)
        if state == State.SC:
            return SnoopAnswer(State.SC)
        return SnoopAnswer(State.I)
    if opcode == Snp.UNIQUE:
        if state in (State.UD, State.SD):
            return SnoopAnswer(State.I, data, True)
        if state == State.UC:
            return SnoopAnswer(State.I, data, False)
        return SnoopAnswer(State.I)
    if state in (State.UD, State.SD):
        return SnoopAnswer(State.I, data, True)
    return SnoopAnswer(State.I)


WRITE_CLEAN_ORDER = (State.I, State.SC, State.UC)


def write_clean_state(held, granted):
    """State after a WriteCleanFull response. The response can only lower the
    line, because a snoop of the next transaction may have been taken first."""
    if held not in WRITE_CLEAN_ORDER or granted not in WRITE_CLEAN_ORDER:
        raise ValueError(f"WriteCleanFull response {granted.name} to a line held {held.name}")
    return min(held, granted, key=WRITE_CLEAN_ORDER.index)


class ClusterCache:
    """A 512-line cache of 128 sets and 4 ways with random replacement."""

    def __init__(self, sets=128, ways=4, rng=None):
        self.sets = sets
        self.ways = ways
        self.rng = rng or random.Random(0)
        self.lines = {}

    def reset(self):
        self.lines.clear()

    def state(self, line):
        entry = self.lines.get(line)
        return entry[0] if entry else State.I

    def data(self, line):
        entry = self.lines.get(line)
        return entry[1] if entry else None

    def set_of(self, line):
        return line % self.sets

    def resident(self, line):
        return line in self.lines

    def set_lines(self, line):
        index = self.set_of(line)
        return [other for other in self.lines if self.set_of(other) == index]

    def needs_victim(self, line):
        return line not in self.lines and len(self.set_lines(line)) >= self.ways

    def choose_victim(self, line, exclude=()):
        candidates = [other for other in self.set_lines(line) if other not in exclude]
        return self.rng.choice(candidates) if candidates else None

    def install(self, line, state, data):
        if state == State.I:
            self.lines.pop(line, None)
            return
        if data is None and state != State.UCE:
            raise ValueError(f"line {line:#x} installed in {state.name} without data")
        self.lines[line] = (State(state), data)

    def set_state(self, line, state):
        if state == State.I:
            self.lines.pop(line, None)
        else:
            self.lines[line] = (State(state), self.lines[line][1])

    def drop(self, line):
        self.lines.pop(line, None)

    def store(self, line, data):
        """A store of a whole line. Only unique states may write."""
        state = self.state(line)
        if state not in UNIQUE_STATES:
            raise ValueError(f"store to line {line:#x} in {state.name}")
        if len(data) != LINE_BYTES:
            raise ValueError("stores here are whole lines")
        self.lines[line] = (State.UD, bytes(data))

    def snoop(self, line, opcode, write_pending=False):
        """Apply a snoop and return the answer. A line with a write-back or
        write-clean in flight is answered without data, because its data
        already sits in the port."""
        state = self.state(line)
        answer = snoop_answer(state, opcode, self.data(line))
        if write_pending:
            answer = SnoopAnswer(answer.state)
        if state != State.I:
            self.set_state(line, answer.state)
        return answer

    def dirty_lines(self):
        return [line for line, (state, _) in self.lines.items() if state in (State.UD, State.SD)]
