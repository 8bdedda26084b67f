"""A best-effort lookup that waits out a run of urgent back-invalidation lookups and then gets its turn."""

import dataclasses
import random

import cocotb

from lib.admission import TC_ENTRIES
from lib.bounds import TERMS, line_bound, reset_table
from lib.cluster_agent import SNOOP_CONTRACT, SnoopPlan
from lib.latency import AXI_ELIGIBLE, AXI_PIN_DELAY, LatencyChecker
from lib.registers import CLUSTERS, MAX_LATENCY, MONITOR_STRIDE, SNOOP_TIMEOUT, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    final_image, shared_line, start
from model.encodings import FIRST_IO_REQUESTER, FRAME_CYCLES, LINE_BYTES, SLOT_CYCLES, Req, address_of
from test_latency_worst_case import FILTER_SETS, at_cycle, frame_start, slot_phase

PORT = 3
REQUESTER = FIRST_IO_REQUESTER + PORT
TURN = TERMS.urgent_run
# One lookup cycle a grant
LOOKUP_GRANT = 1

# The snoop contract is raised so that back-invalidations started in
# eleven different slots can all be answered together
CONTRACT = 250
RAISED = dataclasses.replace(TERMS, snoop_round=CONTRACT + TERMS.snoop_round - SNOOP_CONTRACT)

SET_BASE = 300
GROUP_STRIDE = 16
RESERVED_SETS = 8
POOL_SETS = 3
SETS = RESERVED_SETS + POOL_SETS
FILLERS = 8
PORT_LINE_BASE = 100
# Each cluster holds two time-critical reads at once
TWO_FOR_EVERY_CLUSTER = 0xAA
TC_LIMITS = {cluster: 2 for cluster in range(4)}

# The best-effort read of AXI port 3 is eligible when slot 23 starts. The
# answers of the back-invalidations are moved across that cycle, because
# the pins do not show when an answered round asks for its lookup. A group
# of sets serves three trials, after which its readers' cache sets are full.
PORT_SLOT = 23
ANSWER_OFFSETS = tuple(range(-12, 0))
TRIALS_PER_GROUP = 3


def regions():
    """The clusters read time-critical lines in their reserved entries and
    best-effort lines in the pool. AXI port 3 reads best-effort lines of
    its own."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS, shareable=True, time_critical=True),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, CLUSTERS | 1 << REQUESTER, shareable=True,
                      time_critical=False),
    ]


def set_of(group, index):
    return SET_BASE + GROUP_STRIDE * group + index


def reader(index):
    """Cluster c reads sets c and c + 4 in its reserved entries and set
    c + 8 in the pool."""
    return index % 4 if index < RESERVED_SETS else index - RESERVED_SETS


def holders(index):
    """Two other clusters hold the eight fillers of a set dirty, four each,
    so that every victim has data to write and no cluster answers more than
    three back-invalidations of one trial."""
    first = reader(index)
    return (first + 1) % 4, (first + 2) % 4


def trial_lines(trial):
    group, step = divmod(trial, TRIALS_PER_GROUP)
    way = FILLERS + 1 + step
    return [(shared_line if index < RESERVED_SETS else best_effort_line)(set_of(group, index) + FILTER_SETS * way)
            for index in range(SETS)]


def request_plan(frame, trial):
    """Cluster c sends a time-critical read for its slots 2c and 2c+8 and
    then, with both reserved entries busy on held back-invalidations, a
    best-effort read that takes a pool entry in the reclaimed slot of AXI
    port c."""
    lines = trial_lines(trial)
    plan = []
    for cluster in range(4):
        plan.append((frame + SLOT_CYCLES * 2 * cluster - 5, cluster, lines[cluster]))
        plan.append((frame + SLOT_CYCLES * (8 + 2 * cluster) - 5, cluster, lines[4 + cluster]))
        if cluster < POOL_SETS:
            plan.append((frame + SLOT_CYCLES * (8 + 2 * cluster) + 2, cluster, lines[RESERVED_SETS + cluster]))
    return sorted(plan)


async def handshake_delay(env, checker):
    """Cycles from a read call on an idle port to its AR handshake."""
    await env.quiesce()
    accesses = checker.ports[PORT].accesses
    count = len(accesses)
    called = env.cycle
    await env.ports[PORT].read(address_of(best_effort_line(PORT_LINE_BASE - 1)), LINE_BYTES, snoop=False)
    return accesses[count].address_cycle - called


class HeldAnswers:
    """Answers every back-invalidation snoop in the cycle set for the trial,
    or at once outside a trial."""

    def __init__(self):
        self.target = None
        self.snoops = []

    def __call__(self, agent, snoop):
        if not snoop.snoop_id & 1 or self.target is None:
            return None
        self.snoops.append(snoop)
        delay = max(1, self.target - snoop.cycle)
        return SnoopPlan(delay=delay, late=delay >= SNOOP_CONTRACT - 3, exact=True)


@cocotb.test()
async def test_latency_best_effort_turn(dut):
    """Eleven filter sets are full. In one frame the clusters read a new
    line of each set, eight in their reserved entries and three in the
    pool. Every back-invalidation that follows is answered with dirty data
    from one cycle on, each cluster's answers back to back, so eleven urgent
    lookups ask for the pipeline within a few cycles. AXI port 3 has a
    best-effort read released next to them. Its latency grows by at
    least eight lookup grants over the same read alone, and stays within
    its bound."""
    env = await start(dut, regions=regions(), seed=471, watchdog=80_000)
    env.track_model = False
    await env.regs.write(SNOOP_TIMEOUT, CONTRACT)
    await env.regs.write(TC_ENTRIES, TWO_FOR_EVERY_CLUSTER)
    checker = LatencyChecker(env, terms=RAISED, tc_entries=TC_LIMITS)
    await checker.program_bounds(env.model.regions)
    held = HeldAnswers()
    for agent in env.clusters:
        agent.snoop_hooks = [held]

    phase = await slot_phase(env, shared_line(SET_BASE - 1))
    delay = await handshake_delay(env, checker)

    # Fill the sets with dirty lines
    clusters = env.clusters
    groups = (len(ANSWER_OFFSETS) + TRIALS_PER_GROUP - 1) // TRIALS_PER_GROUP
    for group in range(groups):
        for index in range(SETS):
            for way in range(1, FILLERS + 1):
                line = shared_line(set_of(group, index) + FILTER_SETS * way)
                owner = clusters[holders(index)[(way - 1) // 4]]
                await owner.read_unique(line, store=bytes([way, index, group]) * 21 + bytes([way]))
    await env.quiesce()
    await env.regs.write(MAX_LATENCY + MONITOR_STRIDE * REQUESTER, 0)
    checker.start()

    async def trial(number, offset, with_clusters):
        frame = await frame_start(env, phase)
        frame += FRAME_CYCLES * ((env.cycle - frame) // FRAME_CYCLES + 2)
        slot = frame + SLOT_CYCLES * PORT_SLOT
        line = best_effort_line(PORT_LINE_BASE + number)
        env.dram.exact_lines.add(line)
        held.snoops = []
        held.target = slot + offset if with_clusters else None
        txns = []
        plan = request_plan(frame, number) if with_clusters else []
        plan.append((slot - AXI_ELIGIBLE["read"] - delay, None, line))
        read = None
        for cycle, cluster, target in sorted(plan, key=lambda item: item[0]):
            await at_cycle(env, cycle)
            if cluster is None:
                count = len(checker.ports[PORT].accesses)
                read = cocotb.start_soon(env.ports[PORT].read(address_of(target), LINE_BYTES, snoop=False))
                continue
            txns.append(clusters[cluster].request(Req.READ_UNIQUE, target, store=bytes([number]) * LINE_BYTES))
        result = await read
        for txn in txns:
            await txn.finished.wait()
        await env.quiesce()
        held.target = None
        env.dram.exact_lines.discard(line)
        for txn in txns:
            if txn.err:
                env.fail(f"trial {number}: {txn.opcode.name} of {txn.line:#x} answered {txn.err.name}")
        if int(result.resp) != 0:
            env.fail(f"trial {number}: the read of AXI port {PORT} answered {int(result.resp)}")
        access = checker.ports[PORT].accesses[count]
        if access.address_cycle != slot - AXI_ELIGIBLE["read"]:
            env.fail(f"trial {number}: AR handshake in cycle {access.address_cycle}, not "
                     f"{slot - AXI_ELIGIBLE['read']}")
        if with_clusters:
            answers = sorted(snoop.response_cycle for snoop in held.snoops)
            if len(answers) != SETS:
                env.fail(f"trial {number}: {len(answers)} back-invalidation snoops, expected {SETS}")
            if answers[0] < slot + offset or answers[-1] > slot + offset + 4 * SETS:
                env.fail(f"trial {number}: back-invalidations answered in cycles {answers}")
        return access.end_cycle - AXI_PIN_DELAY["read"] - (access.address_cycle + AXI_ELIGIBLE["read"])

    alone = await trial(len(ANSWER_OFFSETS), 0, False)
    latencies = {}
    for number, offset in enumerate(ANSWER_OFFSETS):
        latencies[offset] = await trial(number, offset, True)
    for agent in clusters:
        agent.snoop_hooks = []

    # Report
    region = env.model.region_for(best_effort_line(PORT_LINE_BASE))[1]
    bound = line_bound(REQUESTER, region, reset_table(), env.model.regions, terms=RAISED, tc_entries=TC_LIMITS)
    longest = max(latencies.values())
    env.log.info(f"AXI port {PORT} best-effort read alone {alone} cycles, next to the held back-invalidations "
                 f"{latencies} by answer offset from slot {PORT_SLOT}, bound {bound}")
    if longest - alone < TURN * LOOKUP_GRANT:
        env.fail(f"the best-effort read waited at most {longest - alone} cycles more than alone, less than "
                 f"{TURN} lookup grants")
    monitored = await env.regs.read(MAX_LATENCY + MONITOR_STRIDE * REQUESTER)
    if monitored != max(longest, alone):
        env.fail(f"MAX_LATENCY[{REQUESTER}] is {monitored}, the pins of an otherwise idle port say "
                 f"{max(longest, alone)}")
    if monitored > bound:
        env.fail(f"AXI port {PORT} took {monitored} cycles, over its bound of {bound}")
    checker.check(minimum=1, requesters=(0, 1, 2, 3, REQUESTER))
    await final_image(env, sample=64, rng=random.Random(env.seed))
