"""Mutant m25: the dirty data of a back-invalidation is written while its entry runs."""

import cocotb

from lib.setstress import set_lines
from lib.steps import cluster_step, final_image, start
from model.encodings import Req, tagged_line


@cocotb.test()
async def test_mut_m25_dirty_back_invalidation(dut):
    """Cluster 0 writes eight lines of one filter set, which the SLC holds
    too. Cluster 1 takes a ninth line with MakeUnique, which leaves the SLC
    alone and back-invalidates a dirty copy whose line the SLC still holds.
    Cluster 2 then reads every line of the set and gets the data cluster 0
    wrote."""
    env = await start(dut, seed=125, watchdog=30_000)
    lines = set_lines(9, base=70)
    env.watch_lines(lines)

    for index, line in enumerate(lines[:8]):
        await cluster_step(env, 0, Req.READ_UNIQUE, line, store=tagged_line(0x25, index, line))
    await cluster_step(env, 1, Req.MAKE_UNIQUE, lines[8], store=tagged_line(0x25, 8, lines[8]))
    back = [snoop for _, snoop in env.snoops if snoop.snoop_id & 1]
    if not back:
        env.fail("the filter set did not overflow")
    for line in lines[:8]:
        await cluster_step(env, 2, Req.READ_SHARED, line)
    await final_image(env)
