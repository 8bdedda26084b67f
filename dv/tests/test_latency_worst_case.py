"""Directed worst case of a cluster's latency under the reset table."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from lib.admission import TC_ENTRIES
from lib.bounds import line_terms, slot_wait, term_figures
from lib.chain_cases import at_cycle, check_max_latency, log_worst_case
from lib.cluster_agent import COMPACK_CONTRACT, SNOOP_CONTRACT, SnoopPlan
from lib.latency import CLUSTER_ELIGIBLE, LatencyChecker, line_bound, reset_table
from lib.maint import CMD_START, MAINT_CMD, Maintenance, by_address
from lib.registers import CLUSTERS, IO_PORTS, MAX_LATENCY, STATUS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, NONSHARED_BASE, NONSHARED_LIMIT, SHARED_BASE, \
    SHARED_LIMIT, best_effort_line, final_image, shared_line, start
from lib.traffic import IoTraffic
from model.encodings import FRAME_CYCLES, MAINT_REQUESTER, SLOT_CYCLES, Req, State, line_of
from model.maint_model import MaintOp

FILTER_SETS = 512
MEASURED = 0
PREDECESSORS = (1, 2, 3)
REQUIRED_BOUND = 384
# The measured read becomes eligible behind a time-critical read of its own
# cluster, so the case needs two time-critical entries for cluster 0
TWO_FOR_EVERY_CLUSTER = 0xAA
TC_LIMITS = {cluster: 2 for cluster in range(4)}

# Pin cycles of the requests relative to the start of the frame. The
# measured cluster's own slot is slot 0. Its first request (the line that
# evicts the chain's line from the filter) is admitted there, and the
# measured request waits behind it in the port, so it becomes eligible
# two cycles after slot 0 started, once its region is looked up. Each predecessor becomes eligible a few
# cycles before its own slot (2, 4 and 6). In the frame before, each other
# cluster takes its own slot (26, 28 and 30) with a read of a line of its
# own, and the engine's clean of L is started after slot 24 so that it
# can only get slot 31.
EVICTING_REQUEST = -5
MEASURED_REQUEST = -4
PREDECESSOR_REQUEST = {1: 10, 2: 26, 3: 42}
BUSY_REQUEST = {1: -52, 2: -36, 3: -20}
ENGINE_START = -56
ENGINE_SLOT_START = -SLOT_CYCLES
ELIGIBLE = 2

PROBES = SLOT_CYCLES
# The AXI ports start writing once the engine's write of L is queued
IO_START = 40
IO_LINES = 64
SATURATING_WORKERS = 16
CHAIN_INDEX = 64
BUSY_INDEX = 900


def regions():
    """The chain's region fills no SLC way, so every read of its lines goes
    to DRAM and every dirty line to the write queue. The AXI ports write
    whole lines of their own region, which fills no way either, so the
    write queue stays busy while DRAM reads serve only the clusters. Until
    the engine's write of L is queued they write a region that stays in the
    SLC instead, which keeps their slots busy and the write queue empty."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | 1 << MAINT_REQUESTER, shareable=True,
                      time_critical=True, way_mask=0),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=False, time_critical=False,
                      way_mask=0),
        RegionSetting(2, NONSHARED_BASE, NONSHARED_LIMIT, IO_PORTS, shareable=False, time_critical=False),
    ]


def on_the_edge(agent, snoop):
    """Dataless answers at t + 24, data answers with their last beat there."""
    with_data = agent.cache.state(snoop.line) in (State.UD, State.SD, State.UC)
    return SnoopPlan(delay=SNOOP_CONTRACT - 3 if with_data else SNOOP_CONTRACT, exact=True)


async def slot_phase(env, line):
    """Cycle numbers of slot starts modulo 8. With an idle home a request is
    admitted at the first slot start at or after its eligibility, so the
    time to its response is longest for a request that becomes eligible one
    cycle after a slot start."""
    agent = env.clusters[MEASURED]
    delays = {}
    for offset in range(PROBES):
        cycle = env.cycle + 4
        cycle += (offset - cycle) % SLOT_CYCLES
        await at_cycle(env, cycle)
        txn = agent.request(Req.CLEAN_SHARED, line)
        await txn.finished.wait()
        if txn.issue_cycle != cycle:
            env.fail(f"probe went out in cycle {txn.issue_cycle}, not {cycle}")
        delays[offset] = txn.end_cycle - txn.issue_cycle
        await env.cycles(20)
    longest = max(delays, key=lambda offset: delays[offset])
    phase = (longest + CLUSTER_ELIGIBLE - 1) % SLOT_CYCLES
    expected = {offset: delays[longest] - (offset - longest) % SLOT_CYCLES for offset in delays}
    if expected != delays:
        env.fail(f"probe delays {delays} do not follow 8-cycle slots")
    return phase


async def frame_start(env, phase):
    """A cycle in which a frame starts, from STATUS.current_slot read away
    from a slot boundary."""
    for _ in range(8):
        before = env.cycle
        status = await env.regs.read(STATUS)
        after = env.cycle
        boundary = before - (before - phase) % SLOT_CYCLES
        if after < boundary + SLOT_CYCLES:
            return boundary - SLOT_CYCLES * ((status >> 8) & 31)
        await env.cycles(3)
    env.fail("STATUS could not be read away from a slot boundary")


@cocotb.test()
async def test_latency_worst_case(dut):
    """Cluster 0 reads line L just after its slot started. Ahead of it on L
    are an engine clean of L that takes dirty data to the write queue, a
    back-invalidation of L and a ReadUnique of each other cluster, with every
    snoop answered in the contract's last cycle and CompAck in the last
    cycle of its contract. The other clusters' second entries are busy on
    lines of their own. Once the engine's write of L is queued and answered,
    the AXI ports keep the write queue busy with best-effort writes. The
    back-invalidation takes the engine's dirty line and passes it on, and
    every later entry takes the line from the entry ahead, so the chain does
    not read L at all and the case has no DRAM read term."""
    env = await start(dut, regions=regions(), seed=58, watchdog=60_000)
    env.track_model = False
    await env.regs.write(TC_ENTRIES, TWO_FOR_EVERY_CLUSTER)
    checker = LatencyChecker(env, tc_entries=TC_LIMITS)
    chain_line = shared_line(CHAIN_INDEX)
    fillers = [shared_line(CHAIN_INDEX + FILTER_SETS * index) for index in range(1, 8)]
    evicting = shared_line(CHAIN_INDEX + FILTER_SETS * 8)
    busy = {cluster: shared_line(BUSY_INDEX + cluster) for cluster in PREDECESSORS}
    env.watch_lines([chain_line, evicting] + fillers + list(busy.values()))

    phase = await slot_phase(env, shared_line(CHAIN_INDEX + 1))

    # L dirty in cluster 3 and shared by cluster 2, first in its filter set,
    # so that L is the next victim and stays in the filter after the clean
    clusters = env.clusters
    await clusters[3].read_unique(chain_line, store=bytes(range(64)))
    await clusters[2].read_shared(chain_line)
    for line in fillers:
        await clusters[1].read_shared(line)
        clusters[1].silent_evict(line)

    # Each busy line dirty in the cluster after its reader, so its read snoops
    for cluster, line in busy.items():
        owner = PREDECESSORS[cluster % len(PREDECESSORS)]
        await clusters[owner].read_unique(line, store=bytes([cluster]) * 64)
    await env.quiesce()

    maint = Maintenance(env)
    await maint.enable_done_irq()
    frame = await frame_start(env, phase)
    first = frame + FRAME_CYCLES * ((env.cycle - frame) // FRAME_CYCLES + 3)
    lines = {port: [best_effort_line(256 * port + index) for index in range(IO_LINES)] for port in range(4)}
    cached = {port: [line_of(NONSHARED_BASE) + 256 * port + index for index in range(IO_LINES)] for port in range(4)}
    io = [IoTraffic(env, port, lines[port], 580 + port, workers=SATURATING_WORKERS, write_share=1.0)
          for port in range(4)]
    early = [IoTraffic(env, port, cached[port], 590 + port, workers=SATURATING_WORKERS, write_share=1.0)
             for port in range(4)]
    io_tasks = [cocotb.start_soon(traffic.run(first + IO_START)) for traffic in early]
    io_tasks += [cocotb.start_soon(run_from(env, traffic, first + IO_START, first + 2 * FRAME_CYCLES))
                 for traffic in io]

    # DRAM answers the engine's write of L at once, so that a read of L on
    # the chain, which the line passing should leave out, would go to DRAM
    respond = env.dram.apply_write

    def write_answered_early(write, cycle):
        respond(write, cycle)
        if write.line == chain_line:
            write.due = cycle + 1
    env.dram.apply_write = write_answered_early

    # Every snoop on the contract's edge, CompAck on its edge and DRAM reads of L at the limit
    watched = {chain_line} | set(busy.values())
    for agent in clusters:
        agent.snoop_hooks = [on_the_edge]
        agent.compack_hook = lambda agent, txn: COMPACK_CONTRACT if txn.line in watched else None
    env.dram.exact_lines.update(watched)
    reads_before = len(env.dram.exact_latencies)
    await maint.program(by_address(MaintOp.CLEAN_POC, chain_line, chain_line))
    await env.regs.write(MAX_LATENCY, 0)

    plan = [(first + EVICTING_REQUEST, MEASURED, Req.READ_SHARED, evicting),
            (first + MEASURED_REQUEST, MEASURED, Req.READ_UNIQUE, chain_line)]
    plan += [(first + PREDECESSOR_REQUEST[cluster], cluster, Req.READ_UNIQUE, chain_line) for cluster in PREDECESSORS]
    plan += [(first + BUSY_REQUEST[cluster], cluster, Req.READ_SHARED, busy[cluster]) for cluster in PREDECESSORS]
    plan += [(first + ENGINE_START, None, None, chain_line)]
    plan.sort(key=lambda item: item[0])
    txns = {}
    planned = {}
    for cycle, cluster, opcode, line in plan:
        await at_cycle(env, cycle)
        if cluster is None:
            maint.watch.arm()
            maint.start_cycle = env.cycle
            cocotb.start_soon(env.regs.write(MAINT_CMD, CMD_START))
            continue
        clusters[cluster].make_room(line)
        txn = clusters[cluster].request(opcode, line)
        txns[(cluster, line)] = txn
        planned[(cluster, line)] = cycle
        if cluster in PREDECESSORS and line == chain_line:
            cocotb.start_soon(drop_when_answered(clusters[cluster], txn))
    for txn in txns.values():
        await txn.finished.wait()
    await maint.wait_done(limit=4000)
    for task in io_tasks:
        await task
    for agent in clusters:
        agent.snoop_hooks = []
        agent.compack_hook = None
    env.dram.exact_lines.clear()
    env.dram.apply_write = respond

    # The case must be the one we built
    for (cluster, line), txn in txns.items():
        if txn.issue_cycle != planned[(cluster, line)]:
            env.fail(f"cluster {cluster} request of {line:#x} went out in cycle {txn.issue_cycle}")
        if txn.err:
            env.fail(f"cluster {cluster} request of {line:#x} answered {txn.err.name}")
    measured = txns[(MEASURED, chain_line)]
    chain = [txns[(cluster, chain_line)] for cluster in PREDECESSORS] + [measured]
    ends = [txn.end_cycle for txn in chain]
    if ends != sorted(ends):
        env.fail(f"the chain on L did not run in slot order: last beats {ends}")
    snoops_of_l = env.snoops_between(first - FRAME_CYCLES // 2, line=chain_line)
    engine = [snoop for cluster, snoop in snoops_of_l if cluster == 3 and snoop.cycle < first + ELIGIBLE]
    back = [snoop for _, snoop in snoops_of_l if snoop.snoop_id & 1]
    if not engine or engine[0].cycle < first + ENGINE_SLOT_START:
        env.fail(f"the engine's clean of L did not snoop cluster 3 in slot 31: {engine}")
    if not back:
        victims = sorted({snoop.line for _, snoop in env.snoops_between(first) if snoop.snoop_id & 1})
        env.fail(f"the evicting read did not back-invalidate L ({chain_line:#x}), it chose "
                 f"{[hex(line) for line in victims]}")
    if min(snoop.cycle for snoop in back) <= engine[0].response_cycle:
        env.fail("the back-invalidation of L did not wait for the engine's clean")
    if max(snoop.response_cycle for snoop in back) >= chain[0].end_cycle:
        env.fail("the first predecessor on L finished before the back-invalidation of L was answered")
    reads = env.dram.exact_latencies[reads_before:]
    if not reads or any(latency != 40 for _, latency in reads):
        env.fail(f"DRAM reads of the case were not all at the 40-cycle limit: {reads}")
    chain_reads = sum(1 for line, _ in reads if line == chain_line)
    if chain_reads != 0:
        env.fail(f"{chain_reads} DRAM reads of L for a chain of {len(chain)}, expected none after the engine's "
                 "dirty line")

    # Report
    region = env.model.region_for(chain_line)[1]
    eligible = first + ELIGIBLE
    latency = measured.end_cycle - 1 - eligible
    bound = line_bound(MEASURED, region, reset_table(), env.model.regions, write_data=False, tc_entries=TC_LIMITS)
    terms = line_terms(MEASURED, region, env.model.regions, slot_wait(reset_table(), MEASURED), write_data=False,
                       tc_entries=TC_LIMITS)
    hold = term_figures(MEASURED, region, env.model.regions, write_data=False, tc_entries=TC_LIMITS).hold
    log_worst_case(env, first, eligible, engine[0], maint.watch.cycle, back, txns, busy, chain_line, PREDECESSORS,
                   MEASURED)
    env.log.info(f"  gaps between the chain's last response beats: "
                 f"{[later - earlier for earlier, later in zip(ends, ends[1:])]}, against the hold term {hold}")
    env.log.info(f"  DRAM reads at the limit: {len(reads)}, write queue entries the AXI ports made: "
                 f"{env.dram.writes_done}")
    # The measured request cannot be eligible before the second cycle after
    # its slot started, because the evicting request is ahead of it in the port
    monitored = await env.regs.read(MAX_LATENCY)
    env.log.info(f"worst case: measured {monitored} cycles (MAX_LATENCY), {latency} from the second cycle after "
                 f"the slot start, bound {bound} (W {terms.wait} + {terms.after_admission} from the slot start for "
                 f"{terms.seen} with {terms.reads} line reads), required at most {REQUIRED_BOUND}")
    check_max_latency(env, MEASURED, monitored, latency, bound)

    checker.check(minimum=1)
    await final_image(env, sample=64, rng=random.Random(58))


async def run_from(env, traffic, start, until):
    while env.cycle < start:
        await RisingEdge(env.clock)
    await traffic.run(until)


async def drop_when_answered(agent, txn):
    """A predecessor drops its clean copy at once, so that the next snoop of
    L finds nothing and the entry behind answers with the line passed to it."""
    await txn.answered.wait()
    if agent.state(txn.line) in (State.UC, State.SC):
        agent.silent_evict(txn.line)
