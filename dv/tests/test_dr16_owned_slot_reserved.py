"""Review finding DR-16: owned slots use reserved entries."""

import random

import cocotb

from lib.steps import final_image, start
from test_latency_random import CLUSTER_BOUND, regions, run_latency

CYCLES = 10_000


@cocotb.test()
async def test_dr16_owned_slot_reserved(dut):
    """AXI ports backlogged on best-effort lines take the shared tracker
    entries in reclaimed slots, and a cluster is still admitted in its own
    slot."""
    env = await start(dut, regions=regions(), seed=76, watchdog=CYCLES + 40_000)
    env.track_model = False
    await run_latency(env, 76, CYCLES, io_workers=12, cluster_gap=(40, 160))
    worst = 0
    for agent in env.clusters:
        for opcode, values in agent.latencies.items():
            for latency in values:
                worst = max(worst, latency)
                if latency > CLUSTER_BOUND:
                    env.fail(f"{agent.name} {opcode.name} took {latency} cycles, bound {CLUSTER_BOUND}")
    env.report_latency()
    env.log.info(f"maximum cluster latency {worst} cycles, bound {CLUSTER_BOUND}")
    await final_image(env, sample=128, rng=random.Random(76))
