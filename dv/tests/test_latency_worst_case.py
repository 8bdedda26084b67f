"""Directed worst case of a cluster's latency under the reset table."""

import random

import cocotb
from cocotb.triggers import RisingEdge, Timer

from lib.cluster_agent import SNOOP_CONTRACT, SnoopPlan
from lib.latency import CLUSTER_ELIGIBLE, LatencyChecker, line_bound, reset_table
from lib.registers import CLUSTERS, IO_PORTS, MAX_LATENCY, STATUS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    final_image, shared_line, start
from lib.traffic import IoTraffic
from model.encodings import FRAME_CYCLES, LINE_BYTES, MAINT_REQUESTER, SLOT_CYCLES, Req, State, address_of

FILTER_SETS = 512
MEASURED = 0
PREDECESSORS = (1, 2, 3)
REQUIRED_BOUND = 384
COMPACK_CONTRACT = 8

# Pin cycles of the requests relative to the start of the frame. The
# measured cluster's own slot is slot 0. Its first request (the line that
# evicts the chain's line from the filter) is admitted there, and the
# measured request waits behind it in the port, so it becomes eligible
# two cycles after slot 0 started, once its region is looked up. Each predecessor becomes eligible a few
# cycles before its own slot (2, 4 and 6).
EVICTING_REQUEST = -5
MEASURED_REQUEST = -4
PREDECESSOR_REQUEST = {1: 10, 2: 26, 3: 42}
ELIGIBLE = 2

PROBES = SLOT_CYCLES
IO_LINES = 32
SATURATING_WORKERS = 16
CHAIN_INDEX = 64


def regions():
    """The chain's region fills no SLC way, so every read of its lines goes
    to DRAM. The AXI ports work on lines of their own that stay in the SLC,
    so that DRAM serves only the chain."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | 1 << MAINT_REQUESTER, shareable=True,
                      time_critical=True, way_mask=0),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=False, time_critical=False),
    ]


def on_the_edge(agent, snoop):
    """Dataless answers at t + 24, data answers with their last beat there."""
    with_data = agent.cache.state(snoop.line) in (State.UD, State.SD, State.UC)
    return SnoopPlan(delay=SNOOP_CONTRACT - 3 if with_data else SNOOP_CONTRACT, exact=True)


async def at_cycle(env, cycle):
    """Return in the given cycle, after the agents' counters moved, so that a
    request made now goes out on the pins in this cycle."""
    if env.cycle >= cycle:
        env.fail(f"cycle {cycle} already passed (now {env.cycle})")
    while env.cycle < cycle:
        await RisingEdge(env.clock)
        await Timer(1, unit="ns")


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


def pin_log(env, name, txn):
    compack = "" if txn.compack_cycle is None else f", CompAck {txn.compack_cycle}"
    env.log.info(f"  {name:10} {txn.opcode.name} of {txn.line:#x}: request {txn.issue_cycle}, "
                 f"last response beat {txn.end_cycle}{compack}")


@cocotb.test()
async def test_latency_worst_case(dut):
    """Cluster 0 reads line L just after its slot started. Ahead of it on L
    are a back-invalidation of L and a ReadUnique of each other cluster,
    each answered from DRAM at the 40-cycle limit with every snoop answered
    in the contract's last cycle and CompAck in the last cycle of its
    contract. The AXI ports keep their slots busy. There is no maintenance
    engine yet, so no maintenance line operation is ahead of us."""
    env = await start(dut, regions=regions(), seed=58, watchdog=60_000)
    env.track_model = False
    checker = LatencyChecker(env)
    chain_line = shared_line(CHAIN_INDEX)
    fillers = [shared_line(CHAIN_INDEX + FILTER_SETS * index) for index in range(1, 8)]
    evicting = shared_line(CHAIN_INDEX + FILTER_SETS * 8)
    env.watch_lines([chain_line, evicting] + fillers)

    phase = await slot_phase(env, shared_line(CHAIN_INDEX + 1))

    # Fill the filter set of L, L first, so that L is the next victim
    clusters = env.clusters
    await clusters[2].read_shared(chain_line)
    await clusters[3].read_shared(chain_line)
    for line in fillers:
        await clusters[1].read_shared(line)
        clusters[1].silent_evict(line)
    await env.quiesce()

    # Warm the AXI lines into the SLC, then keep 16 transactions in flight on every port
    lines = {port: [best_effort_line(256 * port + index) for index in range(IO_LINES)] for port in range(4)}
    warm = [cocotb.start_soon(env.ports[port].read(address_of(line), LINE_BYTES, snoop=False))
            for port in lines for line in lines[port]]
    for task in warm:
        await task
    frame = await frame_start(env, phase)
    first = frame + FRAME_CYCLES * ((env.cycle - frame) // FRAME_CYCLES + 3)
    io = [IoTraffic(env, port, lines[port], 580 + port, workers=SATURATING_WORKERS) for port in range(4)]
    io_tasks = [cocotb.start_soon(traffic.run(first + 2 * FRAME_CYCLES)) for traffic in io]

    # Every snoop on the contract's edge, CompAck on its edge and DRAM reads of L at the limit
    for agent in clusters:
        agent.snoop_hooks = [on_the_edge]
        agent.compack_hook = lambda agent, txn: COMPACK_CONTRACT if txn.line == chain_line else None
    env.dram.exact_lines.add(chain_line)
    reads_before = len(env.dram.exact_latencies)
    await env.regs.write(MAX_LATENCY, 0)

    plan = [(first + EVICTING_REQUEST, MEASURED, Req.READ_SHARED, evicting),
            (first + MEASURED_REQUEST, MEASURED, Req.READ_UNIQUE, chain_line)]
    plan += [(first + PREDECESSOR_REQUEST[cluster], cluster, Req.READ_UNIQUE, chain_line) for cluster in PREDECESSORS]
    txns = {}
    planned = {}
    for cycle, cluster, opcode, line in plan:
        await at_cycle(env, cycle)
        clusters[cluster].make_room(line)
        txn = clusters[cluster].request(opcode, line)
        txns[(cluster, line)] = txn
        planned[(cluster, line)] = cycle
        if cluster in PREDECESSORS:
            cocotb.start_soon(drop_when_answered(clusters[cluster], txn))
    for txn in txns.values():
        await txn.finished.wait()
    for task in io_tasks:
        await task
    for agent in clusters:
        agent.snoop_hooks = []
        agent.compack_hook = None
    env.dram.exact_lines.clear()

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
    back = [snoop for _, snoop in env.snoops_between(first, line=chain_line) if snoop.snoop_id & 1]
    if not back:
        victims = sorted({snoop.line for _, snoop in env.snoops_between(first) if snoop.snoop_id & 1})
        env.fail(f"the evicting read did not back-invalidate L ({chain_line:#x}), it chose "
                 f"{[hex(line) for line in victims]}")
    if max(snoop.cycle for snoop in back) > chain[0].issue_cycle + SLOT_CYCLES:
        env.fail("the back-invalidation of L started after the first predecessor joined the chain")
    reads = env.dram.exact_latencies[reads_before:]
    if len(reads) != len(chain) or any(latency != 40 for _, latency in reads):
        env.fail(f"DRAM reads of L were not all at the 40-cycle limit: {reads}")

    # Report
    eligible = first + ELIGIBLE
    latency = measured.end_cycle - 1 - eligible
    bound = line_bound(MEASURED, env.model.region_for(chain_line)[1], reset_table())
    env.log.info(f"frame starts in cycle {first}, cluster {MEASURED} eligible in cycle {eligible}")
    env.log.info(f"  back-inval snoops of L in cycles {sorted(snoop.cycle for snoop in back)}, "
                 f"answered {sorted(snoop.response_cycle for snoop in back)}")
    for cluster in PREDECESSORS:
        pin_log(env, f"cluster {cluster}", txns[(cluster, chain_line)])
    pin_log(env, f"cluster {MEASURED}", measured)
    env.log.info(f"  gaps between the chain's last response beats: "
                 f"{[later - earlier for earlier, later in zip(ends, ends[1:])]}")
    # The measured request cannot be eligible before the second cycle after
    # its slot started, because the evicting request is ahead of it in the port
    monitored = await env.regs.read(MAX_LATENCY)
    env.log.info(f"worst case: measured {monitored} cycles (MAX_LATENCY), {latency} from the second cycle after "
                 f"the slot start, bound {bound}, required at most {REQUIRED_BOUND}")
    if not latency - 2 <= monitored <= latency:
        env.fail(f"MAX_LATENCY[{MEASURED}] is {monitored}, the pins allow {latency - 2} to {latency}")
    if monitored > bound:
        env.fail(f"cluster {MEASURED} took {monitored} cycles, over its bound of {bound}")

    checker.check(minimum=1)
    await final_image(env, sample=64, rng=random.Random(58))


async def drop_when_answered(agent, txn):
    """A predecessor drops its clean copy at once, so that the next snoop of
    L finds nothing and the next read of L goes to DRAM."""
    await txn.answered.wait()
    if agent.state(txn.line) in (State.UC, State.SC):
        agent.silent_evict(txn.line)
