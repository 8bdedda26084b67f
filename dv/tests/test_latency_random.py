"""Random coherent traffic on a time-critical region while the AXI ports saturate best-effort lines."""

import random

import cocotb

from lib.bounds import line_bound, reset_table
from lib.latency import LatencyChecker
from lib.registers import ALL_REQUESTERS, CLUSTERS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    final_image, shared_line, start
from lib.traffic import ClusterTraffic, IoTraffic

REQUIRED_BOUND = 384
MAINTENANCE = 1 << 8

TRAFFIC_CYCLES = 12_000
SHARED_LINES = 24
IO_LINES = 64
# Every AXI port keeps its 16 transactions outstanding
SATURATING_WORKERS = 16


def regions():
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | MAINTENANCE, shareable=True, time_critical=True),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, ALL_REQUESTERS, shareable=True,
                      time_critical=False),
    ]


# A cluster on the time-critical region of the four clusters and the engine, reset table
CLUSTER_BOUND = line_bound(0, regions()[0], reset_table())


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
    env = await start(dut, regions=regions(), seed=41, watchdog=TRAFFIC_CYCLES + 40_000)
    env.track_model = False
    checker = LatencyChecker(env)
    await checker.program_bounds(env.model.regions)
    clusters, ports = await run_latency(env, 41, TRAFFIC_CYCLES, io_workers=SATURATING_WORKERS)

    rows = env.report_latency()
    worst = check_bounds(env, CLUSTER_BOUND)
    for name in sorted(worst):
        env.log.info(f"{name}: maximum {worst[name]} cycles, bound {CLUSTER_BOUND}, required {REQUIRED_BOUND}")
    if len(worst) != 4 or any(traffic.requests < 50 for traffic in clusters):
        env.fail("too few cluster requests measured")
    if any(traffic.done < 50 for traffic in ports):
        env.fail(f"AXI ports did too little: {[traffic.done for traffic in ports]}")
    env.log.info(f"cluster requests {[traffic.requests for traffic in clusters]}, "
                 f"AXI bursts {[traffic.done for traffic in ports]}, rows {rows}")
    checker.check(minimum=50)
    await checker.check_monitors()

    await final_image(env, sample=256, rng=random.Random(41))
