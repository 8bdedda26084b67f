"""Random traffic for the SLC data banks and the memory port, kept within the tracker's rules."""

from units.memory.bench import NUM_ENTRIES, ReadRequest, SlcRequest, WriteRequest
from units.memory.memory_model import (FULL_STRB, KIND_PERSIST, SLC_READ_TO_ENTRY,
                                       SLC_READ_TO_VICTIM, SLC_WRITE, WAYS)


class RandomTraffic:
    """Picks the next requests each cycle.

    The tracker never lets a new write of a line pass a read of that line that
    is still waiting on an older write, and never offers two accesses of one
    line whose order would then be a tie, so neither do we."""

    def __init__(self, bench, lines, slc_load=0.5, write_load=0.3, read_load=0.3,
                 partial=0.4, read_lines=None):
        self.bench = bench
        self.rng = bench.rng
        self.lines = lines
        self.read_lines = read_lines or lines
        self.slc_load = slc_load
        self.write_load = write_load
        self.read_load = read_load
        self.partial = partial
        self.running = True

    def prefill(self):
        """Write every row that a victim read may take, so victim data is known."""
        bench = self.bench
        rows = {bench.slc.row(line, way) for line in self.lines for way in range(WAYS)}
        for set_index, way in sorted(rows):
            bench.slc_access(SlcRequest(SLC_WRITE, set_index, way,
                                        data=self.rng.getrandbits(512), strb=FULL_STRB))

    def waiting_read(self, line):
        return any(r.line == line and r.youngest is not None for r in self.bench.reads.values())

    def victim_offered(self, line):
        bench = self.bench
        slc = bench.slc_item or (bench.slc_queue[0] if bench.slc_queue else None)
        return slc is not None and slc.access == SLC_READ_TO_VICTIM and slc.line == line

    def tracker_write_offered(self, line):
        bench = self.bench
        tracker = bench.wr_item or (bench.wr_queue[0] if bench.wr_queue else None)
        return tracker is not None and tracker.line == line

    def strobe(self):
        if self.rng.random() >= self.partial:
            return FULL_STRB
        return self.rng.getrandbits(64) or 1

    def __call__(self, bench):
        if not self.running:
            return
        rng = self.rng
        cycle = bench.cycle

        # SLC access
        if bench.slc_item is None and not bench.slc_queue and rng.random() < self.slc_load:
            line = rng.choice(self.lines)
            way = rng.randrange(WAYS)
            entry = rng.randrange(NUM_ENTRIES)
            access = rng.choices([SLC_WRITE, SLC_READ_TO_ENTRY, SLC_READ_TO_VICTIM],
                                 [4, 3, 3])[0]
            if access == SLC_READ_TO_VICTIM and (self.waiting_read(line)
                                                 or self.tracker_write_offered(line)
                                                 or not bench.slc.known(line, way)):
                access = SLC_READ_TO_ENTRY
            data = rng.getrandbits(512) if access == SLC_WRITE else 0
            strb = self.strobe() if access == SLC_WRITE else 0
            bench.slc_access(SlcRequest(access, line, way, entry=entry, data=data, strb=strb,
                                        at=cycle))

        # Tracker write
        if bench.wr_item is None and not bench.wr_queue and rng.random() < self.write_load:
            line = rng.choice(self.lines)
            if not self.waiting_read(line) and not self.victim_offered(line):
                kind = rng.randrange(4)
                entry = rng.randrange(NUM_ENTRIES)
                token = kind == KIND_PERSIST and rng.random() < 0.5
                if kind != KIND_PERSIST or not bench.persist_open(entry):
                    bench.write(WriteRequest(kind=kind, entry=entry, line=line,
                                             data=rng.getrandbits(512),
                                             strb=0 if token else FULL_STRB, at=cycle))

        # Tracker read
        if not bench.rd_queue and rng.random() < self.read_load:
            free = [e for e in range(NUM_ENTRIES) if e not in bench.reads]
            line = rng.choice(self.read_lines)
            if free and not self.victim_offered(line) and not self.tracker_write_offered(line):
                bench.read(ReadRequest(rng.choice(free), line, at=cycle))


def pick_lines(bench, count):
    """Lines crowded on a few SLC sets, so victims, writes and reads meet."""
    sets = bench.slc.sets
    return [set_index + sets * tag for set_index in (0, 1, 9) for tag in range(3, 3 + count // 3)]
