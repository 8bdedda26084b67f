"""Latency of the engine's line operations, and of the clusters while the engine runs."""

import random

import cocotb

from lib.maint import DONE, ENGINE_BOUND, Maintenance, by_address
from lib.steps import expect_equal, final_image, shared_line, start
from model.maint_model import MaintOp
from test_latency_random import CLUSTER_BOUND, SHARED_LINES, check_bounds, regions, run_latency

TRAFFIC_CYCLES = 16_000
MIN_COMMANDS = 20


async def engine_loop(env, maint, rng, until, durations):
    """One-line commands on the clusters' lines, back to back with random
    gaps. A one-line command lasts from the write of start to the rise of
    irq_o, which holds the whole line operation, so its length bounds the
    operation's latency from above."""
    while env.cycle < until:
        line = shared_line(rng.randrange(SHARED_LINES))
        op = rng.choice((MaintOp.CLEAN_POC, MaintOp.CLEAN_INVALID))
        await maint.start(by_address(op, line, line))
        cycles = await maint.wait_done(limit=4 * ENGINE_BOUND)
        expect_equal(env, f"{op.name} of {line:#x}: status", await maint.status(), DONE)
        durations.append((cycles, op, line))
        await env.cycles(rng.randint(0, 300))


@cocotb.test()
async def test_maint_latency(dut):
    """Clusters on a time-critical region of the four clusters and the
    engine, AXI ports saturating best-effort lines, and the engine cleaning
    the clusters' lines one at a time. Every engine command must end within
    the engine's bound, and every cluster transaction within the cluster
    bound, which already counts one maintenance line operation."""
    env = await start(dut, regions=regions(), seed=75, watchdog=TRAFFIC_CYCLES + 40_000)
    env.track_model = False
    rng = random.Random(env.seed)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    durations = []
    engine = cocotb.start_soon(engine_loop(env, maint, rng, env.cycle + TRAFFIC_CYCLES, durations))
    clusters, ports = await run_latency(env, 75, TRAFFIC_CYCLES)
    await engine

    worst = check_bounds(env, CLUSTER_BOUND)
    for name in sorted(worst):
        env.log.info(f"{name}: maximum {worst[name]} cycles, bound {CLUSTER_BOUND}")
    longest = max(durations)
    env.log.info(f"engine: {len(durations)} one-line commands, longest {longest[0]} cycles "
                 f"({longest[1].name} of {longest[2]:#x}), bound {ENGINE_BOUND}")
    over = [item for item in durations if item[0] > ENGINE_BOUND]
    if over:
        cycles, op, line = over[0]
        env.fail(f"{len(over)} engine commands over the bound of {ENGINE_BOUND}, first {op.name} of {line:#x} "
                 f"in {cycles} cycles")
    if len(durations) < MIN_COMMANDS:
        env.fail(f"only {len(durations)} engine commands measured")
    if any(traffic.requests < 50 for traffic in clusters) or any(traffic.done < 50 for traffic in ports):
        env.fail("too little traffic beside the engine")
    await final_image(env, sample=256, rng=rng)
