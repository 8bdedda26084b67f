"""Mutant m14: the memory write queue is empty after reset."""

import cocotb

from lib.registers import ALL_REQUESTERS, RegionSetting
from lib.steps import cluster_step, final_image, io_read_step, standard_regions, start
from model.encodings import Req

LOW_BASE = 0x0000_0000
LOW_LIMIT = 0x0000_0FFF


@cocotb.test()
async def test_mut_m14_write_queue_reset(dut):
    """The first accesses after reset read line 0, whose address equals the
    reset value of every write queue slot. Each read must go to DRAM and
    complete with the initial data."""
    regions = standard_regions() + [RegionSetting(5, LOW_BASE, LOW_LIMIT, ALL_REQUESTERS)]
    env = await start(dut, regions=regions, seed=114, watchdog=20_000)
    await cluster_step(env, 0, Req.READ_SHARED, 0)
    await io_read_step(env, 1, LOW_BASE + 0x40, 64, snoop=False)
    await final_image(env)
