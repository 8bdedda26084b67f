"""Who is admitted in which slot into which entry, against the admission model."""

import random
from dataclasses import dataclass

import cocotb

from lib.admission import (
    HN_ENTRIES, POOL_ENTRIES, REGION_BUSY, TC_ENTRIES, TC_ENTRIES_RESET, AdmissionModel, EntryLayout, Request,
    SlotWatch, Timeline, first_handshakes, written_limits,
)
from lib.bounds import HN, POOL, pool_reset_table, retire_allowance
from lib.env import SEED_STRIDE
from lib.latency import ADMISSION_SLACK, CLUSTER_ELIGIBLE
from lib.maint import MAINT_CMD, MAINT_END_HI, MAINT_END_LO, MAINT_OP, MAINT_START_HI, MAINT_START_LO, \
    MAINT_STATUS, ADDRESS_LOW_MASK, BUSY, CMD_START
from lib.registers import ACTIVE_SLOT, ALL_REQUESTERS, REGION, REGION_STRIDE, RegionSetting, SHADOW_SLOT, STATUS, STATUS_SWAP_PENDING, \
    SWAP
from lib.pool_env import PoolEnv
from lib.steps import expect_equal, start
from model.encodings import (
    FIRST_IO_REQUESTER, FRAME_CYCLES, LINE_BYTES, MAINT_REQUESTER, NUM_CLUSTERS, NUM_IO_PORTS, NUM_REGIONS,
    NUM_SLOTS, SLOT_IDLE, SLOT_CYCLES, Req, State, address_of, initial_line, line_of, reset_slot_owner,
)
from model.maint_model import MaintOp
from test_counters_update import SlotClock, find_slot_clock
from test_monitors import ApbAccesses

REGION_BASE = 0x0100_0000
REGION_SPAN = 0x0010_0000
# An AXI piece is eligible four cycles after its AR handshake, and the
# engine's first line is offered two cycles after the start write. Taking
# the offer-to-eligible delay of the AXI port, the engine is eligible four
# cycles after the write, give or take one.
AXI_READY = 4
ENGINE_READY = (3, 5)


@dataclass
class Target:
    """What a build puts behind each requester number."""
    layout: EntryLayout
    clusters: tuple
    ports: dict
    reset_table: list
    bounds: object


HN_TARGET = Target(HN_ENTRIES, tuple(range(NUM_CLUSTERS)),
                   {FIRST_IO_REQUESTER + port: port for port in range(NUM_IO_PORTS)},
                   [reset_slot_owner(slot) for slot in range(NUM_SLOTS)], HN)
POOL_TARGET = Target(POOL_ENTRIES, (), {port: port for port in range(MAINT_REQUESTER)}, pool_reset_table(), POOL)


class Schedule(SlotClock):
    def next_frame(self, cycle):
        """The first frame boundary after cycle."""
        return cycle + 1 + (self.frame_start - cycle - 1) % FRAME_CYCLES


def region_setting(index, time_critical):
    base = REGION_BASE + REGION_SPAN * index
    return RegionSetting(index, base, base + REGION_SPAN - 1, ALL_REQUESTERS, shareable=False,
                         time_critical=time_critical)


def random_table(rng):
    owners = list(range(MAINT_REQUESTER + 1))
    table = []
    for _ in range(NUM_SLOTS):
        roll = rng.random()
        if roll < 0.15:
            table.append(SLOT_IDLE)
        elif roll < 0.2:
            table.append(rng.randrange(MAINT_REQUESTER + 1, SLOT_IDLE))
        else:
            table.append(rng.choice(owners))
    return table


def effective(table):
    """Values that name no requester are idle."""
    return [owner if owner <= MAINT_REQUESTER else SLOT_IDLE for owner in table]


class Round:
    """One round of requests on a quiet home, checked against the model
    once every transaction has retired."""

    def __init__(self, test, number):
        self.test = test
        self.env = test.env
        self.rng = test.rng
        self.number = number
        self.requests = []
        self.handshakes = {port: [] for port in test.target.ports.values()}
        self.running = True

    def plan(self):
        rng = self.rng
        regions = list(range(NUM_REGIONS))
        rng.shuffle(regions)
        counts = {}
        target = self.test.target
        if not target.clusters:
            ports = sorted(target.ports)
            for requester in (rng.sample(ports, 3) if self.test.heavy else ports):
                if self.test.heavy or rng.random() < 0.6:
                    counts[requester] = 4 if self.test.heavy else rng.randint(1, 3)
            if not self.test.heavy and rng.random() < 0.4:
                counts[MAINT_REQUESTER] = 1
        elif self.test.heavy:
            # Few requesters, each deep, so that their reserved entries run
            # out while slots are still free
            for cluster in rng.sample(range(NUM_CLUSTERS), 2):
                counts[cluster] = 5
            for port in rng.sample(range(NUM_IO_PORTS), 2):
                counts[FIRST_IO_REQUESTER + port] = 2
        else:
            for cluster in range(NUM_CLUSTERS):
                if rng.random() < 0.8:
                    counts[cluster] = rng.randint(1, 3)
            for port in range(NUM_IO_PORTS):
                if rng.random() < 0.6:
                    counts[FIRST_IO_REQUESTER + port] = rng.randint(1, 2)
            if rng.random() < 0.4:
                counts[MAINT_REQUESTER] = 1
        for requester, count in counts.items():
            for _ in range(count):
                if not regions:
                    break
                region = regions.pop()
                number = len(self.requests)
                critical = self.test.critical[region]
                what = (f"round {self.number} request {number} of requester {requester} "
                        f"({'time-critical' if critical else 'best-effort'}, region {region})")
                self.requests.append(Request(number, requester, critical, region, what))

    def line(self, request):
        return self.test.fresh_line(request.region)

    async def run_requester(self, requester, start):
        env = self.env
        own = [request for request in self.requests if request.requester == requester]
        for index, request in enumerate(own):
            if index:
                before = own[index - 1]
                await env.wait_until(lambda: before.seen_ar is not None, 4000, f"DRAM read of {before.what}")
                await env.cycles(self.rng.randint(0, 4 if self.test.heavy else 30))
            else:
                await env.cycles(start)
            line = self.line(request)
            self.test.dram_lines[line] = request
            if requester in self.test.target.clusters:
                await self.cluster_read(request, line)
            elif requester in self.test.target.ports:
                self.test.tasks.append(cocotb.start_soon(self.axi_read(request, line)))
                await env.wait_until(lambda: request.ready is not None, 2000, f"AR handshake of {request.what}")
            else:
                await self.engine_line(request, line)

    async def cluster_read(self, request, line):
        agent = self.env.clusters[request.requester]
        txn = agent.request(Req.READ_SHARED, line)

        async def finish():
            await txn.finished.wait()
            # The agent books the response room one cycle after the issue
            # when its credits were already granted
            eligible = txn.issue_cycle + CLUSTER_ELIGIBLE
            if txn.complete_cycle <= txn.issue_cycle + 1:
                request.ready = (eligible, eligible)
            else:
                request.ready = (eligible, txn.complete_cycle + CLUSTER_ELIGIBLE + ADMISSION_SLACK)
            request.live_until = txn.compack_cycle
            if agent.state(line) in (State.SC, State.UC, State.UCE):
                agent.silent_evict(line)

        self.test.tasks.append(cocotb.start_soon(finish()))
        await self.env.wait_until(lambda: txn.issue_cycle is not None, 2000, f"issue of {request.what}")
        request.ready = (txn.issue_cycle + CLUSTER_ELIGIBLE, txn.issue_cycle + CLUSTER_ELIGIBLE)

    async def axi_read(self, request, line):
        env = self.env
        port = self.test.target.ports[request.requester]
        address = address_of(line)
        task = cocotb.start_soon(env.ports[port].master.read(address, LINE_BYTES, arid=0, cache=0b0011, user=0))
        seen = self.handshakes[port]
        await env.wait_until(lambda: any(item[1] == address for item in seen), 2000, f"AR of {request.what}")
        handshake = next(cycle for cycle, item in seen if item == address)
        request.ready = (handshake + AXI_READY, handshake + AXI_READY)
        result = await task
        expect_equal(env, f"response of {request.what}", int(result.resp), 0)
        expect_equal(env, f"data of {request.what}", bytes(result.data), initial_line(line))
        request.live_until = env.cycle - 1

    async def engine_line(self, request, line):
        watch = self.test.watch
        first = address_of(line)
        written = []
        watch.write(MAINT_OP, int(MaintOp.CLEAN_POC))
        watch.write(MAINT_START_LO, first & ADDRESS_LOW_MASK)
        watch.write(MAINT_START_HI, first >> 32)
        watch.write(MAINT_END_LO, first & ADDRESS_LOW_MASK)
        watch.write(MAINT_END_HI, first >> 32)
        watch.write(MAINT_CMD, CMD_START, written.append)
        await self.env.wait_until(lambda: written, 2000, "start write of the engine")
        request.ready = (written[0] + ENGINE_READY[0], written[0] + ENGINE_READY[1])


class AdmissionTest:
    def __init__(self, env, seed, heavy, target, round_robin):
        self.env = env
        self.round_robin = round_robin
        self.heavy = heavy
        self.target = target
        self.rng = random.Random(seed + SEED_STRIDE * env.seed_offset)
        self.critical = [self.rng.random() < 0.5 for _ in range(NUM_REGIONS)]
        self.next_line = [0] * NUM_REGIONS
        self.limits = TC_ENTRIES_RESET
        self.table = list(target.reset_table)
        self.dram_lines = {}
        self.tasks = []
        self.watch = None
        self.accesses = None
        self.clock = None
        self.stats = {"rounds": 0, "requests": 0, "slots": 0, "reclaimed": 0, "idle_empty": 0, "swaps": 0,
                      "limit_writes": 0, "pool": 0, "engine": 0, "region_writes": 0}
        accept = env.dram.accept_read

        def accepted(cycle, ident, address):
            request = self.dram_lines.get(line_of(address))
            if request is not None and request.seen_ar is None:
                request.seen_ar = env.dram.ar_since
                request.seen_entry = ident
            accept(cycle, ident, address)

        env.dram.accept_read = accepted

    def fresh_line(self, region):
        self.next_line[region] += 1
        return line_of(REGION_BASE + REGION_SPAN * region) + self.next_line[region]

    async def setup(self):
        env = self.env
        for region in range(NUM_REGIONS):
            await env.regs.program_region(region_setting(region, self.critical[region]))
        self.accesses = ApbAccesses(env)
        clock = await find_slot_clock(env, self.accesses)
        self.clock = Schedule(clock.frame_start)

    async def quiet(self):
        env = self.env
        for task in self.tasks:
            await task
        self.tasks = []
        await env.quiesce()
        for _ in range(200):
            if await env.regs.read(REGION_BUSY) == 0 and not await env.regs.read(MAINT_STATUS) & BUSY:
                return
            await env.cycles(8)
        env.fail("REGION_BUSY or the engine still busy long after every transaction completed")

    async def configure(self):
        """Between rounds: region classes, TC_ENTRIES and the shadow table."""
        env, rng = self.env, self.rng
        for region in rng.sample(range(NUM_REGIONS), 3):
            self.critical[region] = not self.critical[region]
            await env.regs.program_region(region_setting(region, self.critical[region]))
        value = sum(rng.choice((1, 2, 2, 1, 0, 3)) << (2 * cluster) for cluster in range(NUM_CLUSTERS))
        await env.regs.write(TC_ENTRIES, value)
        self.limits = written_limits(self.limits, value)
        expect_equal(env, f"TC_ENTRIES after writing {value:#04x}", await env.regs.read(TC_ENTRIES), self.limits)
        shadow = None
        if rng.random() < 0.5:
            shadow = random_table(rng)
            for slot, owner in enumerate(shadow):
                await env.regs.write(SHADOW_SLOT + 4 * slot, owner)
        return shadow

    async def round(self, number):
        env, rng = self.env, self.rng
        await self.quiet()
        shadow = await self.configure()
        current = Round(self, number)
        current.plan()
        timeline = Timeline(self.clock, tables=[effective(self.table), effective(self.table)],
                            limits_before=self.limits)

        self.watch = SlotWatch(env, self.accesses)
        self.watch.start()
        monitors = [cocotb.start_soon(first_handshakes(env, port, current.handshakes[port],
                                                       lambda: current.running))
                    for port in self.target.ports.values()]
        await env.cycles(16)

        # Mid-round register writes
        if shadow is not None:
            async def swap():
                await env.cycles(rng.randint(0, 120))
                self.watch.write(SWAP, 1, lambda cycle: setattr(timeline, "swap_write", cycle))
            self.tasks.append(cocotb.start_soon(swap()))
            timeline.tables[1] = effective(shadow)
        if self.heavy and self.target.layout.limited:
            self.limit_writes(timeline, rng.randint(1, 3))
        elif rng.random() < 0.5:
            self.limit_writes(timeline, 1)

        if rng.random() < 0.5:
            self.flip_region(current, timeline)

        requesters = sorted({request.requester for request in current.requests})
        runners = [cocotb.start_soon(current.run_requester(requester, rng.randint(0, 48)))
                   for requester in requesters]
        for runner in runners:
            await runner
        for task in self.tasks:
            await task
        self.tasks = []
        await env.quiesce()
        await env.wait_until(lambda: self.watch.busy_reads() and self.watch.busy_reads()[-1][1] == 0 and
                             not self.watch.pending, 4000, "REGION_BUSY back at zero")
        if timeline.swap_write is not None:
            boundary = self.clock.next_frame(timeline.swap_write)
            if boundary - timeline.swap_write <= 2:
                boundary += FRAME_CYCLES
            await env.wait_until(lambda: env.cycle > boundary + 2 * SLOT_CYCLES, 2 * FRAME_CYCLES, "frame boundary")
        await env.cycles(3 * SLOT_CYCLES)
        await self.watch.stop()
        current.running = False
        for monitor in monitors:
            await monitor

        if shadow is not None:
            self.table = shadow
            self.stats["swaps"] += 1
            expect_equal(env, "SWAP after the swap", await env.regs.read(SWAP) & 1, 0)
            expect_equal(env, "STATUS swap pending after the swap",
                         await env.regs.read(STATUS) & STATUS_SWAP_PENDING, 0)
            for slot in rng.sample(range(NUM_SLOTS), 4):
                expect_equal(env, f"ACTIVE_SLOT[{slot}] after the swap", await env.regs.read(ACTIVE_SLOT + 4 * slot),
                             shadow[slot])
        self.check(current, timeline)

    def limit_writes(self, timeline, count):
        """TC_ENTRIES writes in mid-round, in order, each with its value."""
        env, rng = self.env, self.rng
        writes = []
        for _ in range(count):
            value = sum(rng.choice((1, 2, 0)) << (2 * cluster) for cluster in range(NUM_CLUSTERS))
            self.limits = written_limits(self.limits, value)
            writes.append((value, self.limits))
        self.stats["limit_writes"] += count

        async def write():
            for value, after in writes:
                await env.cycles(rng.randint(0, 150 // count))
                self.watch.write(TC_ENTRIES, value, lambda cycle, after=after: timeline.limit_writes.append(
                    (cycle, after)))

        self.tasks.append(cocotb.start_soon(write()))

    def flip_region(self, current, timeline):
        """Turn the class of one region of the round over while its request
        may still wait, without disabling it first."""
        env, rng = self.env, self.rng
        region = rng.choice(current.requests).region
        critical = not self.critical[region]
        setting = region_setting(region, critical)
        control = 1 | (int(critical) << 2) | (0xFF << 8) | (ALL_REQUESTERS << 16)

        def written(cycle):
            timeline.region_writes.append((cycle, region, critical))
            env.model.set_region(region, setting.model())

        async def write():
            await env.cycles(rng.randint(0, 150))
            self.watch.write(REGION + REGION_STRIDE * region, control, written)

        self.tasks.append(cocotb.start_soon(write()))
        self.critical[region] = critical
        self.stats["region_writes"] += 1

    def retire_windows(self, current):
        """From REGION_BUSY: a read of 1 in cycle a means not retired before
        a - 2, a read of 0 after it means retired by a - 1."""
        reads = self.watch.busy_reads()
        env = self.env
        for request in current.requests:
            bit = 1 << request.region
            low = request.ready[0]
            last_one, first_zero = None, None
            for cycle, value in reads:
                if cycle <= request.ready[0]:
                    if value & bit:
                        env.fail(f"REGION_BUSY bit {request.region} set in cycle {cycle}, before {request.what} "
                                 f"could be admitted (eligible from cycle {request.ready[0]})")
                    continue
                if value & bit:
                    last_one = cycle
                elif last_one is not None or (request.live_until is not None and cycle > request.live_until):
                    first_zero = cycle
                    break
                if request.seen_ar is not None and request.live_until is not None and \
                        request.seen_ar < cycle < request.live_until and not value & bit:
                    env.fail(f"REGION_BUSY bit {request.region} clear in cycle {cycle} while {request.what} was "
                             f"live (ARVALID in {request.seen_ar}, last seen in {request.live_until})")
            if first_zero is None:
                env.fail(f"REGION_BUSY bit {request.region} never cleared after {request.what}")
            if request.live_until is not None:
                allowance = retire_allowance(request.requester, env.model.regions, build=self.target.bounds)
                if first_zero - 1 > request.live_until + allowance + 2:
                    env.fail(f"REGION_BUSY bit {request.region} still set in cycle {first_zero - 1}, more than "
                             f"{allowance} + 2 cycles after the end of {request.what} in {request.live_until}")
            if last_one is not None:
                low = max(low, last_one - 2)
            request.retire = (low, first_zero - 1)

    def check(self, current, timeline):
        env = self.env
        for request in current.requests:
            if request.ready is None:
                env.fail(f"{request.what} was never issued")
            if request.requester != MAINT_REQUESTER and request.seen_entry is None:
                env.fail(f"{request.what} never read DRAM, so its entry is unseen")
        self.retire_windows(current)
        outcomes = self.watch.outcomes(self.clock, env.fail)
        first = min(request.ready[0] for request in current.requests)
        starts = [cycle for cycle in sorted(outcomes) if cycle >= first - 2 * SLOT_CYCLES]
        for earlier, later in zip(starts, starts[1:]):
            if later - earlier != SLOT_CYCLES:
                env.fail(f"slot starts {earlier} to {later} not all covered by the counter reads")
        model = AdmissionModel(current.requests, timeline, self.watch.busy_reads(), self.target.layout,
                               round_robin=self.round_robin)
        problem = model.run(starts, outcomes)
        if problem:
            for request in current.requests:
                env.log.info(f"{request.what}: ready {request.ready}, ARVALID {request.seen_ar}, "
                             f"entry {request.seen_entry}, retire {request.retire}")
            for cycle in starts:
                env.log.info(f"slot start {cycle} slot {self.clock.slot_of(cycle)} owners "
                             f"{sorted(timeline.owners_at(cycle))} outcome {outcomes[cycle]}")
            env.fail(f"round {current.number}: {problem}")
        self.stats["rounds"] += 1
        self.stats["requests"] += len(current.requests)
        self.stats["slots"] += len(starts)
        self.stats["reclaimed"] += sum(outcomes[cycle][1] for cycle in starts)
        self.stats["idle_empty"] += sum(1 for cycle in starts if outcomes[cycle] == (1, 0))
        self.stats["pool"] += sum(1 for request in current.requests if request.seen_entry in self.target.layout.pool)
        self.stats["engine"] += sum(1 for request in current.requests if request.requester == MAINT_REQUESTER)


async def run(dut, seed, rounds, heavy=False, target=HN_TARGET, round_robin=False):
    if target is HN_TARGET:
        env = await start(dut, regions=[], seed=seed, watchdog=400_000)
        env.track_model = False
    else:
        env = PoolEnv(dut, seed=seed, watchdog=400_000, slc_kib=32)
        await env.init([])
    env.dram.slowest = True
    test = AdmissionTest(env, seed, heavy, target, round_robin)
    await test.setup()
    for number in range(rounds):
        await test.round(number)
    env.log.info(f"admission model: {test.stats}")
    wanted = ["reclaimed", "idle_empty", "swaps", "pool", "region_writes"] + ([] if heavy else ["engine"]) + \
        (["limit_writes"] if target.layout.limited else [])
    missed = [name for name in wanted if not test.stats[name]]
    if missed:
        env.fail(f"the rounds never reached {missed}")
    env.finish()


@cocotb.test()
async def test_adm_slots(dut):
    """Clusters, AXI ports and the engine in time-critical and best-effort
    regions, with TC_ENTRIES rewritten and tables swapped in mid-round."""
    await run(dut, seed=461, rounds=30)
