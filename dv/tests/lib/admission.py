"""Reference model of slot admission, and what the pins and registers show of it."""

from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge

from model.encodings import FIRST_IO_REQUESTER, NUM_CLUSTERS, NUM_IO_PORTS, NUM_REQUESTERS, \
    NUM_SLOTS, SLOT_CYCLES

from .registers import IDLE_SLOTS, RECLAIMED_SLOTS

REGION_BUSY = 0x034
TC_ENTRIES = 0x030
TC_ENTRIES_RESET = 0x55
COUNTER_MASK = 0xFFFF_FFFF
# Cap on the branches the model follows at once, far above what a round needs
MAX_STATES = 20_000


@dataclass(frozen=True)
class EntryLayout:
    """Reserved entries of every requester, the shared pool, and the
    requesters that TC_ENTRIES limits."""
    reserved: dict
    pool: tuple
    limited: tuple


HN_ENTRIES = EntryLayout(
    reserved={**{cluster: (2 * cluster, 2 * cluster + 1) for cluster in range(NUM_CLUSTERS)},
              **{FIRST_IO_REQUESTER + port: (8 + port,) for port in range(NUM_IO_PORTS)},
              NUM_REQUESTERS - 1: (12,)},
    pool=(13, 14, 15),
    limited=tuple(range(NUM_CLUSTERS)))
POOL_ENTRIES = EntryLayout(reserved={requester: (requester,) for requester in range(NUM_REQUESTERS)},
                           pool=tuple(range(NUM_REQUESTERS, 16)), limited=())


def limit_of(value, requester):
    return (value >> (2 * requester)) & 3


def written_limits(old, value):
    """A field written as 0 or 3 keeps its old value."""
    result = old
    for cluster in range(NUM_CLUSTERS):
        field_value = limit_of(value, cluster)
        if field_value in (1, 2):
            result = (result & ~(3 << (2 * cluster))) | (field_value << (2 * cluster))
    return result


@dataclass
class Request:
    """One transaction as the model sees it. ready is the window of cycles
    in which its head becomes eligible if an entry is open, retire the
    window in which its entry is released. seen_entry is the DRAM ARID and
    seen_ar the first ARVALID cycle, where the transaction read DRAM."""
    number: int
    requester: int
    time_critical: bool
    region: int
    what: str
    ready: tuple = None
    retire: tuple = None
    seen_entry: int = None
    seen_ar: int = None
    live_until: int = None


@dataclass
class Timeline:
    """The register writes of one round: the active table before and after
    the swap write, and the TC_ENTRIES and region writes with their cycles."""
    slot_start: object
    tables: list = field(default_factory=list)
    swap_write: int = None
    limit_writes: list = field(default_factory=list)
    limits_before: int = TC_ENTRIES_RESET
    region_writes: list = field(default_factory=list)

    def critical_at(self, request, cycle):
        """A region write in cycle w reaches admissions from w + 2."""
        value = request.time_critical
        for written, region, critical in self.region_writes:
            if region == request.region and written + 2 <= cycle:
                value = critical
        return value

    def limits_at(self, cycle):
        value = self.limits_before
        for written, after in self.limit_writes:
            if written + 1 <= cycle:
                value = after
        return value

    def owners_at(self, cycle):
        """Owner choices of the slot starting in cycle. A swap write within
        two cycles of a frame boundary may take that boundary or the next."""
        slot = self.slot_start.slot_of(cycle)
        old, new = self.tables
        if self.swap_write is None:
            return {old[slot]}
        boundary = self.slot_start.next_frame(self.swap_write)
        if cycle < boundary:
            return {old[slot]}
        if boundary - self.swap_write > 2 or cycle >= boundary + NUM_SLOTS * SLOT_CYCLES:
            return {new[slot]}
        return {old[slot], new[slot]}


class SlotWatch:
    """Reads IDLE_SLOTS, RECLAIMED_SLOTS and REGION_BUSY in turn, two cycles
    each, so every counter is read at least once a slot. Writes the test
    queues go in between, one per turn."""

    def __init__(self, env, accesses):
        self.env = env
        self.accesses = accesses
        self.reads = {IDLE_SLOTS: [], RECLAIMED_SLOTS: [], REGION_BUSY: []}
        self.queue = deque()
        self.pending = 0
        self.running = False
        self.task = None

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self.loop())

    async def stop(self):
        self.running = False
        await self.task

    def write(self, address, value, done=None):
        self.pending += 1
        self.queue.append((address, value, done))

    async def loop(self):
        regs = self.env.regs
        while self.running or self.queue:
            if self.queue:
                address, value, done = self.queue.popleft()
                first = len(self.accesses.cycles)
                await regs.write(address, value)
                if done is not None:
                    done(self.accesses.cycles[first])
                self.pending -= 1
            for address in (IDLE_SLOTS, RECLAIMED_SLOTS, REGION_BUSY):
                first = len(self.accesses.cycles)
                value = await regs.read(address)
                self.reads[address].append((self.accesses.cycles[first], value))

    def outcomes(self, slot_start, check):
        """Idle and reclaimed flags of every slot start the reads cover. A
        read in cycle a sees the slot starts up to a - 2. check(message) is
        called where the counters moved without a slot start."""
        result = {}
        for address, name in ((IDLE_SLOTS, "idle"), (RECLAIMED_SLOTS, "reclaimed")):
            reads = self.reads[address]
            for (before, old), (after, new) in zip(reads, reads[1:]):
                starts = slot_start.starts(before - 1, after - 2)
                delta = (new - old) & COUNTER_MASK
                if not starts:
                    if delta:
                        check(f"{name} count moved by {delta} between reads in cycles {before} and {after}, "
                              f"with no slot start between")
                    continue
                if len(starts) > 1 or delta > 1:
                    check(f"{name} count moved by {delta} over slot starts {starts}")
                    continue
                result.setdefault(starts[0], {})[name] = delta
        return {cycle: (flags["idle"], flags["reclaimed"]) for cycle, flags in result.items()
                if "idle" in flags and "reclaimed" in flags}

    def busy_reads(self):
        return self.reads[REGION_BUSY]


class AdmissionModel:
    """Follows every run of the schedule that the specification allows, and
    drops those that disagree with the slot outcomes, the entries seen on
    DRAM ARID and the first ARVALID of each request. Freedom comes from
    the round robin, which the specification leaves open, and from the
    windows of eligibility and retirement that the pins cannot close."""

    def __init__(self, requests, timeline, busy_reads=(), layout=HN_ENTRIES, round_robin=False):
        self.layout = layout
        self.round_robin = round_robin
        self.requests = requests
        self.timeline = timeline
        self.busy_reads = busy_reads
        self.by_requester = {}
        for request in requests:
            self.by_requester.setdefault(request.requester, []).append(request)

    # A state is the index of every requester's head, the holder of every
    # entry and, in round-robin mode, the last requester admitted in a
    # reclaimed slot

    def initial(self):
        heads, entries = tuple(0 for _ in range(NUM_REQUESTERS)), tuple(None for _ in range(16))
        if not self.round_robin:
            return {(heads, entries, None)}
        return {(heads, entries, last) for last in range(NUM_REQUESTERS)}

    def head(self, state, requester):
        queue = self.by_requester.get(requester, [])
        index = state[0][requester]
        return queue[index] if index < len(queue) else None

    def open_entries(self, entries, request, cycle, with_pool):
        """Entries the head may take, in the order it takes them."""
        own = self.layout.reserved[request.requester]
        time_critical = self.timeline.critical_at(request, cycle)
        if time_critical and request.requester in self.layout.limited:
            critical = sum(1 for entry in own if entries[entry] is not None and entries[entry][1])
            if critical >= limit_of(self.timeline.limits_at(cycle), request.requester):
                return []
        choices = [entry for entry in own if entries[entry] is None]
        if with_pool and not time_critical:
            choices += [entry for entry in self.layout.pool if entries[entry] is None]
        return choices

    def releases(self, entries, cycle):
        """Every way the entries can stand at a slot start: certain releases
        applied, each release still in its window taken or not."""
        fixed = list(entries)
        open_ones = []
        for entry, holder in enumerate(entries):
            if holder is None:
                continue
            low, high = self.requests[holder[0]].retire
            if cycle > high + 1:
                fixed[entry] = None
            elif cycle >= low:
                open_ones.append(entry)
        results = []
        for mask in range(1 << len(open_ones)):
            variant = list(fixed)
            for bit, entry in enumerate(open_ones):
                if mask >> bit & 1:
                    variant[entry] = None
            results.append(tuple(variant))
        return results

    def ready(self, request, cycle):
        """True, False, or None while the pins cannot tell."""
        low, high = request.ready
        if cycle >= high:
            return True
        if cycle < low:
            return False
        return None

    def admit(self, state, request, entry, cycle, reclaimed=False):
        heads = list(state[0])
        heads[request.requester] += 1
        entries = list(state[1])
        entries[entry] = (request.number, self.timeline.critical_at(request, cycle))
        last = request.requester if reclaimed and self.round_robin else state[2]
        return (tuple(heads), tuple(entries), last)

    def step(self, state, cycle):
        """Successors of state at the slot start in cycle, each with its
        outcome (idle, reclaimed) and the request admitted, if any."""
        results = []
        for entries in self.releases(state[1], cycle):
            base = (state[0], entries, state[2])
            readiness = {}
            unsure = []
            for requester in self.by_requester:
                head = self.head(base, requester)
                if head is None:
                    continue
                value = self.ready(head, cycle)
                readiness[requester] = value
                if value is None:
                    unsure.append(requester)
            for mask in range(1 << len(unsure)):
                ready = dict(readiness)
                for bit, requester in enumerate(unsure):
                    ready[requester] = bool(mask >> bit & 1)
                for owner in self.timeline.owners_at(cycle):
                    results += self.decide(base, cycle, ready, owner)
        return results

    def decide(self, state, cycle, ready, owner):
        entries = state[1]
        if owner < NUM_REQUESTERS and ready.get(owner):
            head = self.head(state, owner)
            choices = self.open_entries(entries, head, cycle, with_pool=False)
            if choices:
                return [((0, 0), head, choices[0], self.admit(state, head, choices[0], cycle))]
        results = []
        order = sorted(ready)
        if self.round_robin:
            # The first candidate after the last one admitted in a reclaimed slot
            order = sorted(ready, key=lambda requester: (requester - state[2] - 1) % NUM_REQUESTERS)
        for requester in order:
            if not ready[requester]:
                continue
            head = self.head(state, requester)
            choices = self.open_entries(entries, head, cycle, with_pool=True)
            if choices:
                results.append(((1, 1), head, choices[0], self.admit(state, head, choices[0], cycle, reclaimed=True)))
                if self.round_robin:
                    break
        if not results:
            results.append(((1, 0), None, None, state))
        return results

    def run(self, slot_starts, outcomes):
        """Returns None when some run matches everything seen, else a
        description of where the last runs died."""
        states = self.initial()
        for cycle in slot_starts:
            seen = outcomes.get(cycle)
            survivors = set()
            rejected = []
            for state in states:
                for outcome, request, entry, after in self.step(state, cycle):
                    reason = self.reject(state, after, cycle, seen, outcome, request, entry)
                    if reason:
                        rejected.append(reason)
                    else:
                        survivors.add(after)
            if not survivors:
                return (f"slot start in cycle {cycle} (slot {self.timeline.slot_start.slot_of(cycle)}, owners "
                        f"{sorted(self.timeline.owners_at(cycle))}, TC_ENTRIES {self.timeline.limits_at(cycle):#x}): "
                        f"no run of the model fits, for example {rejected[0] if rejected else 'no successor'}")
            if len(survivors) > MAX_STATES:
                return f"more than {MAX_STATES} runs open at cycle {cycle}"
            states = survivors
        unfinished = None
        for state in states:
            left = [request for request in self.requests if state[0][request.requester] <= self.index(request)]
            if not left:
                return None
            unfinished = left[0]
        return f"every run leaves {unfinished.what} unadmitted after the last slot start"

    def busy_disagrees(self, request, cycle):
        """REGION_BUSY of the request's region reads 0 up to its admission
        in cycle and 1 from the cycle after it until its entry may retire."""
        bit = 1 << request.region
        for read, value in self.busy_reads:
            if read <= cycle and value & bit:
                return f"{request.what} admitted in cycle {cycle}, but REGION_BUSY was set in cycle {read}"
            if cycle < read < request.retire[0] and not value & bit:
                return f"{request.what} admitted in cycle {cycle}, but REGION_BUSY was clear in cycle {read}"
        return None

    def index(self, request):
        return self.by_requester[request.requester].index(request)

    def reject(self, state, after, cycle, seen, outcome, request, entry):
        if seen is not None and seen != outcome:
            return f"outcome (idle, reclaimed) {outcome} where the counters show {seen}"
        if request is not None:
            if request.seen_entry is not None and request.seen_entry != entry:
                return f"{request.what} into entry {entry} where DRAM ARID shows {request.seen_entry}"
            if request.seen_ar is not None and request.seen_ar <= cycle:
                return f"{request.what} admitted in cycle {cycle}, not before its ARVALID in {request.seen_ar}"
            reason = self.busy_disagrees(request, cycle)
            if reason:
                return reason
        for requester in self.by_requester:
            head = self.head(after, requester)
            if head is not None and head.seen_ar is not None and head.seen_ar <= cycle + SLOT_CYCLES:
                return f"{head.what} still waits after its ARVALID in cycle {head.seen_ar}"
        return None


async def first_handshakes(env, port, sink, running):
    """AR handshakes of one AXI port: cycle and address, at the pins."""
    dut = env.dut
    valid = getattr(dut, f"io{port}_arvalid")
    ready = getattr(dut, f"io{port}_arready")
    address = getattr(dut, f"io{port}_araddr")
    while running():
        await FallingEdge(env.clock)
        if int(valid.value) and int(ready.value):
            sink.append((env.cycle, int(address.value)))
