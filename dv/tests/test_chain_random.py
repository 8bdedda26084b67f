"""Random long same-line chains on a few lines of one filter set."""

import random

import cocotb

from lib.chain_cases import expect_no_timeouts, normal_timing, sometimes_late
from lib.latency import EngineLoad, LatencyChecker
from lib.setstress import back_invalidation_rounds, set_lines
from lib.steps import final_image, start
from lib.traffic import ClusterTraffic, IoTraffic
from model.maint_model import MaintOp

CYCLES = 12_000
LINES = 10
IO_PORT = 0
EDGE_SHARE = 0.5
LONG_CHAIN = 4


@cocotb.test()
async def test_chain_random(dut):
    """The four clusters (two requests in flight each), AXI port 0 with
    snoopable reads and writes and the engine's cleans work on ten lines
    of one filter set, so chains grow long and the filter keeps evicting.
    Half of the snoops are answered late in the contract. Every read is
    checked by the scoreboard, and so is the final image."""
    env = await start(dut, seed=230, watchdog=CYCLES + 60_000)
    env.track_model = False
    rng = random.Random(env.seed)
    lines = set_lines(LINES, base=200)
    env.watch_lines(lines)

    late = sometimes_late(lines, EDGE_SHARE, rng)
    for agent in env.clusters:
        agent.snoop_hooks = [late]

    spans = {}

    def answered(cluster, txn):
        if txn.err:
            env.fail(f"cluster {cluster} {txn.opcode.name} of {txn.line:#x} answered {txn.err.name}")
        spans.setdefault(txn.line, []).append((txn.issue_cycle, txn.end_cycle))
    env.response_listeners.append(answered)

    checker = LatencyChecker(env)
    end = env.cycle + CYCLES
    clusters = [ClusterTraffic(env, cluster, lines, env.seed * 10 + cluster, workers=2, gap=(0, 6))
                for cluster in range(4)]
    io = IoTraffic(env, IO_PORT, lines, env.seed + 77, workers=2, write_share=0.4, snoop=True, shared=True)
    engine = EngineLoad(env, checker, lines, env.seed + 99, ops=(MaintOp.CLEAN_POC, MaintOp.CLEAN_INVALID),
                        gap=(0, 40))
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + [io, engine]]
    for task in tasks:
        await task
    normal_timing(env)

    # Chains and back-invalidations that the run reached
    longest = 0
    for line, items in spans.items():
        for issue, _ in items:
            longest = max(longest, sum(1 for start, finish in items if start <= issue <= finish))
    back = [(cluster, snoop) for cluster, snoop in env.snoops if snoop.snoop_id & 1]
    rounds = back_invalidation_rounds(back)
    env.log.info(f"{sum(agent.requests for agent in clusters)} cluster requests, {io.done} AXI accesses, "
                 f"{engine.done} engine commands, {len(rounds)} back-invalidation rounds, at most {longest} "
                 f"cluster transactions on one line at once")
    if longest < LONG_CHAIN:
        env.fail(f"no chain of {LONG_CHAIN} cluster transactions on one line was reached (longest {longest})")
    if not rounds:
        env.fail("the filter set never overflowed")
    if not io.done or not engine.done:
        env.fail(f"AXI port {IO_PORT} finished {io.done} accesses and the engine {engine.done} commands")
    checker.check(minimum=1, requesters=range(5))
    await expect_no_timeouts(env)
    await final_image(env, rng=random.Random(env.seed))
