"""Random traffic that can legitimately drop dirty lines, and the bookkeeping of what the home holds."""

import random
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles, Event

from model.encodings import (
    DIRTY_STATES, LINE_BYTES, VALID_DATA_STATES, WRITE_REQUESTS, AxiResp, Err, Req, Snp, State, address_of,
    tagged_line,
)
from model.maint_model import BY_ADDRESS, MaintOp
from model.scoreboard import CoherenceError

from .cluster_agent import SNOOP_CONTRACT, SnoopPlan
from .maint import DONE, ERROR, Maintenance, by_address, region_walk, way_walk
from .traffic import ClusterTraffic

# A late answer comes well after t + SNOOP_TIMEOUT + 3, so it always times out
LATE_SNOOP = (SNOOP_CONTRACT + 8, SNOOP_CONTRACT + 60)

IO_SEQUENCE = 1 << 20

DROPPING = "dropping"
CLEANING = "cleaning"

# Requests whose own round sends SnpCleanInvalid, and keeps or drops the
# dirty data it gets
ROUND_KIND = {
    Req.MAKE_INVALID: DROPPING,
    Req.CLEAN_UNIQUE: CLEANING,
    Req.MAKE_UNIQUE: CLEANING,
    Req.CLEAN_SHARED: CLEANING,
    Req.CLEAN_OUTER: CLEANING,
    Req.CLEAN_PHYSICAL: CLEANING,
    Req.CLEAN_INVALID: CLEANING,
}

ALLOCATING = (Req.READ_SHARED, Req.READ_UNIQUE, Req.MAKE_UNIQUE)
STORING = (Req.READ_UNIQUE, Req.CLEAN_UNIQUE, Req.MAKE_UNIQUE)

# Every request class from the states that may send it. The clean
# operations go from I or SC, CleanInvalid and MakeInvalid from I only.
EVERY_CLASS = {
    State.I: [(Req.READ_SHARED, 30), (Req.READ_UNIQUE, 24), (Req.MAKE_UNIQUE, 10), (Req.CLEAN_SHARED, 5),
              (Req.CLEAN_OUTER, 3), (Req.CLEAN_PHYSICAL, 4), (Req.CLEAN_INVALID, 6), (Req.MAKE_INVALID, 10)],
    State.SC: [(Req.CLEAN_UNIQUE, 30), (Req.READ_UNIQUE, 10), (Req.EVICT, 15), ("drop", 15),
               (Req.CLEAN_SHARED, 5), (Req.CLEAN_OUTER, 3), (Req.CLEAN_PHYSICAL, 4)],
    State.SD: [(Req.CLEAN_UNIQUE, 40), (Req.WRITE_BACK_FULL, 30), (Req.WRITE_CLEAN_FULL, 30)],
    State.UC: [("store", 40), (Req.EVICT, 30), ("drop", 30)],
    State.UD: [("store", 45), (Req.WRITE_BACK_FULL, 30), (Req.WRITE_CLEAN_FULL, 25)],
    State.UCE: [("store", 100)],
}


class LineGate:
    """A MakeInvalid or an engine invalidate drops the dirty data of its
    round. Its window on a line never overlaps another transaction whose
    round sends SnpCleanInvalid there, so a dirty answer to SnpCleanInvalid
    in the window belongs to it."""

    def __init__(self):
        self.held = {DROPPING: Counter(), CLEANING: Counter()}

    def free(self, kind, lines):
        if kind == DROPPING:
            return all(not self.held[DROPPING][line] and not self.held[CLEANING][line] for line in lines)
        return all(not self.held[DROPPING][line] for line in lines)

    def take(self, kind, lines):
        for line in lines:
            self.held[kind][line] += 1

    def release(self, kind, lines):
        for line in lines:
            self.held[kind][line] -= 1


class HomeValues:
    """Follows every snoop answer, write-back and MakeInvalid, and tells the
    scoreboard which versions reach the home, which the home must keep, and
    where a dirty copy is dropped: a late answer (the home drops it and the
    late cluster has lost the line) or the round of an invalidate."""

    def __init__(self, env):
        self.env = env
        self.gate = LineGate()
        self.windows = {}
        self.caught = {}
        self.invalidating = Counter()
        self.crossed = set()
        self.drops = Counter()
        env.answer_listeners.append(self.answered)
        env.request_listeners.append(self.sent)
        env.response_listeners.append(self.responded)

    def sent(self, cluster, txn):
        scoreboard = self.env.scoreboard
        if txn.opcode in WRITE_REQUESTS:
            scoreboard.receive(txn.line, txn.data, False, f"{txn.opcode.name} of cluster {cluster}")
        elif txn.opcode == Req.MAKE_INVALID:
            self.windows[txn.line] = txn
            self.caught[txn.line] = []

    def responded(self, cluster, txn):
        scoreboard = self.env.scoreboard
        line = txn.line
        if txn.opcode in WRITE_REQUESTS and txn.err == Err.OKAY and id(txn) not in self.crossed:
            scoreboard.receive(line, txn.data, True, f"{txn.opcode.name} of cluster {cluster}")
        self.crossed.discard(id(txn))
        if txn.opcode == Req.MAKE_INVALID and self.windows.get(line) is txn:
            del self.windows[line]
            caught = self.caught.pop(line)
            if not caught:
                return
            # A round that timed out writes the dirty data that came in time
            if txn.err == Err.OKAY:
                self.drop(line, f"the MakeInvalid of cluster {cluster}", None, "MakeInvalid")
            else:
                for data in caught:
                    scoreboard.receive(line, data, True, f"dirty data kept by a MakeInvalid that timed out")

    def answered(self, cluster, snoop):
        """Late answers are always late on purpose, and every other answer of
        the testbench is in time."""
        agent = self.env.clusters[cluster]
        line = snoop.line
        answer = snoop.answer
        data, dirty = answer.data, answer.pass_dirty
        write = agent.writes_pending.get(line)
        what = f"{Snp(snoop.opcode).name} answer of cluster {cluster}"
        if data is None and write is not None:
            # The port answers for the write-back it holds
            if snoop.late_on_purpose:
                return
            data = write.data
            if snoop.opcode != Snp.SHARED:
                dirty = True
                self.crossed.add(id(write))
        if data is None:
            return
        if snoop.late_on_purpose:
            if dirty:
                self.drop(line, f"the late {what}", cluster, "late answer")
            return
        own_round = not snoop.snoop_id & 1
        if dirty and snoop.opcode == Snp.CLEAN_INVALID and own_round:
            if line in self.windows:
                self.caught[line].append(data)
                return
            if self.invalidating[line]:
                self.drop(line, f"an engine invalidate ({what})", None, "engine invalidate")
                return
        kept = dirty and snoop.opcode == Snp.CLEAN_INVALID
        self.env.scoreboard.receive(line, data, kept, what)

    def drop(self, line, cause, late, kind):
        """Clean copies elsewhere keep the dropped value. A round that
        invalidates takes them soon, a late clean leaves them."""
        env = self.env
        env.scoreboard.drop(line, cause)
        self.drops[kind] += 1
        for agent in env.clusters:
            if agent.index != late and agent.cache.state(line) in VALID_DATA_STATES:
                env.stale.setdefault(line, {})[agent.index] = agent.cache.data(line)
        env.note(f"dirty copy of {line:#x} dropped by {cause}")


class Stall:
    """Snoop plan of a cluster that breaks the contract. A share of the
    snoops of its own rounds is answered late, from the state it holds at
    the answer, and a later snoop of a line with an answer still owed waits
    behind it, as in a stalled cluster. Back-invalidations are answered in
    time, because one that times out leaves a copy the filter no longer
    knows."""

    def __init__(self, env, agent, share, seed):
        self.env = env
        self.agent = agent
        self.share = share
        self.rng = random.Random(seed)
        self.due = {}
        self.late = 0

    def owes(self, line):
        return any(item.deferred and item.snoop.line == line for item in self.agent.response_items)

    def __call__(self, agent, snoop):
        if snoop.snoop_id & 1:
            return None
        low, high = LATE_SNOOP
        if self.owes(snoop.line):
            at = max(snoop.cycle + low, self.due[snoop.line] + 2)
        elif self.rng.random() < self.share:
            at = snoop.cycle + self.rng.randint(low, high)
        else:
            return None
        self.due[snoop.line] = at
        self.late += 1
        return SnoopPlan(delay=at - snoop.cycle, late=True, hold_state=True)

    def start(self):
        self.agent.snoop_hooks = [self]

    async def stop(self, limit=1000):
        """Stop breaking the contract once every owed answer is out, which
        also ends every quarantine."""
        env = self.env
        await env.wait_until(lambda: not any(item.deferred for item in self.agent.response_items), limit,
                             "the late answers")
        self.agent.snoop_hooks = []


class OrderTraffic(ClusterTraffic):
    """A cluster sending every request class. A cluster with a late answer
    owed on a line sends no request for it until the answer is out."""

    def __init__(self, env, cluster, lines, values, seed, stall=None, **options):
        super().__init__(env, cluster, lines, seed, choices=EVERY_CLASS, **options)
        self.values = values
        self.stall = stall
        self.sent = Counter()

    def stalled(self, line):
        return self.stall is not None and self.stall.owes(line)

    async def step(self, line):
        await self.send(line, self.choose(self.agent.state(line)))

    async def send(self, line, choice, issued=None):
        """A store, a drop or one request on a line the cluster has no
        request for. issued(txn) is called once the request is queued.
        Returns the finished request, or None if nothing was sent."""
        agent, gate = self.agent, self.values.gate
        state = agent.state(line)
        if choice == "store":
            agent.store(line, self.value(line))
            return None
        if choice == "drop":
            agent.silent_evict(line)
            return None
        if self.stalled(line):
            return None
        if choice == Req.MAKE_UNIQUE and line in self.env.scoreboard.pending:
            choice = Req.READ_UNIQUE
        kind = ROUND_KIND.get(choice)
        if kind is not None and not gate.free(kind, [line]):
            return None
        if kind is not None:
            gate.take(kind, [line])
        try:
            if state == State.I and choice in ALLOCATING:
                resets = self.env.reset_count
                stalled = {other for other in self.lines if self.stalled(other)}
                victim = agent.make_room(line, exclude=self.claimed | stalled)
                if victim is not None:
                    self.requests += 1
                    await victim.finished.wait()
                if self.env.reset_count != resets:
                    return None
            store = self.value(line) if choice in STORING else None
            self.requests += 1
            self.sent[choice] += 1
            txn = agent.request(choice, line, store=store)
            if issued is not None:
                issued(txn)
            await txn.finished.wait()
            return txn
        finally:
            if kind is not None:
                gate.release(kind, [line])


class OrderIo:
    """One AXI port on the clusters' lines and on lines only the AXI ports
    use. On the clusters' lines it reads snoopable and non-snoopable and
    writes snoopable only, because a non-snoopable write would leave cluster
    copies behind. A non-snoopable read of a cluster line sees the home's
    copy and is checked against what the home holds."""

    def __init__(self, env, port, cluster_lines, io_lines, values, seed, workers=3):
        self.env = env
        self.port = env.ports[port]
        self.index = port
        self.cluster_lines = set(cluster_lines)
        self.lines = list(cluster_lines) + list(io_lines)
        self.values = values
        self.rng = random.Random(seed)
        self.workers = workers
        self.sequence = 0
        self.busy = set()
        self.stopped = False
        self.errors_allowed = False
        self.done = Counter()

    async def run(self, until):
        tasks = [cocotb.start_soon(self.worker(until)) for _ in range(self.workers)]
        for task in tasks:
            await task

    def may_write(self, line):
        env = self.env
        if line in env.scoreboard.pending:
            return False
        if line not in self.cluster_lines:
            return True
        if not self.values.gate.free(CLEANING, [line]):
            return False
        return not any(agent.busy.get(line) is not None and agent.busy[line].opcode == Req.MAKE_UNIQUE
                       for agent in env.clusters)

    async def worker(self, until):
        env, rng = self.env, self.rng
        while env.cycle < until and not self.stopped:
            free = [line for line in self.lines if line not in self.busy]
            line = rng.choice(free)
            shared = line in self.cluster_lines
            kind = rng.choices(("read", "home", "write"), (40, 30, 30))[0]
            snoop = shared and kind != "home" or not shared and rng.random() < 0.5
            if kind == "write" and not self.may_write(line):
                await ClockCycles(env.clock, 1)
                continue
            offset, length = 0, LINE_BYTES
            if rng.random() < 0.4:
                offset = rng.randrange(0, LINE_BYTES)
                length = rng.randint(1, LINE_BYTES - offset)
            self.busy.add(line)
            env.note(f"{self.port.name} {kind} {'snoopable' if snoop else 'non-snoopable'} of {line:#x} "
                     f"bytes {offset}..{offset + length - 1}")
            if kind == "write":
                await self.write(line, offset, length, snoop, shared)
            elif kind == "home" and shared:
                await self.home_read(line, offset, length)
            else:
                await self.read(line, offset, length, snoop)
            self.busy.discard(line)
            self.done[(kind, snoop)] += 1
            await ClockCycles(env.clock, rng.randint(0, 8))

    def check_response(self, what, resp, snoop, data=None):
        """Only a snoopable access can time out, and it then writes nothing
        or reads zeros."""
        if resp == AxiResp.OKAY:
            return
        if resp == AxiResp.SLVERR and snoop and self.errors_allowed:
            if data is not None and any(data):
                self.env.fail(f"{self.port.name} {what} answered SLVERR with data {data[:16].hex()}..")
            return
        self.env.fail(f"{self.port.name} {what} answered {resp}")

    async def write(self, line, offset, length, snoop, shared):
        """A partial read shows only some bytes of a value, so the sequence
        numbers of the ports are kept apart from those of the clusters."""
        self.sequence += 1
        data = tagged_line(0x40 + self.index, IO_SEQUENCE * (self.index + 1) + self.sequence,
                           line)[offset:offset + length]
        if shared:
            self.values.gate.take(CLEANING, [line])
        try:
            result = await self.port.write(address_of(line) + offset, data, snoop=snoop)
        finally:
            if shared:
                self.values.gate.release(CLEANING, [line])
        self.env.note(f"{self.port.name} write of {line:#x} answered {int(result.resp)}")
        self.check_response(f"write of {line:#x}", int(result.resp), snoop)

    async def read(self, line, offset, length, snoop):
        result = await self.port.read(address_of(line) + offset, length, snoop=snoop)
        self.env.note(f"{self.port.name} read of {line:#x} answered {int(result.resp)} "
                      f"{bytes(result.data)[:8].hex()}..")
        self.check_response(f"read of {line:#x}", int(result.resp), snoop, bytes(result.data))

    async def home_read(self, line, offset, length):
        await read_home(self.env, self.index, line, offset, length)


async def read_home(env, port, line, offset=0, length=LINE_BYTES):
    """A non-snoopable read, checked against the home's copy."""
    floor = env.scoreboard.home_floor(line)
    result = await env.ports[port].read(address_of(line) + offset, length, snoop=False, check=False)
    env.note(f"io{port} non-snoopable read of {line:#x} answered {int(result.resp)} {bytes(result.data)[:8].hex()}..")
    if int(result.resp) != AxiResp.OKAY:
        env.fail(f"io{port} non-snoopable read of {line:#x} answered {int(result.resp)}")
    env.scoreboard.home_read(f"io{port} non-snoopable", line, offset, result.data, floor)
    return result


class EngineCommands:
    """Engine commands at random times: line-range cleans and invalidates
    over rows of consecutive lines, and SLC walks by region and by ways.
    An invalidate runs only while every cluster keeps its snoop contract,
    because the engine does not tell which of its lines timed out, and
    that decides whether the dirty data is dropped."""

    def __init__(self, env, values, rows, region, seed, gap=(0, 300), regions=None, way_masks=None, weights=None):
        self.env = env
        self.values = values
        self.rows = rows
        self.region = region
        self.rng = random.Random(seed)
        self.gap = gap
        self.regions = regions
        self.way_masks = way_masks
        self.weights = weights
        self.maint = Maintenance(env)
        self.armed = False
        self.done = Counter()
        self.errors = 0
        self.history = []

    def choose(self, invalidate):
        rng = self.rng
        ops = list(MaintOp) if invalidate else [op for op in MaintOp if op != MaintOp.INVALIDATE]
        if self.weights is None:
            op = rng.choice(ops + list(BY_ADDRESS))
        else:
            op = rng.choices(ops, [self.weights[op] for op in ops])[0]
        if op in BY_ADDRESS:
            row = rng.choice(self.rows)
            first = rng.randrange(len(row))
            last = rng.randrange(first, len(row))
            return by_address(op, row[first], row[last]), row[first:last + 1]
        if op in (MaintOp.SLC_CLEAN_REGION, MaintOp.SLC_CLEAN_INVALID_REGION):
            return region_walk(op, self.region if self.regions is None else rng.choice(self.regions)), []
        return way_walk(op, rng.randrange(1, 256) if self.way_masks is None else rng.choice(self.way_masks)), []

    async def run(self, until, invalidate, errors_allowed):
        env, maint, gate = self.env, self.maint, self.values.gate
        if not self.armed:
            await maint.enable_done_irq()
            self.armed = True
        while env.cycle < until:
            command, lines = self.choose(invalidate)
            kind = None
            if command.op in BY_ADDRESS:
                kind = DROPPING if command.op == MaintOp.INVALIDATE else CLEANING
                if not gate.free(kind, lines):
                    await env.cycles(8)
                    continue
                gate.take(kind, lines)
            if command.op == MaintOp.INVALIDATE:
                for line in lines:
                    self.values.invalidating[line] += 1
            env.note(f"engine starts {command.describe()}")
            try:
                await maint.start(command)
                await maint.wait_done(limit=40_000)
            finally:
                if kind is not None:
                    gate.release(kind, lines)
                if command.op == MaintOp.INVALIDATE:
                    for line in lines:
                        self.values.invalidating[line] -= 1
            env.note(f"engine done with {command.describe()}")
            status = await maint.status()
            count, errors, _, _ = await maint.counters()
            what = command.describe()
            if command.op in BY_ADDRESS and count != len(lines):
                env.fail(f"{what} ran {count} line operations, expected {len(lines)}")
            if status not in ((DONE, DONE | ERROR) if errors_allowed else (DONE,)) or \
                    bool(errors) != bool(status & ERROR) or (errors and command.op not in BY_ADDRESS):
                env.fail(f"{what} ended with status {status:#x} and {errors} failed line operations")
            self.errors += errors
            self.done[MaintOp(command.op).name] += 1
            self.history.append((env.cycle, command))
            await env.cycles(self.rng.randint(*self.gap))


# Episodes on SLC sets whose allowed ways are kept pending

# Transactions on a line, and the reads sent a few cycles behind them
LEADERS = [("ReadUnique", 20), ("ReadShared", 10), ("snoopable read", 12), ("write-back", 12),
           ("MakeUnique", 8), ("clean", 8), ("CleanUnique", 6), ("AXI write", 10), ("non-snoopable read", 6),
           ("CleanInvalid", 4)]
FOLLOWERS = [("ReadShared", 20), ("ReadUnique", 15), ("CleanUnique", 10), ("snoopable read", 25),
             ("non-snoopable read", 30)]
CLEANS = (Req.CLEAN_SHARED, Req.CLEAN_OUTER, Req.CLEAN_PHYSICAL)
# DRAM read latency from ARVALID to the last beat, in cycles
READ_LATENCY = [((4, 12), 20), ((4, 40), 40), ((28, 40), 40)]
# SLC walks that drop clean ways
SLC_DROPPING = (MaintOp.SLC_CLEAN_INVALID_REGION, MaintOp.SLC_CLEAN_INVALID_WAYS)


def pick(rng, options):
    return rng.choices([choice for choice, _ in options], [weight for _, weight in options])[0]


def dram_latency(seed):
    """Read latencies that keep some fills pending for most of the limit."""
    rng = random.Random(seed)

    def latency():
        low, high = pick(rng, READ_LATENCY)
        return rng.randint(low, high)
    return latency


class PendingWays:
    """Episodes on lanes of lines that share one SLC set, in regions that
    may fill only one or two of its ways. In each episode a cluster takes
    the target line dirty, reads of other lines of the set take the allowed
    ways and keep them pending on DRAM, and a transaction on the target is
    followed within a few cycles by reads of every kind. Then, at random,
    a MakeInvalid or a CleanInvalid, reads, a fill that evicts the target's
    way, and reads again. The lanes run at once, beside the engine.

    A non-snoopable read that starts while no cluster holds its line dirty
    or has a request for it, and no AXI access or invalidate of the line is
    in flight, must show the newest version, because the home then holds
    it. Other non-snoopable reads are checked against the home's copy."""

    def __init__(self, env, values, lanes, seed, engine=None):
        self.env = env
        self.values = values
        self.lanes = lanes
        self.rng = random.Random(seed)
        self.engine = engine
        lines = [line for lane in lanes for line in lane]
        self.sets = env.model.slc.sets
        self.clusters = [OrderTraffic(env, cluster, lines, values, seed + 1 + cluster)
                         for cluster in range(len(env.clusters))]
        self.ports = [OrderIo(env, port, lines, [], values, seed + 5 + port) for port in range(len(env.ports))]
        self.io_busy = Counter()
        self.leaders = Counter()
        self.followers = Counter()
        self.reads = Counter()
        self.cases = Counter()
        self.sightings = {}
        env.response_listeners.append(self.answered)

    def answered(self, cluster, txn):
        if txn.err != Err.OKAY:
            self.env.fail(f"cluster {cluster} {txn.opcode.name} of {txn.line:#x} answered {txn.err.name}")

    async def run(self, until):
        tasks = [cocotb.start_soon(self.lane(lane, until)) for lane in self.lanes]
        for task in tasks:
            await task

    async def lane(self, lines, until):
        env, rng = self.env, self.rng
        while env.cycle < until:
            await self.episode(lines)
            await env.cycles(rng.randint(0, 40))

    # Who may send what

    def cluster_for(self, line, states):
        env = self.env
        choices = [cluster for cluster, agent in enumerate(env.clusters) if not agent.line_busy(line)
                   and line not in self.clusters[cluster].claimed and agent.state(line) in states]
        return self.rng.choice(choices) if choices else None

    def dirty_owner(self, line):
        return next((agent.index for agent in self.env.clusters if agent.state(line) in DIRTY_STATES), None)

    def at_rest(self, line):
        env = self.env
        if self.io_busy[line] or line in env.scoreboard.pending:
            return False
        if self.values.gate.held[DROPPING][line] or self.values.invalidating[line]:
            return False
        return not any(agent.line_busy(line) or agent.state(line) in DIRTY_STATES for agent in env.clusters)

    # Requests

    async def cluster_send(self, cluster, line, choice, on_pins=None):
        """One cluster request. on_pins is set once it is on the pins, or
        once it is known that nothing goes out."""
        traffic = self.clusters[cluster]
        traffic.claimed.add(line)
        txn = None

        def issued(request):
            if on_pins is not None:
                cocotb.start_soon(self.mark_on_pins(request, on_pins))
        try:
            txn = await traffic.send(line, choice, issued=issued)
        finally:
            traffic.claimed.discard(line)
            if on_pins is not None and txn is None:
                on_pins.set()
        return txn

    async def mark_on_pins(self, txn, on_pins):
        while txn.issue_cycle is None and not txn.finished.is_set():
            await ClockCycles(self.env.clock, 1)
        on_pins.set()

    async def cluster_read(self, line, choice, on_pins=None):
        """ReadShared from I, ReadUnique from I or SC, CleanUnique from SC
        or SD, and afterwards a clean copy dropped at times."""
        states = {Req.READ_SHARED: (State.I,), Req.READ_UNIQUE: (State.I, State.SC),
                  Req.CLEAN_UNIQUE: (State.SC, State.SD)}[choice]
        cluster = self.cluster_for(line, states)
        if cluster is None:
            if on_pins is not None:
                on_pins.set()
            return None
        start = self.env.cycle
        txn = await self.cluster_send(cluster, line, choice, on_pins)
        if txn is None or txn.cancelled:
            return None
        if choice == Req.CLEAN_UNIQUE and txn.with_data:
            self.cases["CleanUnique answered with data"] += 1
        if txn.with_data and choice == Req.READ_SHARED:
            self.sighted(line, txn.data, start, "cluster")
        agent = self.env.clusters[cluster]
        if agent.state(line) in (State.SC, State.UC) and not agent.line_busy(line) and \
                line not in self.clusters[cluster].claimed and self.rng.random() < 0.5:
            agent.silent_evict(line)
        return txn

    async def io_read(self, line, snoop, whole=False, on_pins=None):
        env, rng = self.env, self.rng
        free = [port for port in self.ports if line not in port.busy]
        if not free:
            if on_pins is not None:
                on_pins.set()
            return None
        port = rng.choice(free)
        offset, length = 0, LINE_BYTES
        if not whole and rng.random() < 0.25:
            offset = rng.randrange(LINE_BYTES)
            length = rng.randint(1, LINE_BYTES - offset)
        rest = not snoop and self.at_rest(line)
        since = len(env.scoreboard.versions(line)) - 1
        port.busy.add(line)
        self.io_busy[line] += 1
        if on_pins is not None:
            on_pins.set()
        start = env.cycle
        kind = "snoopable read" if snoop else "non-snoopable read at rest" if rest else "non-snoopable read"
        env.note(f"{port.port.name} {kind} of {line:#x} bytes {offset}..{offset + length - 1}, newest version {since}")
        try:
            if snoop or rest:
                result = await port.port.read(address_of(line) + offset, length, snoop=snoop, check=snoop)
                port.check_response(f"read of {line:#x}", int(result.resp), snoop, bytes(result.data))
                if rest:
                    self.read_at_rest(port.port.name, line, offset, bytes(result.data), since)
            else:
                result = await read_home(env, port.index, line, offset, length)
        finally:
            port.busy.discard(line)
            self.io_busy[line] -= 1
        env.note(f"{port.port.name} {kind} of {line:#x} answered {bytes(result.data)[:8].hex()}..")
        self.reads[kind] += 1
        if length == LINE_BYTES:
            self.sighted(line, bytes(result.data), start, "at rest" if rest else "AXI")
        return result

    def read_at_rest(self, observer, line, offset, data, since):
        try:
            self.env.scoreboard.read_part(observer, line, offset, data, since=since)
        except CoherenceError as error:
            scoreboard = self.env.scoreboard
            writers = ", ".join(f"{index} {scoreboard.writers[line][index]}"
                                for index in range(max(0, since - 4), len(scoreboard.versions(line))))
            self.env.fail(f"non-snoopable read of {line:#x} started with no dirty copy or request of the line "
                          f"in any cluster: {error} (versions {writers}, home floor {scoreboard.floor[line]})")

    async def io_write(self, line, on_pins=None):
        env, rng = self.env, self.rng
        free = [port for port in self.ports if line not in port.busy]
        port = rng.choice(free) if free else None
        if port is None or not port.may_write(line):
            if on_pins is not None:
                on_pins.set()
            return False
        offset, length = 0, LINE_BYTES
        if rng.random() < 0.4:
            offset = rng.randrange(LINE_BYTES)
            length = rng.randint(1, LINE_BYTES - offset)
        port.busy.add(line)
        self.io_busy[line] += 1
        if on_pins is not None:
            on_pins.set()
        try:
            await port.write(line, offset, length, True, True)
        finally:
            port.busy.discard(line)
            self.io_busy[line] -= 1
        return True

    # One episode

    async def episode(self, lines):
        env, rng = self.env, self.rng
        target = rng.choice(lines)
        others = [line for line in lines if line != target]
        tasks = []

        # A dirty owner, and at times a sharer beside it
        if rng.random() < 0.85 and self.dirty_owner(target) is None:
            await self.cluster_read(target, Req.READ_UNIQUE)
        if rng.random() < 0.3:
            await self.cluster_read(target, Req.READ_SHARED)

        # Reads of other lines of the set, which take the allowed ways
        for _ in range(pick(rng, [(0, 15), (1, 40), (2, 30), (3, 15)])):
            tasks.append(cocotb.start_soon(self.fill(rng.choice(others))))
            await env.cycles(rng.randint(0, 8))
        await env.cycles(rng.randint(0, 40))

        # A transaction on the target and reads close behind it
        on_pins = Event()
        tasks.append(cocotb.start_soon(self.lead(target, on_pins)))
        await on_pins.wait()
        for _ in range(pick(rng, [(1, 50), (2, 35), (3, 15)])):
            await env.cycles(rng.randint(0, 10))
            tasks.append(cocotb.start_soon(self.follow(target)))
        for task in tasks:
            await task

        # Drop the dirty data, read, evict the SLC way, read again
        chance = rng.random()
        if chance < 0.6:
            cluster = self.cluster_for(target, (State.I,))
            if cluster is not None:
                await self.cluster_send(cluster, target, Req.MAKE_INVALID)
        elif chance < 0.7:
            cluster = self.cluster_for(target, (State.I,))
            if cluster is not None:
                await self.cluster_send(cluster, target, Req.CLEAN_INVALID)
        for _ in range(rng.randint(0, 2)):
            await self.observe(target)
        if rng.random() < 0.6:
            await self.fill(rng.choice(others))
        for _ in range(rng.randint(1, 2)):
            await self.observe(target)

    async def fill(self, line):
        kind = pick(self.rng, [("snoopable read", 35), ("non-snoopable read", 45), ("ReadShared", 20)])
        if kind == "ReadShared":
            await self.cluster_read(line, Req.READ_SHARED)
        else:
            await self.io_read(line, kind == "snoopable read", whole=True)

    async def observe(self, line):
        kind = pick(self.rng, [("ReadShared", 30), ("snoopable read", 20), ("non-snoopable read", 50)])
        if kind == "ReadShared":
            await self.cluster_read(line, Req.READ_SHARED)
        else:
            await self.io_read(line, kind == "snoopable read")

    async def lead(self, line, on_pins):
        rng = self.rng
        kind = pick(rng, LEADERS)
        self.leaders[kind] += 1
        if kind == "ReadUnique":
            await self.cluster_read(line, Req.READ_UNIQUE, on_pins)
        elif kind == "ReadShared":
            await self.cluster_read(line, Req.READ_SHARED, on_pins)
        elif kind == "CleanUnique":
            await self.cluster_read(line, Req.CLEAN_UNIQUE, on_pins)
        elif kind in ("snoopable read", "non-snoopable read"):
            await self.io_read(line, kind == "snoopable read", on_pins=on_pins)
        elif kind == "AXI write":
            await self.io_write(line, on_pins)
        else:
            choice, states = {
                "write-back": (rng.choice((Req.WRITE_BACK_FULL, Req.WRITE_CLEAN_FULL)), (State.UD, State.SD)),
                "MakeUnique": (Req.MAKE_UNIQUE, (State.I, State.SC)),
                "clean": (rng.choice(CLEANS), (State.I, State.SC)),
                "CleanInvalid": (Req.CLEAN_INVALID, (State.I,)),
            }[kind]
            cluster = self.cluster_for(line, states)
            if cluster is None:
                on_pins.set()
                return
            await self.cluster_send(cluster, line, choice, on_pins)

    async def follow(self, line):
        kind = pick(self.rng, FOLLOWERS)
        self.followers[kind] += 1
        if kind in ("snoopable read", "non-snoopable read"):
            await self.io_read(line, kind == "snoopable read")
        else:
            choice = {"ReadShared": Req.READ_SHARED, "ReadUnique": Req.READ_UNIQUE,
                      "CleanUnique": Req.CLEAN_UNIQUE}[kind]
            await self.cluster_read(line, choice)

    # The case at the pins: an AXI read that shows a cluster's data that
    # DRAM lacks, with no DRAM read of the line, then a non-snoopable read
    # at rest that shows it again with no DRAM read, so the home held it,
    # and then a read after a fill of the set or an SLC walk that drops
    # clean ways

    def dram_read_since(self, start, match):
        for cycle, _, line in reversed(self.env.dram.ar_log):
            if cycle < start:
                return False
            if match(line):
                return True
        return False

    def way_may_have_gone(self, line, since):
        walked = self.engine is not None and any(end > since and command.op in SLC_DROPPING
                                                 for end, command in self.engine.history[-4:])
        return walked or self.dram_read_since(
            since, lambda other: other != line and other % self.sets == line % self.sets)

    def sighted(self, line, data, start, how):
        env = self.env
        scoreboard = env.scoreboard
        stage, value, cycle = self.sightings.get(line, (None, None, None))
        if stage == "held" and self.way_may_have_gone(line, cycle):
            self.cases["read after the way could go"] += 1
            del self.sightings[line]
            stage = None
        # The version after a dropped copy repeats the bytes of the home's
        # copy, so any version with these bytes may name the cluster
        stored = any(entry == data and str(writer).startswith("cluster")
                     for entry, writer in zip(scoreboard.versions(line), scoreboard.writers[line]))
        if not stored or env.dram.line(line) == data or self.dram_read_since(start, lambda other: other == line):
            return
        if how == "AXI" and stage != "held" and value != data:
            self.cases["cluster data DRAM lacks, no DRAM read"] += 1
            self.sightings[line] = ("passed", data, env.cycle)
        elif how == "at rest" and stage == "passed" and value == data:
            self.cases["held by the home afterwards"] += 1
            self.sightings[line] = ("held", data, env.cycle)
