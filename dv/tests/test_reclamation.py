"""Slot reclamation with lightly loaded clusters and backlogged AXI ports."""

import cocotb

from lib.steps import best_effort_line, shared_line, start
from lib.traffic import ClusterTraffic, IoTraffic
from test_latency_random import CLUSTER_BOUND, regions

FRAME = 256
WARMUP_FRAMES = 4
FRAMES = 24
AXI_OWNED_SLOTS = 15
OTHER_SLOTS = 32 - AXI_OWNED_SLOTS
TARGET = 0.90


@cocotb.test()
async def test_reclamation(dut):
    """Each cluster sends about one request a frame, a quarter of its four
    slots, and every AXI port keeps bursts queued. At least 90% of the
    slots their owners leave idle must carry best-effort work."""
    env = await start(dut, regions=regions(), seed=99, watchdog=(WARMUP_FRAMES + FRAMES + 40) * FRAME)
    env.track_model = False
    lines = [shared_line(index) for index in range(32)]
    clusters = [ClusterTraffic(env, cluster, lines, 990 + cluster, gap=(FRAME - 60, FRAME - 20))
                for cluster in range(4)]
    ports = [IoTraffic(env, port, [best_effort_line(256 * port + index) for index in range(32)], 995 + port,
                       workers=12, write_share=0.5) for port in range(4)]
    end = env.cycle + (WARMUP_FRAMES + FRAMES) * FRAME
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + ports]

    await env.cycles(WARMUP_FRAMES * FRAME)
    cluster_before = sum(traffic.requests for traffic in clusters)
    axi_before = sum(len(port.latencies) for port in env.ports)
    await env.cycles(FRAMES * FRAME)
    cluster_done = sum(traffic.requests for traffic in clusters) - cluster_before
    axi_done = sum(len(port.latencies) for port in env.ports) - axi_before
    for task in tasks:
        await task

    idle = OTHER_SLOTS * FRAMES - cluster_done
    reclaimed = axi_done - AXI_OWNED_SLOTS * FRAMES
    share = reclaimed / idle
    env.log.info(f"{FRAMES} frames: {cluster_done} cluster and {axi_done} AXI transactions, "
                 f"{reclaimed} of {idle} idle slots carried best-effort work ({100 * share:.1f}%)")
    worst = max((value for agent in env.clusters for values in agent.latencies.values() for value in values),
                default=0)
    if worst > CLUSTER_BOUND:
        env.fail(f"cluster latency {worst} over its bound of {CLUSTER_BOUND}")
    if share < TARGET:
        env.fail(f"only {100 * share:.1f}% of idle slots reclaimed, target {100 * TARGET:.0f}%")
    await env.quiesce()
    env.finish()
