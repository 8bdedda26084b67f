"""Random coherent traffic on a time-critical region while the AXI ports saturate best-effort lines."""

import random

import cocotb

from lib.bounds import line_bound, reset_table
from lib.axi_bursts import attach
from lib.latency import EngineLoad, LatencyChecker, saturate
from lib.registers import ALL_REQUESTERS, CLUSTERS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    final_image, shared_line, start
from lib.traffic import ClusterTraffic, IoTraffic
from model.encodings import MAINT_REQUESTER

REQUIRED_BOUND = 384
MAINTENANCE = 1 << 8

TRAFFIC_CYCLES = 12_000
SHARED_LINES = 24
IO_LINES = 64
MIN_COMMANDS = 10


def regions():
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | MAINTENANCE, shareable=True, time_critical=True),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, ALL_REQUESTERS, shareable=True,
                      time_critical=False),
    ]


# A cluster on the time-critical region of the four clusters and the engine, reset table
CLUSTER_BOUND = line_bound(0, regions()[0], reset_table(), regions())


async def run_latency(env, seed, cycles, io_workers=8, cluster_gap=(0, 24)):
    lines = [shared_line(index) for index in range(SHARED_LINES)]
    env.watch_lines(lines)
    end = env.cycle + cycles
    clusters = [ClusterTraffic(env, cluster, lines, seed * 10 + cluster, gap=cluster_gap) for cluster in range(4)]
    ports = [IoTraffic(env, port, [best_effort_line(1024 * port + index) for index in range(IO_LINES)],
                       seed * 10 + 4 + port, workers=io_workers, snoop=bool(port & 1))
             for port in range(4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + ports]
    for task in tasks:
        await task
    return clusters, ports


def check_bounds(env, bound):
    worst = {}
    for agent in env.clusters:
        for opcode, values in agent.latencies.items():
            for latency in values:
                worst[agent.name] = max(worst.get(agent.name, 0), latency)
                if latency > bound:
                    env.fail(f"{agent.name} {opcode.name} took {latency} cycles, over its bound of {bound}")
    return worst


@cocotb.test()
async def test_latency_random(dut):
    """The clusters work on a time-critical region of the four clusters and
    the engine, every AXI port keeps 16 bursts in flight on best-effort
    lines, and the engine cleans the clusters' lines one at a time. Every
    requester stays within the bound of the lines it used, at the pins and
    in MAX_LATENCY."""
    env = await start(dut, regions=regions(), seed=41, watchdog=TRAFFIC_CYCLES + 40_000)
    env.track_model = False
    checker = LatencyChecker(env)
    await checker.program_bounds(env.model.regions)
    drivers = attach(env)
    lines = [shared_line(index) for index in range(SHARED_LINES)]
    env.watch_lines(lines)
    end = env.cycle + TRAFFIC_CYCLES
    clusters = [ClusterTraffic(env, cluster, lines, 410 + cluster) for cluster in range(4)]
    io_lines = [[best_effort_line(1024 * port + index) for index in range(IO_LINES)] for port in range(4)]
    io, io_tasks = saturate(env, drivers, io_lines, 414, end)
    engine = EngineLoad(env, checker, lines, 418)
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + [engine]] + io_tasks
    for task in tasks:
        await task

    env.report_latency()
    worst = check_bounds(env, CLUSTER_BOUND)
    for name in sorted(worst):
        env.log.info(f"{name}: maximum {worst[name]} cycles from complete, bound {CLUSTER_BOUND}, "
                     f"required {REQUIRED_BOUND}")
    env.log.info(f"cluster requests {[traffic.requests for traffic in clusters]}, "
                 f"AXI bursts {[traffic.done for traffic in io]}, engine commands {engine.done}")
    if len(worst) != 4 or any(traffic.requests < 50 for traffic in clusters):
        env.fail("too few cluster requests measured")
    if any(traffic.done < 50 for traffic in io) or engine.done < MIN_COMMANDS:
        env.fail(f"AXI ports or engine did too little: {[traffic.done for traffic in io]}, {engine.done}")
    checker.check(minimum=50)
    checker.check(minimum=MIN_COMMANDS, requesters=(MAINT_REQUESTER,))
    await checker.check_monitors()

    await final_image(env, sample=256, rng=random.Random(41))
