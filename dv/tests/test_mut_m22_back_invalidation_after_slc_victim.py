"""Mutant m22: a back-invalidation stops waiting once the SLC victims it waits for are gone."""

import cocotb

from lib.setstress import set_lines
from lib.steps import cluster_step, final_image, io_write_step, start
from model.encodings import LINE_BYTES, Req, address_of


def pattern(seed, length):
    return bytes((seed * 29 + index * 13) & 0xFF for index in range(length))


@cocotb.test()
async def test_mut_m22_back_invalidation_after_slc_victim(dut):
    """An AXI port writes nine full lines of one SLC set, so the last write
    evicts a dirty SLC line to DRAM. Cluster 0 then reads nine lines of a
    filter set, so the last read back-invalidates one of its copies. The
    back-invalidation must complete although an SLC victim was written
    back before it."""
    env = await start(dut, seed=122, watchdog=30_000)
    written = set_lines(9, base=60)
    read = set_lines(9, base=61)
    env.watch_lines(written + read)

    for index, line in enumerate(written):
        await io_write_step(env, 0, address_of(line), pattern(index, LINE_BYTES))
    for line in read:
        await cluster_step(env, 0, Req.READ_SHARED, line)
    back = [snoop for _, snoop in env.snoops if snoop.snoop_id & 1]
    if not back:
        env.fail("the filter set did not overflow")
    await final_image(env)
