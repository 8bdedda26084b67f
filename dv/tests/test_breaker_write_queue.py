"""A late snoop answer in a transaction that fills its SLC way and its filter set, beside random traffic."""

import random

import cocotb

from lib.axi_bursts import BurstPort
from lib.bounds import register_bound, reset_table
from lib.cluster_agent import SnoopPlan
from lib.latency import LatencyChecker, saturate
from lib.registers import ALL_REQUESTERS, CLUSTERS, IO_PORTS, IRQ_SNOOP_TIMEOUT, IRQ_STATUS, MAX_LATENCY, \
    MONITOR_STRIDE, OVER_COUNT, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    expect_equal, final_image, shared_line, start
from lib.traffic import ClusterTraffic
from model.encodings import FIRST_IO_REQUESTER, FILTER_WAYS, NUM_IO_PORTS, Err, Req, State, address_of, line_of, \
    tagged_line

BREAKER = 3
OWNER = 1
NEWCOMER = 2
PORT = 0
KEEPERS = (0, 1, 2)
SET_BASE = 0x0060_0000
SET_LIMIT = 0x006F_FFFF
FILTER_SETS = 512
SLC_SETS = 256
FIRST_SET = 20
DIRECTED_ROUNDS = 3
RANDOM_ROUNDS = 12
RANDOM_CYCLES = 8_000
KEEPER_LINES = 24
# Keeper lines of region 2, in filter and cache sets that no round uses
KEEPER_OFFSET = 4096 + 100
IO_LINES = 64
# Every answer of the breaker comes after the round has timed out: the home
# takes a plain answer on the pins by t + 27
LATE_SNOOP = (32, 84)
# Lines a transaction may put into the write queue under the slot budget
BUDGET_LINES = 2
# Cycles for the write queue to drain after a round beside traffic
DRAIN_CYCLES = 400
# Where the V lines of each set sit among the keepers' cache ways
V_HOLDERS = (0, 0, 0, 1, 1, 2, 2)


def regions():
    """L and D fill only SLC way 0, so a fill of L evicts the dirty D. The
    filter set's other lines and the keepers' own lines fill no SLC way, so
    their dirty data goes to the write queue. The clusters reach only
    time-critical regions, which keeps their bounds tight."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                      way_mask=0x01),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=True, time_critical=False),
        RegionSetting(2, SET_BASE, SET_LIMIT, CLUSTERS, shareable=True, time_critical=True, way_mask=0),
    ]


def late_plan(rng, late):
    def plan(agent, snoop):
        late.append(snoop)
        return SnoopPlan(delay=rng.randint(*LATE_SNOOP), late=True, hold_state=True)
    return plan


class Round:
    """Lines of one filter set f: L (dirty in the owner, shared by the
    breaker), seven V lines dirty in the keepers and the newcomer's line N,
    and D, dirty in SLC way 0 of L's SLC set."""

    def __init__(self, number):
        index = FIRST_SET + number
        self.line = shared_line(index)
        self.dirty_slc = shared_line(index + SLC_SETS)
        base = line_of(SET_BASE) + index
        self.others = [base + FILTER_SETS * way for way in range(FILTER_WAYS - 1)]
        self.newcomer = base + FILTER_SETS * (FILTER_WAYS - 1)
        self.number = number

    def lines(self):
        return [self.line, self.dirty_slc, self.newcomer] + self.others


async def prepare(env, state, quiet=True):
    clusters = env.clusters
    value = tagged_line(0x90, state.number, state.line)
    txn = await clusters[OWNER].read_unique(state.line, store=value)
    shared = await clusters[BREAKER].read_shared(state.line)
    for other, holder in zip(state.others, V_HOLDERS):
        await clusters[holder].read_unique(other, store=tagged_line(0x91 + holder, state.number, other))
    result = await env.ports[PORT].write(address_of(state.dirty_slc), tagged_line(0x94, state.number,
                                                                                   state.dirty_slc), snoop=False)
    expect_equal(env, f"round {state.number} set-up",
                 (txn.err, shared.err, clusters[OWNER].state(state.line), clusters[BREAKER].state(state.line),
                  int(result.resp)), (Err.OKAY, Err.OKAY, State.SD, State.SC, 0))
    if quiet:
        await env.quiesce()


async def fill_round(env, state, quiet=True):
    """AXI port 0 writes L as a snoopable full line. Its SnpCleanInvalid
    reaches the owner, which answers in time with dirty data, and the
    breaker, which answers late. The newcomer's ReadUnique of N takes the
    filter way that L's lookup freed, so the rewrite that keeps the breaker
    present must evict another line of the set. The owner's line goes into
    the SLC way that the write's lookup took. Returns the lines written
    to DRAM from the write on, the back-invalidation snoops of the set, the
    write's response and its cycles."""
    clusters = env.clusters
    seen = {}

    def owner_hook(agent, snoop):
        if snoop.line == state.line and "snoop" not in seen and "no_newcomer" not in cocotb.plusargs:
            seen["snoop"] = snoop.cycle
            seen["newcomer"] = clusters[NEWCOMER].request(Req.READ_UNIQUE, state.newcomer,
                                                          store=tagged_line(0x95, state.number, state.newcomer))
        return None
    clusters[OWNER].snoop_hooks.insert(0, owner_hook)
    mark = env.cycle
    result = await env.ports[PORT].write(address_of(state.line), tagged_line(0x96, state.number, state.line))
    finished = env.cycle
    clusters[OWNER].snoop_hooks.remove(owner_hook)
    if "newcomer" not in seen and "no_newcomer" not in cocotb.plusargs:
        env.fail(f"round {state.number}: the write did not snoop the owner")
    if "newcomer" in seen:
        await seen["newcomer"].finished.wait()
    if quiet:
        await env.quiesce(limit=5000)
    await env.cycles(DRAIN_CYCLES)
    written = [line for cycle, line, _ in env.dram.write_log if cycle >= mark and line in state.lines()]
    backs = [(cluster, snoop.line, snoop.cycle) for cluster, snoop in env.snoops_between(mark)
             if snoop.snoop_id & 1 and snoop.line in state.lines()]
    return written, backs, int(result.resp), finished - mark


async def probe_presence(env, state):
    """The rewrite keeps the late breaker present for L, so a ReadUnique of
    L must snoop it. The breaker answers late again, so the probe gets
    ErrNonData. Returns whether the breaker saw the snoop and the error."""
    mark = env.cycle
    txn = await env.clusters[0].run_request(Req.READ_UNIQUE, state.line)
    snooped = [cluster for cluster, snoop in env.snoops_between(mark, line=state.line) if not snoop.snoop_id & 1]
    await env.quiesce(limit=5000)
    await env.cycles(LATE_SNOOP[1] + 20)
    return BREAKER in snooped, txn.err


async def monitor_figures(env, requesters, bounds):
    figures = {}
    for requester in requesters:
        value = await env.regs.read(MAX_LATENCY + MONITOR_STRIDE * requester)
        over = await env.regs.read(OVER_COUNT + MONITOR_STRIDE * requester)
        figures[requester] = (value, bounds[requester], over)
    return figures


@cocotb.test()
async def test_breaker_write_queue(dut):
    """Cluster 3 answers every snoop late. In directed rounds, one snoopable
    AXI write of a line that cluster 3 shares with a dirty owner evicts a
    dirty SLC line, gets the owner's dirty line in time and rewrites a full
    filter set. It must put at most two lines into the write queue (the
    slot budget). The same rounds then run beside random traffic of the
    other clusters and saturated AXI ports, and every other requester's
    latency from the monitors must stay within its bound register with no
    count over it (Latency bound, Broken contracts). With +no_newcomer the
    newcomer's read is left out, so the rewrite finds L's way still free."""
    env = await start(dut, regions=regions(), seed=661, watchdog=RANDOM_CYCLES + 120_000)
    env.track_model = False
    rng = random.Random(env.seed)
    others = KEEPERS + tuple(FIRST_IO_REQUESTER + port for port in range(NUM_IO_PORTS))
    bounds = {requester: register_bound(requester, env.model.regions, reset_table()) for requester in others}
    checker = LatencyChecker(env)
    await checker.program_bounds(env.model.regions)
    late = []
    env.clusters[BREAKER].snoop_hooks = [late_plan(rng, late)]

    # Directed rounds with nothing else running
    counts, probes = [], []
    for number in range(DIRECTED_ROUNDS):
        state = Round(number)
        env.watch_lines(state.lines())
        await prepare(env, state)
        written, backs, resp, cycles = await fill_round(env, state)
        counts.append(len(set(written)))
        present, probe_err = await probe_presence(env, state)
        probes.append((present, probe_err.name))
        env.log.info(f"round {number}: the write of L answered {resp} after {cycles} cycles, lines written to "
                     f"DRAM after it {[hex(line) for line in written]}, back-invalidations (cluster, line, "
                     f"cycle) {[(cluster, hex(line), cycle) for cluster, line, cycle in backs]}, probe "
                     f"ReadUnique of L snooped the breaker {present} and got {probe_err.name}")
        expect_equal(env, f"round {number}: write that saw the late answer", resp, 2)
        if state.dirty_slc not in written:
            env.fail(f"round {number}: the SLC victim did not reach DRAM: {[hex(line) for line in written]}")
        if len(set(written)) > BUDGET_LINES:
            env.fail(f"round {number}: the write put {len(set(written))} lines into the write queue, over the slot "
                     f"budget of {BUDGET_LINES}: {[hex(line) for line in written]}")
    status = await env.regs.read(IRQ_STATUS)
    expect_equal(env, "snoop timeout raised", status & IRQ_SNOOP_TIMEOUT, IRQ_SNOOP_TIMEOUT)

    # The same rounds beside random traffic, with the monitors cleared
    for requester in others:
        await env.regs.write(MAX_LATENCY + MONITOR_STRIDE * requester, 0)
        await env.regs.write(OVER_COUNT + MONITOR_STRIDE * requester, 0)
    checker.start()
    end = env.cycle + RANDOM_CYCLES
    keeper_lines = [line_of(SET_BASE) + KEEPER_OFFSET + index for index in range(KEEPER_LINES)]
    env.watch_lines(keeper_lines)
    keepers = [ClusterTraffic(env, cluster, keeper_lines, env.seed * 10 + cluster, workers=1, gap=(0, 8))
               for cluster in KEEPERS]
    io_lines = [[best_effort_line(1024 * (port + 1) + index) for index in range(IO_LINES)] for port in range(4)]
    drivers = [BurstPort(env, port) for port in env.ports[1:]]
    io, io_tasks = saturate(env, drivers, io_lines[1:], env.seed + 40, end)
    tasks = [cocotb.start_soon(traffic.run(end)) for traffic in keepers] + io_tasks
    random_counts = []
    for number in range(DIRECTED_ROUNDS, DIRECTED_ROUNDS + RANDOM_ROUNDS):
        if env.cycle >= end:
            break
        state = Round(number)
        env.watch_lines(state.lines())
        await prepare(env, state, quiet=False)
        written, _, _, _ = await fill_round(env, state, quiet=False)
        random_counts.append(len(set(written)))
    for task in tasks:
        await task
    await env.quiesce(limit=20_000)
    env.clusters[BREAKER].snoop_hooks = []

    rows = checker.rows()
    pins = {requester: max((row.latency for row in rows if row.requester == requester and row.latency is not None),
                           default=None) for requester in others}
    figures = await monitor_figures(env, others, bounds)
    over = {requester: figure for requester, figure in figures.items() if figure[0] > figure[1] or figure[2]}
    summary = (f"lines of the set written to DRAM after one write that saw the late answer: {counts} alone, "
               f"{random_counts} beside traffic (the slot budget is {BUDGET_LINES}); breaker snooped by the probe "
               f"and its error, per directed round, {probes}; {len(late)} late answers; "
               f"requester: (MAX_LATENCY, reset-contract bound, OVER_COUNT) {figures}; largest pin latency "
               f"{pins}; over the bound {over or 'none'}")
    env.log.info(summary)
    if not all(present for present, _ in probes):
        env.deviation(f"the filter did not keep the late breaker present for L in every round: {probes}")
    if any(not traffic.requests for traffic in keepers) or any(not traffic.done for traffic in io):
        env.fail("the other requesters ran no traffic")
    if any(count > BUDGET_LINES for count in random_counts):
        env.fail(f"a write that saw the late answer put more than {BUDGET_LINES} lines into the write queue beside "
                 f"traffic: {random_counts}")
    if not random_counts:
        env.fail("no round ran beside traffic")
    if over:
        env.fail(f"requesters over their bound while cluster {BREAKER} answers late: {over}")
    checker.check(requesters=others)
    await final_image(env, sample=256, rng=random.Random(env.seed))
