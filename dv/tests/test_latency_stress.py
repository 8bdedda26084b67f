"""Random cluster traffic made slow on purpose, measured against the latency bounds."""

import random

import cocotb

from lib.cluster_agent import COMPACK_CONTRACT
from lib.latency import LatencyChecker
from lib.registers import CLUSTERS, IO_PORTS, RegionSetting
from lib.setstress import FILTER_SETS
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, best_effort_line, final_image, \
    shared_line, start
from lib.traffic import ClusterTraffic, IoTraffic
from model.encodings import MAINT_REQUESTER
from test_snoop_contract_edge import edge_plan

CYCLES = 12_000
NO_FILL_LIMIT = SHARED_BASE + 0x7_FFFF
ONE_WAY_BASE = SHARED_BASE + 0x8_0000
ONE_WAY_LIMIT = SHARED_BASE + 0xF_FFFF
ONE_WAY_INDEX = (ONE_WAY_BASE - SHARED_BASE) // 64
SATURATING_WORKERS = 16
IO_LINES = 48


def regions():
    """Two time-critical regions of the four clusters and the engine: one
    that fills no SLC way, so every read goes to DRAM or the write queue,
    and one that fills a single way, so fills keep making victims."""
    hosts = CLUSTERS | 1 << MAINT_REQUESTER
    return [
        RegionSetting(0, SHARED_BASE, NO_FILL_LIMIT, hosts, shareable=True, time_critical=True, way_mask=0),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=False, time_critical=False),
        RegionSetting(2, ONE_WAY_BASE, ONE_WAY_LIMIT, hosts, shareable=True, time_critical=True, way_mask=0x01),
    ]


def hot_lines():
    """A few lines of each region, and lines that overfill one filter set."""
    lines = [shared_line(index) for index in range(3)]
    lines += [shared_line(ONE_WAY_INDEX + 256 * index) for index in range(3)]
    lines += [shared_line(7 + FILTER_SETS * index) for index in range(10)]
    return lines


@cocotb.test()
async def test_latency_stress(dut):
    """The four clusters work on a few lines with one request each in flight
    and almost no gap, every snoop is answered as late as the contract
    allows, CompAck comes late in its contract, DRAM reads end as late as
    the model allows, and the AXI ports keep 16 best-effort transactions
    outstanding each. Every requester stays within its bound."""
    env = await start(dut, regions=regions(), seed=57, watchdog=CYCLES + 40_000)
    env.track_model = False
    checker = LatencyChecker(env)
    await checker.program_bounds(env.model.regions)
    env.dram.slowest = True
    for agent in env.clusters:
        agent.snoop_hooks = [edge_plan]
        agent.compack_delay = (COMPACK_CONTRACT, COMPACK_CONTRACT)
    lines = hot_lines()
    env.watch_lines(lines)
    end = env.cycle + CYCLES
    clusters = [ClusterTraffic(env, cluster, lines, 570 + cluster, gap=(0, 4)) for cluster in range(4)]
    ports = [IoTraffic(env, port, [best_effort_line(256 * port + index) for index in range(IO_LINES)], 575 + port,
                       workers=SATURATING_WORKERS) for port in range(4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + ports]
    for task in tasks:
        await task
    for agent in env.clusters:
        agent.snoop_hooks = []
    env.dram.slowest = False
    env.log.info(f"cluster requests {[traffic.requests for traffic in clusters]}, "
                 f"AXI bursts {[traffic.done for traffic in ports]}, "
                 f"{sum(1 for _, snoop in env.snoops if snoop.snoop_id & 1)} back-invalidation snoops")
    checker.check(minimum=50)
    await checker.check_monitors()
    await final_image(env, sample=128, rng=random.Random(env.seed))
