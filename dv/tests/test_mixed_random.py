"""Random cluster and IO-coherent traffic on the same lines."""

import random

import cocotb

from lib.latency import LatencyChecker
from lib.steps import best_effort_line, final_image, shared_line, start
from lib.traffic import ClusterTraffic, IoTraffic

CYCLES = 12_000
SHARED_WORKERS = 6
# With these on best-effort lines every AXI port keeps 16 transactions outstanding
SATURATING_WORKERS = 16 - SHARED_WORKERS


@cocotb.test()
async def test_mixed_random(dut):
    """The four clusters and the four AXI ports work on one set of shared
    lines. AXI reads and writes are snoopable, and half of the writes are
    partial, so they snoop owners, invalidate copies and merge with dirty
    data while the clusters read, upgrade, store and write back."""
    env = await start(dut, seed=89, watchdog=CYCLES + 40_000)
    env.track_model = False
    checker = LatencyChecker(env, write_queue_regions=(0,))
    await checker.program_bounds(env.model.regions)
    lines = [shared_line(500 + index) for index in range(12)]
    env.watch_lines(lines)
    end = env.cycle + CYCLES
    clusters = [ClusterTraffic(env, cluster, lines, 890 + cluster, workers=2, gap=(0, 12)) for cluster in range(4)]
    ports = [IoTraffic(env, port, lines, 895 + port, workers=SHARED_WORKERS, write_share=0.5, snoop=True,
                       partial=True, shared=True) for port in range(4)]
    background = [IoTraffic(env, port, [best_effort_line(256 * port + index) for index in range(48)], 885 + port,
                            workers=SATURATING_WORKERS) for port in range(4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + ports + background]
    for task in tasks:
        await task
    env.log.info(f"cluster requests {[traffic.requests for traffic in clusters]}, "
                 f"AXI bursts {[traffic.done for traffic in ports]}, "
                 f"{env.scoreboard.writes} writes and {env.scoreboard.reads} checked reads")
    if min(traffic.requests for traffic in clusters) < 50 or min(traffic.done for traffic in ports) < 50:
        env.fail("too little traffic")
    checker.check(minimum=50)
    await checker.check_monitors()
    await final_image(env, rng=random.Random(env.seed))
