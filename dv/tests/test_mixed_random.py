"""Random cluster and IO-coherent traffic on the same lines."""

import random

import cocotb

from lib.steps import final_image, shared_line, start
from lib.traffic import ClusterTraffic, IoTraffic

CYCLES = 12_000


@cocotb.test()
async def test_mixed_random(dut):
    """The four clusters and the four AXI ports work on one set of shared
    lines. AXI reads and writes are snoopable, and half of the writes are
    partial, so they snoop owners, invalidate copies and merge with dirty
    data while the clusters read, upgrade, store and write back."""
    env = await start(dut, seed=89, watchdog=CYCLES + 40_000)
    env.track_model = False
    lines = [shared_line(500 + index) for index in range(12)]
    env.watch_lines(lines)
    end = env.cycle + CYCLES
    clusters = [ClusterTraffic(env, cluster, lines, 890 + cluster, workers=2, gap=(0, 12)) for cluster in range(4)]
    ports = [IoTraffic(env, port, lines, 895 + port, workers=3, write_share=0.5, snoop=True, partial=True,
                       shared=True) for port in range(4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + ports]
    for task in tasks:
        await task
    env.log.info(f"cluster requests {[traffic.requests for traffic in clusters]}, "
                 f"AXI bursts {[traffic.done for traffic in ports]}, "
                 f"{env.scoreboard.writes} writes and {env.scoreboard.reads} checked reads")
    if min(traffic.requests for traffic in clusters) < 50 or min(traffic.done for traffic in ports) < 50:
        env.fail("too little traffic")
    await final_image(env, rng=random.Random(env.seed))
