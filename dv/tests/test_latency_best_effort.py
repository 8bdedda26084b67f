"""Best-effort AXI ports saturating while the clusters and the engine load the urgent class."""

import random

import cocotb

from lib.axi_bursts import attach
from lib.cluster_agent import COMPACK_CONTRACT
from lib.latency import EngineLoad, LatencyChecker, saturate
from lib.registers import CLUSTERS, IO_PORTS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    final_image, shared_line, start
from lib.traffic import ClusterTraffic
from model.encodings import FIRST_IO_REQUESTER, MAINT_REQUESTER, NUM_IO_PORTS
from test_snoop_contract_edge import edge_plan

CYCLES = 10_000
CLUSTER_LINES = 16
IO_LINES = 64
MIN_COMMANDS = 10
MAINTENANCE = 1 << MAINT_REQUESTER


def regions():
    """The clusters' region fills no SLC way, so their reads go to DRAM and
    their dirty lines to the write queue, which keeps the urgent class as
    busy as it can be. The AXI ports are best-effort on a region of their
    own."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | MAINTENANCE, shareable=True, time_critical=True,
                      way_mask=0),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=True, time_critical=False),
    ]


@cocotb.test()
async def test_latency_best_effort(dut):
    """Every cluster keeps both of its reserved entries busy on a few
    time-critical lines, every snoop is answered on the contract's edge,
    DRAM answers as late as it may, and the engine cleans the same lines.
    Every AXI port keeps 16 best-effort bursts in flight. Each AXI port must
    stay within the best-effort bound, and the clusters and the engine
    within theirs."""
    env = await start(dut, regions=regions(), seed=161, watchdog=CYCLES + 40_000)
    env.track_model = False
    checker = LatencyChecker(env)
    await checker.program_bounds(env.model.regions)
    env.dram.slowest = True
    for agent in env.clusters:
        agent.snoop_hooks = [edge_plan]
        agent.compack_delay = (COMPACK_CONTRACT, COMPACK_CONTRACT)
    lines = [shared_line(3500 + index) for index in range(CLUSTER_LINES)]
    env.watch_lines(lines)
    end = env.cycle + CYCLES
    clusters = [ClusterTraffic(env, cluster, lines, 1610 + cluster, workers=2, gap=(0, 2)) for cluster in range(4)]
    io_lines = [[best_effort_line(512 * port + index) for index in range(IO_LINES)] for port in range(4)]
    io, io_tasks = saturate(env, attach(env), io_lines, 1614, end)
    engine = EngineLoad(env, checker, lines, 1618, gap=(0, 20))
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + [engine]] + io_tasks
    for task in tasks:
        await task
    for agent in env.clusters:
        agent.snoop_hooks = []
    env.dram.slowest = False

    env.log.info(f"cluster requests {[traffic.requests for traffic in clusters]}, "
                 f"AXI bursts {[traffic.done for traffic in io]}, engine commands {engine.done}")
    if any(traffic.requests < 50 for traffic in clusters) or any(traffic.done < 30 for traffic in io):
        env.fail("too little traffic")
    if engine.done < MIN_COMMANDS:
        env.fail(f"only {engine.done} engine commands")
    summary = checker.check(minimum=30)
    checker.check(minimum=MIN_COMMANDS, requesters=(MAINT_REQUESTER,))
    for port in range(NUM_IO_PORTS):
        count, _, bounds = summary[FIRST_IO_REQUESTER + port]
        env.log.info(f"AXI port {port}: {count} pieces against the best-effort bound {bounds}")
    await checker.check_monitors()
    await final_image(env, sample=128, rng=random.Random(env.seed))
