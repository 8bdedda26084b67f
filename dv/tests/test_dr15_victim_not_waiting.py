"""Review finding DR-15: filter victims never have waiters."""

import random

import cocotb

from lib.bounds import line_bound, reset_table
from lib.registers import CLUSTERS, RegionSetting
from lib.setstress import back_invalidation_rounds, run_set_stress, set_lines
from lib.steps import SHARED_BASE, SHARED_LIMIT, final_image, start

MAINTENANCE = 1 << 8
CYCLES = 14_000


@cocotb.test()
async def test_dr15_victim_not_waiting(dut):
    """A line with a waiting transaction is never the filter's victim,
    so every transaction meets at most one back-invalidation and keeps its
    bound."""
    regions = [RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | MAINTENANCE, shareable=True,
                             time_critical=True)]
    cluster_bound = line_bound(0, regions[0], reset_table(), regions)
    env = await start(dut, regions=regions, seed=75, watchdog=CYCLES + 40_000)
    env.track_model = False
    lines = set_lines(10)
    env.watch_lines(lines)
    answered = []
    env.response_listeners.append(lambda cluster, txn: answered.append((cluster, txn)))
    traffic, back = await run_set_stress(env, 75, CYCLES, lines, workers=1, gap=(0, 2))
    if not back:
        env.fail("the filter set never overflowed")

    # Back-invalidations of a line while one transaction on it waited
    rounds = back_invalidation_rounds(back)
    for cluster, txn in answered:
        hits = [first for line, first in rounds if line == txn.line and txn.complete_cycle <= first <= txn.end_cycle]
        if len(hits) > 1:
            env.fail(f"cluster {cluster} {txn.opcode.name} of {txn.line:#x} met {len(hits)} back-invalidations "
                     f"(cycles {hits}) between {txn.complete_cycle} and {txn.end_cycle}")
    worst = 0
    for agent in env.clusters:
        for opcode, values in agent.latencies.items():
            for latency in values:
                worst = max(worst, latency)
                if latency > cluster_bound:
                    env.fail(f"{agent.name} {opcode.name} took {latency} cycles, bound {cluster_bound}")
    env.log.info(f"maximum cluster latency {worst} cycles, bound {cluster_bound}")
    await final_image(env, rng=random.Random(75))
