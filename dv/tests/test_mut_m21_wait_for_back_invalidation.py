"""Mutant m21: a new request waits for a back-invalidation of its line."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.setstress import set_lines
from lib.steps import final_image, start
from model.encodings import Req, tagged_line

OFFSETS = (0, 8, 16, 24, 32, 40, 48, 56)
SNOOP_DELAY = 21


def slow_back_invalidation(agent, snoop):
    if snoop.snoop_id & 1:
        return SnoopPlan(delay=SNOOP_DELAY, exact=True)
    return None


@cocotb.test()
async def test_mut_m21_wait_for_back_invalidation(dut):
    """Cluster 0 fills a filter set with eight dirty lines. Cluster 1 reads
    a ninth line of the set, which evicts the oldest, and cluster 2 reads
    that victim a little later, while the back-invalidation may still be
    out. Cluster 0 answers back-invalidations at the end of its contract.
    Each offset gets a set of its own, and every read must return the
    newest data."""
    env = await start(dut, seed=121, watchdog=80_000)
    env.track_model = False
    env.clusters[0].snoop_hooks = [slow_back_invalidation]

    for round_index, offset in enumerate(OFFSETS):
        lines = set_lines(9, base=40 + round_index)
        env.watch_lines(lines)
        for way, line in enumerate(lines[:8]):
            await env.clusters[0].run_request(Req.READ_UNIQUE, line,
                                              store=tagged_line(0x21, round_index * 8 + way, line))

        newcomer = env.clusters[1].request(Req.READ_SHARED, lines[8])
        await env.cycles(offset)
        reader = env.clusters[2].request(Req.READ_SHARED, lines[0])
        await newcomer.finished.wait()
        await reader.finished.wait()

    await final_image(env)
