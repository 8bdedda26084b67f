"""Random IO-coherent traffic with partial writes that reach DRAM, measured against the latency bounds."""

import random

import cocotb

from lib.latency import EngineLoad, LatencyChecker
from lib.registers import ALL_REQUESTERS, RegionSetting
from lib.steps import SHARED_BASE, SHARED_LIMIT, final_image, shared_line, start
from lib.traffic import ClusterTraffic, IoTraffic
from model.encodings import MAINT_REQUESTER

CYCLES = 12_000
LINES = 24
SATURATING_WORKERS = 16
MIN_COMMANDS = 10


def regions():
    """A shareable time-critical region of every requester that fills no
    SLC way, so that partial AXI writes go to the memory write queue with
    their strobes and later reads of the line meet them there."""
    return [RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                          way_mask=0)]


@cocotb.test()
async def test_latency_io(dut):
    """Every AXI port keeps 16 snoopable reads and writes outstanding, half
    of the writes partial, on lines that the clusters also read, upgrade
    and write back at a slower rate, and the engine cleans them one at a
    time. The AXI ports are in the host mask of a time-critical region, so
    they count as urgent contenders. Every requester stays within the bound
    of the lines it used, at the pins and in MAX_LATENCY."""
    env = await start(dut, regions=regions(), seed=56, watchdog=CYCLES + 40_000)
    env.track_model = False
    checker = LatencyChecker(env, write_queue_regions=(0,))
    await checker.program_bounds(env.model.regions)
    lines = [shared_line(2000 + index) for index in range(LINES)]
    env.watch_lines(lines)
    end = env.cycle + CYCLES
    clusters = [ClusterTraffic(env, cluster, lines, 560 + cluster, gap=(10, 60)) for cluster in range(4)]
    ports = [IoTraffic(env, port, lines, 565 + port, workers=SATURATING_WORKERS, snoop=True, partial=True,
                       shared=True) for port in range(4)]
    engine = EngineLoad(env, checker, lines, 569)
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + ports + [engine]]
    for task in tasks:
        await task
    env.log.info(f"cluster requests {[traffic.requests for traffic in clusters]}, "
                 f"AXI bursts {[traffic.done for traffic in ports]}, engine commands {engine.done}, "
                 f"DRAM {env.dram.reads_done} reads and {env.dram.writes_done} writes")
    checker.check(minimum=50)
    checker.check(minimum=MIN_COMMANDS, requesters=(MAINT_REQUESTER,))
    await checker.check_monitors()
    await final_image(env, rng=random.Random(env.seed))
