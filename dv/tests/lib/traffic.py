"""Random traffic from the cluster models and the AXI masters."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from model.encodings import LINE_BYTES, Req, State, address_of, tagged_line

from .env import SEED_STRIDE

# Requests a cluster may send from each state, with weights. A store or a
# drop is silent and sends nothing.
CHOICES = {
    State.I: [(Req.READ_SHARED, 45), (Req.READ_UNIQUE, 30), (Req.MAKE_UNIQUE, 25)],
    State.SC: [(Req.CLEAN_UNIQUE, 40), (Req.READ_UNIQUE, 20), (Req.EVICT, 20), ("drop", 20)],
    State.SD: [(Req.CLEAN_UNIQUE, 50), (Req.WRITE_BACK_FULL, 25), (Req.WRITE_CLEAN_FULL, 25)],
    State.UC: [("store", 40), (Req.EVICT, 30), ("drop", 30)],
    State.UD: [("store", 40), (Req.WRITE_BACK_FULL, 35), (Req.WRITE_CLEAN_FULL, 25)],
    State.UCE: [("store", 100)],
}

STORING = (Req.READ_UNIQUE, Req.CLEAN_UNIQUE, Req.MAKE_UNIQUE)


class ClusterTraffic:
    """One cluster working on a set of lines. With workers set to one, the
    cluster has at most one request in flight, as the latency test needs."""

    def __init__(self, env, cluster, lines, seed, workers=1, gap=(0, 24), choices=CHOICES):
        self.env = env
        self.agent = env.clusters[cluster]
        self.cluster = cluster
        self.lines = list(lines)
        self.rng = random.Random(seed + SEED_STRIDE * env.seed_offset)
        self.workers = workers
        self.gap = gap
        self.choices = choices
        self.sequence = 0
        self.requests = 0
        self.stopped = False
        self.claimed = set()

    def value(self, line):
        self.sequence += 1
        return tagged_line(0x20 + self.cluster, self.sequence, line)

    def choose(self, state):
        options = self.choices[state]
        total = sum(weight for _, weight in options)
        pick = self.rng.uniform(0, total)
        for choice, weight in options:
            pick -= weight
            if pick <= 0:
                return choice
        return options[-1][0]

    async def run(self, until):
        tasks = [cocotb.start_soon(self.worker(until)) for _ in range(self.workers)]
        for task in tasks:
            await task

    async def worker(self, until):
        env, agent = self.env, self.agent
        resets = env.reset_count
        while env.cycle < until and not self.stopped and env.reset_count == resets:
            free = [line for line in self.lines if not agent.line_busy(line) and line not in self.claimed]
            if not free:
                await ClockCycles(env.clock, 1)
                continue
            line = self.rng.choice(free)
            self.claimed.add(line)
            try:
                await self.step(line)
            finally:
                self.claimed.discard(line)
            low, high = self.gap
            if high:
                await ClockCycles(env.clock, self.rng.randint(low, high))

    async def step(self, line):
        agent = self.agent
        state = agent.state(line)
        choice = self.choose(state)
        if choice == "store":
            agent.store(line, self.value(line))
            return
        if choice == "drop":
            agent.silent_evict(line)
            return
        if state == State.I:
            resets = self.env.reset_count
            victim = agent.make_room(line, exclude=self.claimed)
            if victim is not None:
                self.requests += 1
                await victim.finished.wait()
            if self.env.reset_count != resets:
                return
        if choice == Req.MAKE_UNIQUE and line in self.env.scoreboard.pending:
            # a line gained without a read would hide where the IO write landed
            choice = Req.READ_UNIQUE
        store = self.value(line) if choice in STORING else None
        self.requests += 1
        txn = agent.request(choice, line, store=store)
        await txn.finished.wait()


class IoTraffic:
    """One AXI port writing and reading its own lines, with several bursts in
    flight on different lines."""

    def __init__(self, env, port, lines, seed, workers=4, write_share=0.5, snoop=False, partial=False,
                 shared=False):
        self.env = env
        self.port = env.ports[port]
        self.index = port
        self.lines = list(lines)
        self.rng = random.Random(seed + SEED_STRIDE * env.seed_offset)
        self.workers = workers
        self.write_share = write_share
        self.snoop = snoop
        self.partial = partial
        self.shared = shared
        self.sequence = 0
        self.busy = set()
        self.stopped = False
        self.done = 0

    async def run(self, until):
        tasks = [cocotb.start_soon(self.worker(until)) for _ in range(self.workers)]
        for task in tasks:
            await task

    async def worker(self, until):
        env = self.env
        resets = env.reset_count
        while env.cycle < until and not self.stopped and env.reset_count == resets:
            free = [line for line in self.lines if line not in self.busy]
            if not free:
                await ClockCycles(env.clock, 1)
                continue
            line = self.rng.choice(free)
            write = self.rng.random() < self.write_share
            if write and self.shared and not self.may_write(line):
                await ClockCycles(env.clock, 1)
                continue
            self.busy.add(line)
            offset, length = 0, LINE_BYTES
            if self.partial and self.rng.random() < 0.5:
                offset = self.rng.randrange(0, LINE_BYTES)
                length = self.rng.randint(1, LINE_BYTES - offset)
            if write:
                self.sequence += 1
                data = tagged_line(0x40 + self.index, self.sequence, line)[offset:offset + length]
                result = await self.port.write(address_of(line) + offset, data, snoop=self.snoop)
            else:
                result = await self.port.read(address_of(line) + offset, length, snoop=self.snoop)
            if result is None:
                return
            if int(result.resp) != 0 and env.reset_count == resets:
                env.fail(f"{self.port.name} access to {line:#x} answered {int(result.resp)}")
            self.busy.discard(line)
            self.done += 1

    def may_write(self, line):
        """On lines the clusters share, one IO write at a time, and none while
        a MakeUnique of the line is in flight."""
        if line in self.env.scoreboard.pending:
            return False
        for agent in self.env.clusters:
            txn = agent.busy.get(line)
            if txn is not None and txn.opcode == Req.MAKE_UNIQUE:
                return False
        return True
