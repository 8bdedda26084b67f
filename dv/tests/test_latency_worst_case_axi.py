"""Directed worst case of an AXI port's latency under the reset table."""

import random

import cocotb

from lib.chain_cases import at_cycle, pin_log
from lib.latency import AXI_ELIGIBLE, AXI_PIN_DELAY, LatencyChecker, line_bound, reset_table
from lib.registers import CLUSTERS, IO_PORTS, MAX_LATENCY, MONITOR_STRIDE, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    final_image, shared_line, start
from lib.traffic import IoTraffic
from model.encodings import FIRST_IO_REQUESTER, FRAME_CYCLES, LINE_BYTES, MAINT_REQUESTER, SLOT_CYCLES, Req, \
    address_of
from test_latency_worst_case import COMPACK_CONTRACT, FILTER_SETS, drop_when_answered, frame_start, on_the_edge, \
    slot_phase

PORT = 0
REQUESTER = FIRST_IO_REQUESTER + PORT
EVICTING_CLUSTER = 0

# Pin cycles relative to the start of the frame. AXI port 0 owns slots 1
# and 9. Its read is handshaken so that it becomes eligible one cycle after
# slot 1 started. Cluster 0 takes slot 0 with the read that evicts L from
# the filter, and every cluster sends a ReadUnique of L before slot 9.
EVICTING_REQUEST = -5
AR_HANDSHAKE = SLOT_CYCLES + 1 - AXI_ELIGIBLE["read"]
CLUSTER_REQUEST = {0: -4, 1: 10, 2: 26, 3: 42}

IO_LINES = 32
SATURATING_WORKERS = 16
CHAIN_INDEX = 96


def regions():
    """The chain's region is shared by the four clusters, AXI port 0 and the
    engine, and fills no SLC way. The other AXI ports work on lines of their
    own that stay in the SLC."""
    hosts = CLUSTERS | 1 << REQUESTER | 1 << MAINT_REQUESTER
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, hosts, shareable=True, time_critical=True, way_mask=0),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=False, time_critical=False),
    ]


async def handshake_delay(env, checker):
    """Cycles from a read call on an idle port to its AR handshake."""
    await env.quiesce()
    accesses = checker.ports[PORT].accesses
    count = len(accesses)
    called = env.cycle
    await env.ports[PORT].read(address_of(best_effort_line(4000)), LINE_BYTES, snoop=False)
    return accesses[count].address_cycle - called


@cocotb.test()
async def test_latency_worst_case_axi(dut):
    """AXI port 0 reads line L one cycle after its slot 1 started, so it
    waits for slot 9. Ahead of it on L are a back-invalidation of L and a
    ReadUnique of each of the four clusters, with every snoop answered in
    the contract's last cycle and CompAck in the last cycle of its contract.
    The first of them reads L from DRAM at the 40-cycle limit, and every
    later entry takes the line from the entry ahead. AXI ports 1 to 3 keep
    their slots busy. There is no maintenance engine yet, so no maintenance
    line operation is ahead."""
    env = await start(dut, regions=regions(), seed=54, watchdog=60_000)
    env.track_model = False
    checker = LatencyChecker(env)
    chain_line = shared_line(CHAIN_INDEX)
    fillers = [shared_line(CHAIN_INDEX + FILTER_SETS * index) for index in range(1, 8)]
    evicting = shared_line(CHAIN_INDEX + FILTER_SETS * 8)
    env.watch_lines([chain_line, evicting] + fillers)

    phase = await slot_phase(env, shared_line(CHAIN_INDEX + 1))
    delay = await handshake_delay(env, checker)

    # Fill the filter set of L, L first, so that L is the next victim
    clusters = env.clusters
    await clusters[2].read_shared(chain_line)
    await clusters[3].read_shared(chain_line)
    for line in fillers:
        await clusters[1].read_shared(line)
        clusters[1].silent_evict(line)
    await env.quiesce()

    lines = {port: [best_effort_line(256 * port + index) for index in range(IO_LINES)] for port in range(1, 4)}
    warm = [cocotb.start_soon(env.ports[port].read(address_of(line), LINE_BYTES, snoop=False))
            for port in lines for line in lines[port]]
    for task in warm:
        await task
    frame = await frame_start(env, phase)
    first = frame + FRAME_CYCLES * ((env.cycle - frame) // FRAME_CYCLES + 3)
    io = [IoTraffic(env, port, lines[port], 540 + port, workers=SATURATING_WORKERS) for port in lines]
    io_tasks = [cocotb.start_soon(traffic.run(first + 2 * FRAME_CYCLES)) for traffic in io]

    for agent in clusters:
        agent.snoop_hooks = [on_the_edge]
        agent.compack_hook = lambda agent, txn: COMPACK_CONTRACT if txn.line == chain_line else None
    env.dram.exact_lines.add(chain_line)
    reads_before = len(env.dram.exact_latencies)
    await env.regs.write(MAX_LATENCY + MONITOR_STRIDE * REQUESTER, 0)

    plan = [(first + EVICTING_REQUEST, "cluster", EVICTING_CLUSTER, Req.READ_SHARED, evicting)]
    plan += [(first + cycle, "cluster", cluster, Req.READ_UNIQUE, chain_line)
             for cluster, cycle in CLUSTER_REQUEST.items()]
    plan += [(first + AR_HANDSHAKE - delay, "axi", PORT, None, chain_line)]
    plan.sort(key=lambda item: item[0])
    txns = {}
    axi_read = None
    for cycle, kind, index, opcode, line in plan:
        await at_cycle(env, cycle)
        if kind == "axi":
            count = len(checker.ports[PORT].accesses)
            axi_read = cocotb.start_soon(env.ports[PORT].read(address_of(line), LINE_BYTES))
            continue
        clusters[index].make_room(line)
        txn = clusters[index].request(opcode, line)
        txns[(index, line)] = txn
        if line == chain_line:
            cocotb.start_soon(drop_when_answered(clusters[index], txn))
    for txn in txns.values():
        await txn.finished.wait()
    result = await axi_read
    for task in io_tasks:
        await task
    for agent in clusters:
        agent.snoop_hooks = []
        agent.compack_hook = None
    env.dram.exact_lines.clear()

    # The case must be the one we built
    access = checker.ports[PORT].accesses[count]
    if access.address_cycle != first + AR_HANDSHAKE:
        env.fail(f"the AR handshake was in cycle {access.address_cycle}, not {first + AR_HANDSHAKE}")
    if int(result.resp) != 0 or any(txn.err for txn in txns.values()):
        env.fail("a request of the case got an error")
    chain = [txns[(cluster, chain_line)] for cluster in CLUSTER_REQUEST]
    if max(txn.end_cycle for txn in chain) >= access.end_cycle:
        env.fail("the AXI read finished before a cluster's ReadUnique of L")
    back = [snoop for _, snoop in env.snoops_between(first, line=chain_line) if snoop.snoop_id & 1]
    if not back:
        env.fail(f"the evicting read did not back-invalidate L ({chain_line:#x})")
    reads = env.dram.exact_latencies[reads_before:]
    if len(reads) != 1 or any(latency != 40 for _, latency in reads):
        env.fail(f"the chain did not read L from DRAM exactly once at the 40-cycle limit: {reads}")

    # Report
    eligible = access.address_cycle + AXI_ELIGIBLE["read"]
    latency = access.end_cycle - AXI_PIN_DELAY["read"] - eligible
    monitored = await env.regs.read(MAX_LATENCY + MONITOR_STRIDE * REQUESTER)
    bound = line_bound(REQUESTER, env.model.region_for(chain_line)[1], reset_table(), env.model.regions)
    env.log.info(f"frame starts in cycle {first}, AXI port {PORT} eligible in cycle {eligible}")
    env.log.info(f"  back-inval snoops of L in cycles {sorted(snoop.cycle for snoop in back)}")
    for cluster in CLUSTER_REQUEST:
        pin_log(env, f"cluster {cluster}", txns[(cluster, chain_line)])
    env.log.info(f"  AXI port {PORT} read of L: AR {access.address_cycle}, last R beat {access.end_cycle}")
    env.log.info(f"worst case: measured {monitored} cycles (MAX_LATENCY), {latency} at the pins, bound {bound}")
    if monitored != latency:
        env.fail(f"MAX_LATENCY[{REQUESTER}] is {monitored}, the pins of an otherwise idle port say {latency}")
    if monitored > bound:
        env.fail(f"AXI port {PORT} took {monitored} cycles, over its bound of {bound}")

    checker.check(minimum=1)
    await final_image(env, sample=64, rng=random.Random(54))
