"""Random multi-line AXI bursts of one port, checked against the region table and the coherence order."""

import random
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles

from model.axi_burst import BURST_NAMES, burst_response, line_pieces
from model.encodings import AxiResp, Req

from .axi_bursts import KINDS, check_beat_responses, fill_beats, piece_reads, random_burst, random_strobes, \
    weighted
from .env import SEED_STRIDE

ATTRIBUTES = ((0b0011, 1), (0b0011, 0), (0b0001, 1), (0b1111, 1))


class BurstTraffic:
    """One AXI port issuing random bursts that start in weighted line groups.

    A write holds every line it touches, so that over all ports at most one
    IO write per line is in flight and the scoreboard can place each one.
    Reads overlap anything, the port's own bursts on the same line included,
    which is what makes the port hold a piece back. Lines in cluster_lines
    are only accessed snoopably, because a non-snoopable access would miss
    the clusters' dirty copies."""

    def __init__(self, env, driver, groups, seed, workers=4, write_share=0.5, ids=4, kinds=KINDS,
                 cluster_lines=(), shape=random_burst):
        self.env = env
        self.driver = driver
        self.index = driver.port.index
        self.name = driver.name
        self.groups = groups
        self.rng = random.Random(seed + SEED_STRIDE * env.seed_offset)
        self.workers = workers
        self.write_share = write_share
        self.ids = ids
        self.kinds = kinds
        self.cluster_lines = set(cluster_lines)
        self.shape = shape
        self.done = 0
        self.shapes = Counter()
        self.responses = Counter()
        self.stopped = False
        if not hasattr(env, "burst_writes"):
            env.burst_writes = set()
        if not hasattr(env, "read_floor"):
            env.read_floor = {}

    async def run(self, until):
        tasks = [cocotb.start_soon(self.worker(until)) for _ in range(self.workers)]
        for task in tasks:
            await task

    async def worker(self, until):
        env = self.env
        resets = env.reset_count
        while env.cycle < until and not self.stopped and env.reset_count == resets:
            line = self.rng.choice(weighted(self.rng, self.groups))
            burst = self.shape(self.rng, line, self.kinds)
            # Two pieces of one write on one line would show the scoreboard
            # a value between them, so such writes are left to the directed tests
            write = self.rng.random() < self.write_share and len(burst.lines()) == len(burst.pieces())
            if write and not self.may_write(burst.lines()):
                await ClockCycles(env.clock, 1)
                continue
            cache, user = self.rng.choice(ATTRIBUTES)
            if self.cluster_lines.intersection(burst.lines()):
                cache, user = 0b0011, 1
            if write:
                finished = await self.write(burst, cache, user)
            else:
                finished = await self.read(burst, cache, user)
            if not finished:
                return
            self.done += 1
            self.shapes[(BURST_NAMES[burst.kind], burst.size, bucket(burst.beats), len(burst.lines()) > 1)] += 1

    def may_write(self, lines):
        """No IO write of these lines in flight anywhere, and no MakeUnique
        in flight on a line the clusters use."""
        env = self.env
        for line in lines:
            if line in env.burst_writes or line in env.scoreboard.pending:
                return False
            for agent in getattr(env, "clusters", ()):
                txn = agent.busy.get(line)
                if txn is not None and txn.opcode == Req.MAKE_UNIQUE:
                    return False
        return True

    def sideband(self):
        """AxLOCK, AxPROT and AxQOS, which the port ignores."""
        return {"lock": int(self.rng.random() < 0.1), "prot": self.rng.randrange(8), "qos": self.rng.randrange(16)}

    def expected(self, line):
        return AxiResp(self.env.model.io_check(self.index, line)[0])

    async def write(self, burst, cache, user, ident=None):
        env = self.env
        beats = fill_beats(burst, self.rng.getrandbits(32), random_strobes(self.rng, burst))
        pieces = line_pieces(burst, beats)
        responses = {line: self.expected(line) for line, _, _ in pieces}
        landing = [(line, data, strobe) for line, data, strobe in pieces
                   if responses[line] == AxiResp.OKAY and strobe]
        lines = [line for line, _, _ in pieces]
        env.burst_writes.update(lines)
        for line, data, strobe in landing:
            env.scoreboard.io_write_begin(self.name, line, data, strobe)
        ident = self.rng.randrange(self.ids) if ident is None else ident
        record = None
        try:
            record = await self.driver.write(burst, beats, ident, cache, user, **self.sideband())
        finally:
            if record is None or record.cut:
                for line, _, _ in landing:
                    env.scoreboard.pending.pop(line, None)
            env.burst_writes.difference_update(lines)
        if record.cut:
            return False
        expected = burst_response(list(responses.values()))
        self.responses[expected] += 1
        if record.bresp != int(expected):
            env.fail(f"{self.name} {record}: B {record.bresp}, expected {int(expected)}")
        for line, _, _ in landing:
            env.scoreboard.io_write_end(line)
        return True

    async def read(self, burst, cache, user, ident=None):
        """Reads of one ID are ordered, and so is a read after one of another
        ID that ended before it started. Reads of different IDs outstanding
        together are not, even on one line, so each ID is its own observer
        and the versions that ended reads saw give the floor."""
        env = self.env
        seen = env.read_floor.setdefault((self.name, env.reset_count), {})
        since = {line: max(len(env.scoreboard.versions(line)) - 1, seen.get(line, 0)) for line in burst.lines()}
        responses = {line: self.expected(line) for line in burst.lines()}
        ident = self.rng.randrange(self.ids) if ident is None else ident
        record = await self.driver.read(burst, ident, cache, user, **self.sideband())
        if record.cut:
            return False
        check_beat_responses(env, record, [responses[line] for line in burst.beat_lines()])
        for index, (data, resp) in enumerate(record.beats):
            if resp != AxiResp.OKAY and any(data):
                env.fail(f"{self.name} {record}: error beat {index} carries data {data.hex()}")
        self.responses[burst_response(list(responses.values()))] += 1
        for line, offset, data in piece_reads(env, record):
            if responses[line] == AxiResp.OKAY:
                version = env.scoreboard.read_part(f"{self.name} ID {ident}", line, offset, data, since=since[line])
                seen[line] = max(seen.get(line, 0), version)
        return True


def bucket(beats):
    if beats == 1:
        return "1"
    if beats <= 16:
        return "2-16"
    if beats <= 64:
        return "17-64"
    return "65-256"


def shape_summary(traffic):
    """Burst shapes seen over all ports, and the (type, size) pairs missed."""
    shapes = Counter()
    for agent in traffic:
        shapes.update(agent.shapes)
    kinds = Counter()
    for (kind, size, _, _), count in shapes.items():
        kinds[(kind, size)] += count
    missed = [(kind, size) for kind in ("INCR", "WRAP", "FIXED") for size in range(5) if not kinds[(kind, size)]]
    return shapes, missed
