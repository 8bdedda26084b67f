"""Random AXI bursts of every type, size, length and alignment, with the clusters on the same lines."""

import random

import cocotb

from lib.axi_bursts import attach, no_backpressure
from lib.burst_traffic import BurstTraffic, shape_summary
from lib.steps import BEST_EFFORT_BASE, NONSHARED_BASE, PRIVATE_BASE, RESTRICTED_BASE, UNMAPPED_BASE, \
    final_image, shared_line, start
from lib.traffic import ClusterTraffic
from model.encodings import AxiResp, line_of

BACKPRESSURE_CYCLES = 16_000
QUIET_CYCLES = 8_000
CLUSTER_LINES = 48
HOT_CYCLES = 10_000
HOT_KINDS = [("incr", 50), ("narrow", 15), ("wrap", 20), ("fixed", 15)]


def groups(cluster_lines):
    """Start lines of the bursts. The cluster lines are spread so that bursts
    from them run on into lines the clusters do not use."""
    return [
        (cluster_lines, 45),
        ([line_of(BEST_EFFORT_BASE) + index for index in range(0, 128, 5)], 15),
        ([line_of(NONSHARED_BASE) + index for index in range(0, 128, 7)], 15),
        ([line_of(PRIVATE_BASE) + index for index in range(0, 64, 9)], 8),
        ([line_of(RESTRICTED_BASE) + index for index in range(0, 64, 9)], 8),
        ([line_of(UNMAPPED_BASE) + index for index in range(0, 64, 11)], 4),
    ]


async def run_phase(env, drivers, cluster_lines, seed, cycles, workers):
    end = env.cycle + cycles
    clusters = [ClusterTraffic(env, cluster, cluster_lines, seed * 10 + cluster, workers=2, gap=(0, 16))
                for cluster in range(4)]
    ports = [BurstTraffic(env, drivers[port], groups(cluster_lines), seed * 10 + 4 + port, workers=workers,
                          cluster_lines=cluster_lines) for port in range(4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + ports]
    for task in tasks:
        await task
    await env.quiesce(limit=40_000)
    return clusters, ports


@cocotb.test()
async def test_axi_bursts_random(dut):
    """The clusters read, upgrade, store and write back a set of shared lines
    while the AXI ports run bursts over them and over the other regions.
    Bursts on cluster lines are snoopable, so they snoop owners, take
    dirty data and invalidate copies piece by piece."""
    env = await start(dut, seed=231, watchdog=80_000)
    env.track_model = False
    cluster_lines = [shared_line(800 + 3 * index) for index in range(CLUSTER_LINES)]
    env.watch_lines(cluster_lines)
    drivers = attach(env)

    for port in env.ports:
        port.backpressure(seed=env.seed * 16 + port.index)
    clusters, ports = await run_phase(env, drivers, cluster_lines, 231, BACKPRESSURE_CYCLES, workers=4)
    for port in env.ports:
        no_backpressure(port)
    more_clusters, more_ports = await run_phase(env, drivers, cluster_lines, 232, QUIET_CYCLES, workers=10)
    clusters += more_clusters
    ports += more_ports

    shapes, missed = shape_summary(ports)
    multi = sum(count for shape, count in shapes.items() if shape[3])
    errors = sum(agent.responses[AxiResp.SLVERR] + agent.responses[AxiResp.DECERR] for agent in ports)
    requests = [sum(traffic.requests for traffic in clusters if traffic.cluster == index) for index in range(4)]
    bursts = [sum(traffic.done for traffic in ports if traffic.index == index) for index in range(4)]
    env.log.info(f"cluster requests {requests}, bursts {bursts}, {multi} over several lines, {errors} with an error, "
                 f"{env.scoreboard.writes} writes and {env.scoreboard.reads} checked reads")
    for shape, count in sorted(shapes.items()):
        env.log.info(f"  {shape}: {count}")
    if missed:
        env.fail(f"burst types and sizes never issued: {missed}")
    if min(bursts) < 50 or multi < 100 or not errors or min(requests) < 100:
        env.fail("too little traffic of some kind")
    unmapped = line_of(UNMAPPED_BASE)
    lines = [line for line in env.scoreboard.lines() if not unmapped <= line < unmapped + 4096]
    await final_image(env, lines=lines, sample=400, rng=random.Random(env.seed))


@cocotb.test()
async def test_axi_bursts_hot_lines(dut):
    """Short bursts of all four ports and the clusters on eight lines, so
    that pieces of different bursts meet on every line and the ports hold
    pieces back behind their own."""
    env = await start(dut, seed=233, watchdog=40_000)
    env.track_model = False
    hot = [shared_line(900 + index) for index in range(8)]
    env.watch_lines(hot)
    drivers = attach(env)
    for port in env.ports:
        port.backpressure(seed=env.seed * 16 + port.index, busy=0.15)
    end = env.cycle + HOT_CYCLES
    clusters = [ClusterTraffic(env, cluster, hot, 2330 + cluster, workers=2, gap=(0, 8)) for cluster in range(4)]
    ports = [BurstTraffic(env, drivers[port], [(hot, 1)], 2334 + port, workers=8, ids=2, kinds=HOT_KINDS,
                          cluster_lines=hot) for port in range(4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + ports]
    for task in tasks:
        await task
    await env.quiesce(limit=20_000)
    shapes, _ = shape_summary(ports)
    multi = sum(count for shape, count in shapes.items() if shape[3])
    env.log.info(f"cluster requests {[traffic.requests for traffic in clusters]}, bursts "
                 f"{[traffic.done for traffic in ports]}, {multi} over several lines")
    if min(traffic.done for traffic in ports) < 40 or min(traffic.requests for traffic in clusters) < 50:
        env.fail("too little traffic of some kind")
    await final_image(env)
