"""A best-effort back-invalidation that a time-critical read waits behind takes the read's class and age."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.latency import LatencyChecker
from lib.setstress import FILTER_SETS
from lib.steps import best_effort_line, final_image, shared_line, start
from model.encodings import Req, tagged_line

OFFSETS = (0, 4, 8, 12, 16, 24)
SNOOP_DELAY = 21
SET_BASE = 60


def slow_back_invalidation(agent, snoop):
    if snoop.snoop_id & 1:
        return SnoopPlan(delay=SNOOP_DELAY, exact=True)
    return None


@cocotb.test()
async def test_inherited_class(dut):
    """Cluster 0 fills a filter set with eight dirty lines of the
    time-critical region. Cluster 1 reads a line of the best-effort region
    in the same set, which evicts the oldest, so a best-effort entry starts
    the back-invalidation. Cluster 2 then reads the victim, a time-critical
    read that waits behind the back-invalidation and gives it its class and
    age. Cluster 0 answers back-invalidations near the end of its contract.
    Every read returns the newest data and stays within its bound."""
    env = await start(dut, seed=481, watchdog=80_000)
    env.track_model = False
    env.clusters[0].snoop_hooks = [slow_back_invalidation]
    checker = LatencyChecker(env)

    for round_index, offset in enumerate(OFFSETS):
        set_index = SET_BASE + round_index
        lines = [shared_line(set_index + FILTER_SETS * way) for way in range(8)]
        newcomer_line = best_effort_line(set_index + FILTER_SETS * 8)
        env.watch_lines(lines + [newcomer_line])
        for way, line in enumerate(lines):
            await env.clusters[0].run_request(Req.READ_UNIQUE, line,
                                              store=tagged_line(0x48, round_index * 8 + way, line))

        newcomer = env.clusters[1].request(Req.READ_SHARED, newcomer_line)
        await env.cycles(offset)
        reader = env.clusters[2].request(Req.READ_SHARED, lines[0])
        await newcomer.finished.wait()
        await reader.finished.wait()
        for txn in (newcomer, reader):
            if txn.err:
                env.fail(f"round {round_index}: {txn.opcode.name} of {txn.line:#x} answered {txn.err.name}")

    checker.check(minimum=1, requesters=(1, 2))
    await final_image(env)
