"""Time-critical admission into reserved tracker entries, seen through DRAM ARID."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from lib.env import SEED_STRIDE
from lib.bounds import retire_allowance
from lib.latency import ADMISSION_SLACK, CLUSTER_ELIGIBLE, PIN_DELAY, line_bound, reset_table
from lib.registers import ALL_REQUESTERS, CLUSTERS, MAX_LATENCY, MONITOR_STRIDE, RegionSetting
from lib.steps import expect_equal, expect_outcome, start
from lib.traffic import IoTraffic
from model.encodings import MAINT_REQUESTER, NUM_CLUSTERS, NUM_IO_PORTS, Err, Req, State, line_of

TC_ENTRIES = 0x030
REGION_BUSY = 0x034
TC_ENTRIES_RESET = 0x55
POOL_ENTRIES = (13, 14, 15)

TC_BASE = 0x0010_0000
TC_LIMIT = 0x001F_FFFF
BE_BASE = 0x0020_0000
BE_LIMIT = 0x002F_FFFF
IO_BASE = 0x0060_0000
IO_LIMIT = 0x006F_FFFF
TC_HOSTS = CLUSTERS | (1 << MAINT_REQUESTER)
RESTRICTED_BASE = 0x0080_0000
RESTRICTED_LIMIT = 0x0080_FFFF
RESTRICTED_HOST = 0
UNMAPPED_BASE = 0x0090_0000


def admission_regions():
    return [
        RegionSetting(0, TC_BASE, TC_LIMIT, TC_HOSTS, shareable=True, time_critical=True),
        RegionSetting(1, BE_BASE, BE_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=False),
        RegionSetting(2, IO_BASE, IO_LIMIT, ALL_REQUESTERS, shareable=False, time_critical=False),
    ]


def reserved_entries(cluster):
    return (2 * cluster, 2 * cluster + 1)


def limit_field(value, cluster):
    return (value >> (2 * cluster)) & 3


def written_limits(old, value):
    """TC_ENTRIES after a write: a field of 0 or 3 keeps its old value."""
    result = old
    for cluster in range(NUM_CLUSTERS):
        field = limit_field(value, cluster)
        if field in (1, 2):
            result = (result & ~(3 << (2 * cluster))) | (field << (2 * cluster))
    return result


class Lines:
    """Fresh lines, so that every cluster read misses and shows its entry on AR."""

    def __init__(self):
        self.next = {TC_BASE: 0, BE_BASE: 0, IO_BASE: 0}

    def take(self, base):
        line = line_of(base) + self.next[base]
        self.next[base] += 1
        return line

    def tc(self):
        return self.take(TC_BASE)

    def be(self):
        return self.take(BE_BASE)


class ReadLog:
    """First ARVALID cycle and ARID of every DRAM read, and the cycle of its
    last beat, by line."""

    def __init__(self, env):
        self.reads = {}
        self.done = {}
        dram = env.dram
        accept = dram.accept_read
        finish = dram.finish_read

        def accepted(cycle, ident, address):
            self.reads.setdefault(line_of(address), []).append((dram.ar_since, ident))
            accept(cycle, ident, address)

        def finished(read, cycle):
            self.done.setdefault(read.line, []).append(cycle)
            finish(read, cycle)

        dram.accept_read = accepted
        dram.finish_read = finished

    def first(self, env, line):
        seen = self.reads.get(line)
        if not seen:
            env.fail(f"no DRAM read of {line:#x}")
        return seen[0]


class Admission:
    """Cluster reads with their class, and the TC_ENTRIES value in force."""

    def __init__(self, env):
        self.env = env
        self.log = ReadLog(env)
        self.limits = TC_ENTRIES_RESET
        self.limit_history = [(0, TC_ENTRIES_RESET)]
        self.records = []
        self.checking = True

    async def write_limits(self, value):
        await self.env.regs.write(TC_ENTRIES, value)
        self.limits = written_limits(self.limits, value)
        self.limit_history.append((self.env.cycle, self.limits))

    async def set_limit(self, cluster, limit):
        await self.write_limits(limit << (2 * cluster))

    def limits_between(self, first, last, cluster):
        """Every limit of the cluster that may have applied in [first, last].
        A write's cycle is taken after its access phase, so either value is
        possible for two cycles around it."""
        values = set()
        for index, (cycle, value) in enumerate(self.limit_history):
            ends = self.limit_history[index + 1][0] + 2 if index + 1 < len(self.limit_history) else None
            if cycle - 2 <= last and (ends is None or ends >= first):
                values.add(limit_field(value, cluster))
        return values

    def read(self, cluster, line, time_critical):
        txn = self.env.clusters[cluster].request(Req.READ_SHARED, line)
        self.records.append((cluster, txn, time_critical))
        return txn

    async def settle(self, txns):
        for txn in txns:
            await txn.finished.wait()

    def ar(self, txn):
        return self.log.first(self.env, txn.line)

    def check_data(self, cluster, txn):
        """A fresh line has nothing ahead of it, so the model serves it now."""
        env = self.env
        outcome = env.model.cluster_request(cluster, Req.READ_SHARED, txn.line)
        expect_outcome(env, f"cluster {cluster} ReadShared of {txn.line:#x}", txn, outcome)
        if env.clusters[cluster].state(txn.line) != State.I:
            env.clusters[cluster].silent_evict(txn.line)

    def check_rules(self):
        """Entries at the pins. A cluster's requests are admitted in order, a
        read is admitted before its AR and its entry is busy until after its
        CompAck. So an older read whose CompAck comes after a younger one's AR
        held its entry when the younger one was admitted."""
        env = self.env
        counts = {"tc_pairs": 0, "tc_waited": 0, "tc": 0, "be_pool": 0}
        for cluster, txn, time_critical in self.records:
            if txn.end_cycle is None or txn.compack_cycle is None:
                env.fail(f"cluster {cluster} read of {txn.line:#x} did not complete")
            _, entry = self.ar(txn)
            reserved = reserved_entries(cluster)
            what = f"cluster {cluster} {'time-critical' if time_critical else 'best-effort'} read of {txn.line:#x}"
            if time_critical:
                counts["tc"] += 1
                if entry not in reserved:
                    env.fail(f"{what} ran in entry {entry}, outside its reserved entries {reserved}")
            elif entry not in reserved + POOL_ENTRIES:
                env.fail(f"{what} ran in entry {entry}, neither reserved {reserved} nor pool")
            elif entry in POOL_ENTRIES:
                counts["be_pool"] += 1
            if not time_critical:
                continue

            arvalid, _ = self.ar(txn)
            limits = self.limits_between(txn.issue_cycle, arvalid, cluster)
            live = []
            for other_cluster, other, other_tc in self.records:
                if other is txn or other_cluster != cluster or not other_tc:
                    continue
                if other.issue_cycle < txn.issue_cycle and other.compack_cycle >= arvalid:
                    live.append(other)
            if len(live) >= max(limits):
                env.fail(f"{what} went to DRAM in cycle {arvalid} while {len(live)} time-critical reads of "
                         f"cluster {cluster} held entries, TC_ENTRIES field {sorted(limits)}")
            if live:
                counts["tc_pairs"] += 1
            for other_cluster, other, other_tc in self.records:
                if other_cluster == cluster and other_tc and other is not txn and \
                        other.issue_cycle < txn.issue_cycle and \
                        txn.complete_cycle + CLUSTER_ELIGIBLE < other.compack_cycle < arvalid:
                    counts["tc_waited"] += 1
                    break
        return counts

    def start_bound(self, cluster, txn, time_critical):
        """A cycle at or after eligibility, from the pins: complete at the
        port, the head before it admitted, one reserved entry free and, for
        a time-critical head under a limit of 1, no other time-critical read
        of the cluster live."""
        earlier = [(other, other_tc) for other_cluster, other, other_tc in self.records
                   if other_cluster == cluster and other.issue_cycle < txn.issue_cycle]
        start = txn.complete_cycle + CLUSTER_ELIGIBLE
        retire = retire_allowance(cluster, self.env.model.regions)
        if earlier:
            previous = max(earlier, key=lambda item: item[0].issue_cycle)[0]
            start = max(start, self.ar(previous)[0] + ADMISSION_SLACK)
        retires = sorted(other.end_cycle + retire for other, _ in earlier)
        if len(retires) >= 2:
            start = max(start, retires[-2] + ADMISSION_SLACK)
        if time_critical:
            arvalid, _ = self.ar(txn)
            if 1 in self.limits_between(txn.issue_cycle, arvalid, cluster):
                critical = [other.end_cycle + retire for other, other_tc in earlier if other_tc]
                if critical:
                    start = max(start, max(critical) + ADMISSION_SLACK)
        return start

    def check_latency(self, table):
        env = self.env
        worst = {}
        for cluster, txn, time_critical in self.records:
            _, region = env.model.region_for(txn.line)
            bound = line_bound(cluster, region, table, env.model.regions)
            latency = txn.end_cycle - PIN_DELAY - self.start_bound(cluster, txn, time_critical)
            if latency > bound:
                env.fail(f"cluster {cluster} read of {txn.line:#x} took {latency} cycles, bound {bound}")
            key = (cluster, time_critical)
            worst[key] = max(worst.get(key, latency), latency)
        for (cluster, time_critical), value in sorted(worst.items()):
            env.log.info(f"cluster {cluster} {'time-critical' if time_critical else 'best-effort'}: "
                         f"worst latency {value} cycles")
        return worst


async def setup(dut, seed, watchdog=60_000):
    env = await start(dut, regions=admission_regions(), seed=seed, watchdog=watchdog)
    # Every DRAM read ends as late as the limit allows, which keeps each
    # entry busy for about 45 cycles and leaves several slots to watch.
    env.dram.slowest = True
    return env, Admission(env), Lines()


@cocotb.test()
async def test_adm_interleaved(dut):
    """One cluster at a time against an idle home, so that every slot but
    its own is reclaimed and the pool is free."""
    env, adm, lines = await setup(dut, seed=401)
    expect_equal(env, "TC_ENTRIES after reset", await env.regs.read(TC_ENTRIES), TC_ENTRIES_RESET)

    for cluster in range(NUM_CLUSTERS):
        reserved = reserved_entries(cluster)
        low, high = reserved

        # Best-effort behind two held best-effort reads takes the pool
        first = adm.read(cluster, lines.be(), False)
        second = adm.read(cluster, lines.be(), False)
        third = adm.read(cluster, lines.be(), False)
        await adm.settle([first, second, third])
        expect_equal(env, f"cluster {cluster} entries of three best-effort reads",
                     [adm.ar(txn)[1] for txn in (first, second, third)], [low, high, POOL_ENTRIES[0]])
        if adm.ar(third)[0] >= min(first.compack_cycle, second.compack_cycle):
            env.fail(f"cluster {cluster} best-effort read waited for a reserved entry with the pool free")
        await env.quiesce()

        # Time-critical behind two held best-effort reads waits for its own entry
        first = adm.read(cluster, lines.be(), False)
        second = adm.read(cluster, lines.be(), False)
        third = adm.read(cluster, lines.tc(), True)
        await adm.settle([first, second, third])
        arvalid, entry = adm.ar(third)
        if entry not in reserved:
            env.fail(f"cluster {cluster} time-critical read in entry {entry} with its reserved entries busy")
        if arvalid <= min(first.compack_cycle, second.compack_cycle):
            env.fail(f"cluster {cluster} time-critical read went to DRAM in cycle {arvalid}, before either "
                     f"reserved entry retired (CompAcks {first.compack_cycle}, {second.compack_cycle})")
        await env.quiesce()

        # Two time-critical reads at limit 2 run side by side
        await adm.set_limit(cluster, 2)
        first = adm.read(cluster, lines.tc(), True)
        second = adm.read(cluster, lines.tc(), True)
        await adm.settle([first, second])
        expect_equal(env, f"cluster {cluster} entries of two time-critical reads at limit 2",
                     [adm.ar(txn)[1] for txn in (first, second)], [low, high])
        if adm.ar(second)[0] >= first.compack_cycle:
            env.fail(f"cluster {cluster} second time-critical read waited at limit 2")
        await env.quiesce()

        # At limit 1 the second waits, and best-effort still gets the other entry
        await adm.set_limit(cluster, 1)
        first = adm.read(cluster, lines.tc(), True)
        second = adm.read(cluster, lines.be(), False)
        third = adm.read(cluster, lines.tc(), True)
        await adm.settle([first, second, third])
        expect_equal(env, f"cluster {cluster} entries of time-critical, best-effort, time-critical at limit 1",
                     [adm.ar(txn)[1] for txn in (first, second, third)], [low, high, low])
        if adm.ar(second)[0] >= first.compack_cycle:
            env.fail(f"cluster {cluster} best-effort read waited for the time-critical one at limit 1")
        if adm.ar(third)[0] <= first.compack_cycle:
            env.fail(f"cluster {cluster} second time-critical read went to DRAM in cycle {adm.ar(third)[0]}, "
                     f"before the first one's CompAck in cycle {first.compack_cycle}, at limit 1")
        await env.quiesce()

        # Time-critical never takes the pool, also at limit 1
        first = adm.read(cluster, lines.tc(), True)
        second = adm.read(cluster, lines.tc(), True)
        await adm.settle([first, second])
        expect_equal(env, f"cluster {cluster} entries of two time-critical reads at limit 1",
                     [adm.ar(txn)[1] for txn in (first, second)], [low, low])
        await env.quiesce()

    for cluster, txn, _ in adm.records:
        adm.check_data(cluster, txn)
    counts = adm.check_rules()
    adm.check_latency(reset_table())
    env.log.info(f"admission checks: {counts}")
    env.finish()


@cocotb.test()
async def test_adm_limit_register(dut):
    """TC_ENTRIES keeps a field written as 0 or 3."""
    env, adm, _ = await setup(dut, seed=402)
    rng = random.Random(402)
    for value in [0, 0xFF, 0x55, 0x00, 0xAA, 0x3C, 0xC3] + [rng.randrange(256) for _ in range(12)]:
        await adm.write_limits(value | (rng.randrange(1 << 24) << 8))
        expect_equal(env, f"TC_ENTRIES after writing {value:#04x}", await env.regs.read(TC_ENTRIES), adm.limits)
    expect_equal(env, "REGION_BUSY with nothing in flight", await env.regs.read(REGION_BUSY), 0)


async def cluster_reader(adm, lines, cluster, rng, until):
    """Bursts of up to four reads of mixed classes."""
    env = adm.env
    resets = env.reset_count
    while env.cycle < until and env.reset_count == resets:
        txns = []
        for _ in range(rng.randint(1, 4)):
            time_critical = rng.random() < 0.6
            line = lines.tc() if time_critical else lines.be()
            txns.append(adm.read(cluster, line, time_critical))
        await adm.settle(txns)
        if env.reset_count != resets:
            return
        if adm.checking:
            for txn in txns:
                adm.check_data(cluster, txn)
        await ClockCycles(env.clock, rng.randint(0, 60))


@cocotb.test()
async def test_adm_limit_under_traffic(dut):
    """TC_ENTRIES rewritten at random while the clusters mix classes and the
    AXI ports keep the pool and the reclaimed slots busy."""
    seed = 403
    cycles = 12_000
    env, adm, lines = await setup(dut, seed=seed, watchdog=cycles + 30_000)
    rng = random.Random(seed + SEED_STRIDE * env.seed_offset)
    until = env.cycle + cycles

    io_lines = [line_of(IO_BASE) + 0x1000 * port + index for port in range(NUM_IO_PORTS) for index in range(48)]
    ios = [IoTraffic(env, port, io_lines[48 * port:48 * (port + 1)], seed + port, workers=6)
           for port in range(NUM_IO_PORTS)]
    tasks = [cocotb.start_soon(io.run(until)) for io in ios]
    tasks += [cocotb.start_soon(cluster_reader(adm, lines, cluster, random.Random(rng.random()), until))
              for cluster in range(NUM_CLUSTERS)]

    while env.cycle < until - 400:
        await ClockCycles(env.clock, rng.randint(100, 700))
        value = 0
        for cluster in range(NUM_CLUSTERS):
            value |= rng.choice((1, 2, 2, 1, 0, 3)) << (2 * cluster)
        await adm.write_limits(value)
    for task in tasks:
        await task
    await env.quiesce(20_000)

    counts = adm.check_rules()
    adm.check_latency(reset_table())
    env.log.info(f"admission checks: {counts}, {sum(io.done for io in ios)} AXI accesses")
    if counts["tc_pairs"] == 0 or counts["tc_waited"] == 0:
        env.fail(f"traffic never reached a case it is meant to reach: {counts}")
    expect_equal(env, "TC_ENTRIES at the end", await env.regs.read(TC_ENTRIES), adm.limits)
    env.finish()


@cocotb.test()
async def test_adm_error_heads(dut):
    """A head answered with an error is best-effort, so at TC_ENTRIES 1 it
    goes beside a live time-critical read instead of waiting for it."""
    restricted = RegionSetting(3, RESTRICTED_BASE, RESTRICTED_LIMIT, 1 << RESTRICTED_HOST, shareable=True,
                               time_critical=True)
    env = await start(dut, regions=admission_regions() + [restricted], seed=404, watchdog=20_000)
    env.dram.slowest = True
    adm = Admission(env)
    lines = Lines()
    for cluster in range(NUM_CLUSTERS):
        if cluster == RESTRICTED_HOST:
            continue
        await adm.set_limit(cluster, 1)
        for address, err in ((RESTRICTED_BASE, Err.NON_DATA), (UNMAPPED_BASE, Err.DECODE)):
            first = adm.read(cluster, lines.tc(), True)
            refused = env.clusters[cluster].request(Req.READ_SHARED, line_of(address) + cluster)
            await adm.settle([first, refused])
            expect_equal(env, f"cluster {cluster} read at {address:#x}", refused.err, err)
            if refused.end_cycle >= first.compack_cycle:
                env.fail(f"cluster {cluster} read refused with {err.name} waited for the time-critical read "
                         f"(answer in cycle {refused.end_cycle}, CompAck in cycle {first.compack_cycle})")
            adm.check_data(cluster, first)
            await env.quiesce()
    env.finish()


@cocotb.test()
async def test_adm_monitor_wait(dut):
    """MAX_LATENCY starts from eligibility, so the wait of a time-critical
    head for its limit is not in it."""
    env, adm, lines = await setup(dut, seed=405)
    for cluster in range(NUM_CLUSTERS):
        await adm.set_limit(cluster, 1)
        await env.regs.write(MAX_LATENCY + MONITOR_STRIDE * cluster, 0)
        cleared = env.cycle
        txns = [adm.read(cluster, lines.tc(), True) for _ in range(3)]
        await adm.settle(txns)
        await env.quiesce()
        await env.cycles(4)
        monitor = await env.regs.read(MAX_LATENCY + MONITOR_STRIDE * cluster) & 0xFFFF

        # Eligibility lies after the CompAck of the read before (its entry
        # retires later) and at or before start_bound
        highest, lowest = 0, 0
        previous = None
        for txn in txns:
            if txn.issue_cycle <= cleared:
                env.fail("a read was sent before MAX_LATENCY was cleared")
            earliest = txn.issue_cycle + CLUSTER_ELIGIBLE
            if previous is not None:
                earliest = max(earliest, previous.compack_cycle)
            highest = max(highest, txn.end_cycle - PIN_DELAY - earliest)
            lowest = max(lowest, txn.end_cycle - PIN_DELAY - adm.start_bound(cluster, txn, True))
            previous = txn
        if not lowest <= monitor <= highest:
            env.fail(f"MAX_LATENCY[{cluster}] is {monitor}, the pins allow {lowest} to {highest}")
        env.log.info(f"MAX_LATENCY[{cluster}] {monitor}, pins allow {lowest} to {highest}")
        for txn in txns:
            adm.check_data(cluster, txn)
    env.finish()
