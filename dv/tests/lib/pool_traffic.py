"""Random single-line AXI traffic of the pool build."""

import random

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiBurstType

from model.encodings import LINE_BYTES, address_of

from .env import SEED_STRIDE
from .pool_env import wrap_start_ok

# Burst shapes with weights
SHAPES = [("full", 30), ("incr", 25), ("narrow", 15), ("wrap", 15), ("fixed", 15)]
WRAP_SHAPES = [(size, beats) for size in range(5) for beats in (2, 4, 8, 16)
               if (1 << size) * beats in (16, 32, 64)]


def weighted(rng, options):
    total = sum(weight for _, weight in options)
    pick = rng.uniform(0, total)
    for choice, weight in options:
        pick -= weight
        if pick <= 0:
            return choice
    return options[-1][0]


class PoolTraffic:
    """One AXI port reading and writing lines from weighted groups, with
    several bursts in flight. A port keeps one burst per line in flight, and
    a line has at most one write in flight over all ports, so that the
    scoreboard can place every write."""

    def __init__(self, env, port, groups, seed, workers=4, write_share=0.5, shapes=SHAPES, ids=4, gap=(0, 0)):
        self.env = env
        self.port = env.ports[port]
        self.index = port
        self.groups = groups
        self.rng = random.Random(seed + SEED_STRIDE * env.seed_offset)
        self.workers = workers
        self.write_share = write_share
        self.shapes = shapes
        self.ids = ids
        self.gap = gap
        self.sequence = 0
        self.busy = set()
        self.done = 0
        self.stopped = False

    async def run(self, until):
        tasks = [cocotb.start_soon(self.worker(until)) for _ in range(self.workers)]
        for task in tasks:
            await task

    def pick_line(self):
        lines = weighted(self.rng, self.groups)
        free = [line for line in lines if line not in self.busy]
        return self.rng.choice(free) if free else None

    async def worker(self, until):
        env = self.env
        resets = env.reset_count
        while env.cycle < until and not self.stopped and env.reset_count == resets:
            line = self.pick_line()
            if line is None:
                await ClockCycles(env.clock, 1)
                continue
            write = self.rng.random() < self.write_share and line not in env.scoreboard.pending
            self.busy.add(line)
            try:
                result = await self.access(line, write)
            finally:
                self.busy.discard(line)
            if result is None:
                return
            self.done += 1
            low, high = self.gap
            if high:
                await ClockCycles(env.clock, self.rng.randint(low, high))

    def shape(self, line):
        """(address, length, size, burst) of one single-line burst."""
        rng = self.rng
        base = address_of(line)
        kind = weighted(rng, self.shapes)
        if kind == "full":
            return base, LINE_BYTES, 4, AxiBurstType.INCR
        if kind == "incr":
            offset = rng.randrange(LINE_BYTES)
            return base + offset, rng.randint(1, LINE_BYTES - offset), 4, AxiBurstType.INCR
        if kind == "narrow":
            size = rng.randrange(4)
            offset = rng.randrange(LINE_BYTES)
            length = rng.randint(1, min(LINE_BYTES - offset, 16 << size))
            return base + offset, length, size, AxiBurstType.INCR
        if kind == "wrap":
            size, beats = rng.choice(WRAP_SHAPES)
            window = (1 << size) * beats
            start = base + rng.randrange(LINE_BYTES // (1 << size)) * (1 << size)
            if not wrap_start_ok(start, window):
                start -= start % window
            return start, window, size, AxiBurstType.WRAP
        if rng.random() < 0.3:
            size = rng.randrange(4)
            return base + rng.randrange(LINE_BYTES >> size) * (1 << size), 1 << size, size, AxiBurstType.FIXED
        beats = rng.randint(1, 4)
        return base + 16 * rng.randrange(4), 16 * beats, 4, AxiBurstType.FIXED

    async def access(self, line, write):
        address, length, size, burst = self.shape(line)
        ident = self.rng.randrange(self.ids)
        # Random snoop attributes, which the pool build must ignore
        cache = self.rng.choice((0b0000, 0b0011, 0b1111))
        user = self.rng.randrange(2)
        if write:
            self.sequence += 1
            data = self.rng.randbytes(length)
            return await self.port.write_burst(address, data, size, burst, ident, cache, user)
        return await self.port.read_burst(address, length, size, burst, ident, cache, user)
