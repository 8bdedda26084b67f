"""AXI ports in the host mask of a time-critical region, as urgent contenders beside the clusters."""

import random

import cocotb

from lib.axi_bursts import attach
from lib.bounds import time_critical_transactions
from lib.latency import EngineLoad, LatencyChecker, saturate
from lib.registers import ALL_REQUESTERS, CLUSTERS, IO_PORTS, RegionSetting
from lib.steps import SHARED_BASE, SHARED_LIMIT, final_image, shared_line, start
from lib.traffic import ClusterTraffic
from model.encodings import MAINT_REQUESTER

CYCLES = 10_000
CLUSTER_LINES = 24
IO_LINES = 48
MIN_COMMANDS = 10


def regions():
    return [RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True)]


@cocotb.test()
async def test_latency_urgent_io(dut):
    """One time-critical region holds every requester, so every reserved
    entry can hold a time-critical transaction, within TC_ENTRIES (1 for
    every cluster at reset). The clusters work on some of its lines, every
    AXI port keeps 16 bursts in flight on lines of its own there, and the
    engine cleans the clusters' lines. Every requester stays within the
    bound that counts the AXI ports as time-critical contenders and as
    predecessors on a line."""
    env = await start(dut, regions=regions(), seed=151, watchdog=CYCLES + 40_000)
    env.track_model = False
    transactions = time_critical_transactions(env.model.regions)
    if transactions != 9:
        env.fail(f"the region table gives {transactions} time-critical transactions, not 9")
    checker = LatencyChecker(env)
    await checker.program_bounds(env.model.regions)
    lines = [shared_line(3000 + index) for index in range(CLUSTER_LINES)]
    env.watch_lines(lines)
    end = env.cycle + CYCLES
    clusters = [ClusterTraffic(env, cluster, lines, 1510 + cluster) for cluster in range(4)]
    io_lines = [[shared_line(4096 + 256 * port + index) for index in range(IO_LINES)] for port in range(4)]
    io, io_tasks = saturate(env, attach(env), io_lines, 1514, end)
    engine = EngineLoad(env, checker, lines, 1518)
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + [engine]] + io_tasks
    for task in tasks:
        await task

    env.log.info(f"time-critical transactions {transactions}, "
                 f"cluster requests {[traffic.requests for traffic in clusters]}, "
                 f"AXI bursts {[traffic.done for traffic in io]}, engine commands {engine.done}")
    if any(traffic.requests < 50 for traffic in clusters) or any(traffic.done < 50 for traffic in io):
        env.fail("too little traffic")
    if engine.done < MIN_COMMANDS:
        env.fail(f"only {engine.done} engine commands")
    checker.check(minimum=50)
    checker.check(minimum=MIN_COMMANDS, requesters=(MAINT_REQUESTER,))
    await checker.check_monitors()
    await final_image(env, sample=128, rng=random.Random(env.seed))
