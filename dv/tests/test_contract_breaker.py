"""Other requesters' bounds while one cluster breaks its snoop and CompAck contracts."""

import random

import cocotb

from lib.axi_bursts import attach
from lib.bounds import register_bound, reset_table
from lib.cluster_agent import COMPACK_CONTRACT, SnoopPlan
from lib.latency import LatencyChecker, saturate
from lib.registers import (
    BOUND, CLUSTERS, COMPACK_LOG, IO_PORTS, IRQ_COMPACK_TIMEOUT, IRQ_SNOOP_TIMEOUT, IRQ_STATUS, LOG_VALID,
    MAX_LATENCY, MONITOR_STRIDE, OVER_COUNT, SNOOP_LOG, RegionSetting,
)
from lib.steps import (
    BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, expect_equal, final_image,
    shared_line, start,
)
from lib.setstress import set_lines
from lib.traffic import ClusterTraffic
from model.encodings import FIRST_IO_REQUESTER, NUM_IO_PORTS, Err, Req, Snp, State, tagged_line
from test_snoop_contract_edge import edge_plan

BREAKER = 3
KEEPERS = (0, 1, 2)
PHASE_CYCLES = 6_000
OWN_LINES = 16
BREAKER_LINES = 12
# Lines of one filter set: the breaker holds the first few, and the others'
# traffic on the rest evicts them with back-invalidations
SET_HELD = 4
SET_LINES = 14
IO_LINES = 64

SNOOP_TIMEOUT = 24
COMPACK_TIMEOUT = COMPACK_CONTRACT
# The home checks a round in t + SNOOP_TIMEOUT + 5 and takes a plain answer
# on the pins by t + SNOOP_TIMEOUT + 3, so 28 cycles is already late
LATE_SNOOP = (SNOOP_TIMEOUT + 8, SNOOP_TIMEOUT + 60)
LATE_COMPACK = (COMPACK_TIMEOUT + 2, COMPACK_TIMEOUT + 60)
WITHHELD = (300, 1500)
WITHHELD_SHARE = 0.2

INVALIDATING = (Snp.UNIQUE, Snp.CLEAN_INVALID)


def regions():
    """The clusters share a time-critical region that fills no SLC way, so
    their reads go to DRAM and their write-backs to the write queue. The AXI
    ports are best-effort on a shareable region of their own."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS, shareable=True, time_critical=True, way_mask=0),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=True, time_critical=False),
    ]


def keeper_plan(agent, snoop):
    """Answers on the contract's edge, except where the answer crosses a
    write-back. Such an answer is in time on the edge only while the
    cluster sends no snoop data of its own, so it goes early instead."""
    if snoop.line in agent.writes_pending:
        return SnoopPlan(delay=agent.rng.randint(1, 10))
    return edge_plan(agent, snoop)


class Breaker:
    """Snoop and CompAck plans of the cluster that breaks its contracts, and
    the lines whose dirty data its late answers throw away."""

    def __init__(self, env, seed):
        self.env = env
        self.agent = env.clusters[BREAKER]
        self.rng = random.Random(seed)
        self.late_snoops = []
        self.back_invalidations = []
        self.late_compacks = []
        self.withheld = []

    def late_snoop(self, agent, snoop):
        """Every snoop is answered late, from the state the cluster holds
        when it answers. The home drops the answer, so dirty data that an
        invalidating snoop takes out of the cluster is lost, and the line's
        value is unknown from then on."""
        self.late_snoops.append(snoop)
        if snoop.opcode in INVALIDATING and agent.cache.state(snoop.line) in (State.UD, State.SD):
            self.env.unchecked.add(snoop.line)
        if snoop.snoop_id & 1:
            # A back-invalidation that times out loses its line. The filter
            # entry is gone while the breaker still holds the line, so others
            # can take it before the late answer.
            self.back_invalidations.append(snoop)
            self.env.unchecked.add(snoop.line)
            self.env.lost.add(snoop.line)
        return SnoopPlan(delay=self.rng.randint(*LATE_SNOOP), late=True, hold_state=True)

    def late_compack(self, agent, txn):
        self.late_compacks.append(txn)
        if self.rng.random() < WITHHELD_SHARE:
            self.withheld.append(txn)
            return self.rng.randint(*WITHHELD)
        return self.rng.randint(*LATE_COMPACK)


async def check_monitors(env, checker, bounds, requesters, phase):
    """MAX_LATENCY of every other requester within its bound, inside the
    window the pins allow, and no OVER_COUNT. Then clear the monitors for
    the next phase."""
    rows = checker.rows()
    results = {}
    for requester in requesters:
        mine = [row for row in rows if row.requester == requester]
        timed = [row for row in mine if row.latency is not None]
        over = [row for row in timed if row.latency > bounds[requester]]
        if over:
            row = max(over, key=lambda item: item.latency)
            env.fail(f"{phase}: requester {requester} {row.what} took {row.latency} cycles at the pins, "
                     f"over its bound of {bounds[requester]}")
        value = await env.regs.read(MAX_LATENCY + MONITOR_STRIDE * requester)
        count = await env.regs.read(OVER_COUNT + MONITOR_STRIDE * requester)
        results[requester] = value
        env.log.info(f"{phase}: requester {requester} MAX_LATENCY {value}, bound {bounds[requester]}, "
                     f"OVER_COUNT {count}, {len(mine)} transactions seen, {len(timed)} timed at the pins")
        if value > bounds[requester]:
            env.fail(f"{phase}: MAX_LATENCY[{requester}] is {value}, over its bound of {bounds[requester]}")
        if count:
            env.fail(f"{phase}: OVER_COUNT[{requester}] is {count}")
        if mine:
            low = max((row.latency for row in timed), default=0) - 2 if requester < FIRST_IO_REQUESTER else 0
            high = max(row.upper for row in mine)
            if not low <= value <= high:
                env.fail(f"{phase}: MAX_LATENCY[{requester}] is {value}, the pins allow {low} to {high}")
    for requester in range(FIRST_IO_REQUESTER + NUM_IO_PORTS):
        await env.regs.write(MAX_LATENCY + MONITOR_STRIDE * requester, 0)
        await env.regs.write(OVER_COUNT + MONITOR_STRIDE * requester, 0)
    checker.start()
    return results


@cocotb.test()
async def test_contract_breaker(dut):
    """Cluster 3 answers every snoop late in the first phase and sends its
    CompAcks late or not at all in the second, while clusters 0 to 2 and the
    four AXI ports run random traffic. Every other requester must stay
    within its bound, timed-out requests must get ErrNonData, the late
    cluster must stay owner, and the memory image must stay coherent."""
    env = await start(dut, regions=regions(), seed=211, watchdog=2 * PHASE_CYCLES + 60_000)
    env.track_model = False
    checker = LatencyChecker(env)
    others = KEEPERS + tuple(FIRST_IO_REQUESTER + port for port in range(NUM_IO_PORTS))
    bounds = {requester: register_bound(requester, env.model.regions, reset_table()) for requester in others}
    for requester in others:
        await env.regs.write(BOUND + MONITOR_STRIDE * requester, bounds[requester])
    env.log.info(f"bounds {bounds}")

    breaker = Breaker(env, env.seed * 7 + 1)
    agent = env.clusters[BREAKER]
    own = [shared_line(4000 + index) for index in range(OWN_LINES)]
    held = [shared_line(4100 + index) for index in range(BREAKER_LINES)]
    mixed = [shared_line(4200 + index) for index in KEEPERS]
    same_set = set_lines(SET_LINES, base=300)
    env.watch_lines(own + held + mixed)

    # The breaker holds some lines alone, shares others with a dirty keeper,
    # and holds the first lines of one filter set
    for index, line in enumerate(held + same_set[:SET_HELD]):
        if index % 3 == 2:
            txn = await agent.read_shared(line)
        else:
            txn = await agent.read_unique(line, store=tagged_line(0x33, index + 1, line))
        if txn.err != Err.OKAY:
            env.fail(f"breaker could not take {line:#x}: {txn.err.name}")
    for keeper, line in zip(KEEPERS, mixed):
        await env.clusters[keeper].read_unique(line, store=tagged_line(0x30 + keeper, 1, line))
        await agent.read_shared(line)
        expect_equal(env, f"{line:#x} shared by a dirty keeper and the breaker",
                     (env.clusters[keeper].state(line), agent.state(line)), (State.SD, State.SC))
    breaker_lines = set(held + mixed + same_set[:SET_HELD])

    # A back-invalidation toward a quarantined pair times out without the
    # breaker seeing it, so its lines in the crowded set count as lost from
    # the start
    env.unchecked.update(same_set[:SET_HELD])
    env.lost.update(same_set[:SET_HELD])
    lines = own + held + mixed + same_set

    errors = []
    env.response_listeners.append(lambda cluster, txn: errors.append((env.cycle, cluster, txn))
                                  if txn.err != Err.OKAY else None)
    for index in KEEPERS:
        env.clusters[index].snoop_hooks = [keeper_plan]
        env.clusters[index].compack_delay = (1, COMPACK_CONTRACT)
    env.dram.slowest = True
    checker.start()
    io_lines = [[best_effort_line(512 * port + index) for index in range(IO_LINES)] for port in range(4)]

    # Phase 1: every snoop of the breaker is answered late
    agent.snoop_hooks = [breaker.late_snoop]
    line = held[0]
    first = await env.clusters[0].run_request(Req.READ_SHARED, line)
    expect_equal(env, "ReadShared that snooped the late owner", (first.err, first.state, first.with_data),
                 (Err.NON_DATA, State.I, False))
    await env.wait_until(lambda: all(snoop.response_cycle is not None for snoop in breaker.late_snoops), 200,
                         "late answer of the first snoop")
    mark = env.cycle
    second = await env.clusters[1].run_request(Req.READ_SHARED, line)
    snooped = {cluster: Snp(snoop.opcode) for cluster, snoop in env.snoops_between(mark, line=line)}
    expect_equal(env, "late owner snooped again", snooped, {BREAKER: Snp.SHARED})
    expect_equal(env, "second ReadShared", second.err, Err.NON_DATA)
    snoop_log = await env.regs.read(SNOOP_LOG)
    expect_equal(env, "SNOOP_LOG valid, late cluster 3", (snoop_log & LOG_VALID, (snoop_log >> 4) & 0xF),
                 (LOG_VALID, 1 << BREAKER))

    end = env.cycle + PHASE_CYCLES
    keepers = [ClusterTraffic(env, cluster, lines, 2110 + cluster, workers=2,
                              gap=(0, 4)) for cluster in KEEPERS]
    drivers = attach(env)
    io, io_tasks = saturate(env, drivers, io_lines, 2114, end)
    tasks = [cocotb.start_soon(traffic.run(end)) for traffic in keepers]
    for task in tasks + io_tasks:
        await task
    await env.wait_until(lambda: all(snoop.response_cycle is not None for snoop in breaker.late_snoops), 500,
                         "late answers of the first phase")
    await env.quiesce(limit=20_000)
    agent.snoop_hooks = []

    late_errors = [(cycle, cluster, txn) for cycle, cluster, txn in errors if txn.line not in breaker_lines]
    if late_errors:
        cycle, cluster, txn = late_errors[0]
        env.fail(f"cluster {cluster} {txn.opcode.name} of {txn.line:#x}, a line the late cluster never held, "
                 f"answered {txn.err.name} in cycle {cycle}")
    if any(txn.err != Err.NON_DATA for _, _, txn in errors):
        env.fail(f"a timed-out request got {[txn.err.name for _, _, txn in errors if txn.err != Err.NON_DATA][0]}")
    env.log.info(f"phase 1: {len(breaker.late_snoops)} late snoops, {len(breaker.back_invalidations)} of them "
                 f"back-invalidations, {len(errors)} error responses, "
                 f"{len(env.unchecked)} lines lost with dropped answers, "
                 f"requests {[traffic.requests for traffic in keepers]}, AXI bursts {[t.done for t in io]}")
    if len(breaker.late_snoops) < 20 or any(traffic.requests < 50 for traffic in keepers):
        env.fail("too little traffic in the first phase")
    status = await env.regs.read(IRQ_STATUS)
    expect_equal(env, "snoop timeout raised", status & IRQ_SNOOP_TIMEOUT, IRQ_SNOOP_TIMEOUT)
    await env.regs.write(IRQ_STATUS, IRQ_SNOOP_TIMEOUT)
    first_phase = await check_monitors(env, checker, bounds, others, "phase 1")

    # The filter no longer knows the breaker's copies of lost lines, so a
    # CleanUnique of one would be answered with data. The breaker gives them
    # up before it sends requests again.
    for line in sorted(env.lost):
        if agent.state(line) in (State.UD, State.SD):
            await agent.write_back(line)
        elif agent.state(line) != State.I:
            agent.silent_evict(line)

    # Phase 2: snoops in time, CompAcks late or withheld until the end
    errors.clear()
    end = env.cycle + PHASE_CYCLES
    agent.compack_hook = breaker.late_compack
    traffic = [ClusterTraffic(env, cluster, lines, 2120 + cluster, workers=4 if cluster == BREAKER else 2,
                              gap=(0, 4)) for cluster in KEEPERS + (BREAKER,)]
    io, io_tasks = saturate(env, drivers, io_lines, 2124, end)
    tasks = [cocotb.start_soon(item.run(end)) for item in traffic]
    for task in tasks + io_tasks:
        await task
    await env.quiesce(limit=20_000)
    agent.compack_hook = None
    agent.snoop_hooks = []

    env.log.info(f"phase 2: {len(breaker.late_compacks)} late CompAcks, {len(breaker.withheld)} withheld, "
                 f"requests {[item.requests for item in traffic]}, AXI bursts {[t.done for t in io]}")
    if errors:
        cycle, cluster, txn = errors[0]
        rounds = [(index, snoop.snoop_id, Snp(snoop.opcode).name, snoop.state_before.name, snoop.cycle,
                   snoop.response_cycle, snoop.last_beat_cycle)
                  for index, snoop in env.snoops_between(txn.issue_cycle, cycle, txn.line)]
        env.fail(f"phase 2: cluster {cluster} {txn.opcode.name} of {txn.line:#x} answered {txn.err.name} in cycle "
                 f"{cycle}, although every snoop was answered in time. Snoops of the line (cluster, id, opcode, "
                 f"state, cycle, response, last beat): {rounds}")
    if len(breaker.late_compacks) < 20 or not breaker.withheld:
        env.fail("too few late CompAcks in the second phase")
    status = await env.regs.read(IRQ_STATUS)
    expect_equal(env, "CompAck timeout raised", status & IRQ_COMPACK_TIMEOUT, IRQ_COMPACK_TIMEOUT)
    compack_log = await env.regs.read(COMPACK_LOG)
    expect_equal(env, "COMPACK_LOG valid, cluster 3", (compack_log & LOG_VALID, (compack_log >> 4) & 0xF),
                 (LOG_VALID, BREAKER))
    second_phase = await check_monitors(env, checker, bounds, others, "phase 2")
    env.log.info(f"MAX_LATENCY phase 1 {first_phase}, phase 2 {second_phase}")

    env.dram.slowest = False
    for index in KEEPERS:
        env.clusters[index].snoop_hooks = []
    await final_image(env, sample=128, rng=random.Random(env.seed))
