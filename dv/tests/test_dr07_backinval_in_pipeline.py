"""Review finding DR-7: back-invalidation against the lookup pipeline."""

import random

import cocotb

from lib.setstress import run_set_stress, set_lines
from lib.steps import final_image, start

CYCLES = 14_000


@cocotb.test()
async def test_dr07_backinval_in_pipeline(dut):
    """Requests to lines of one overfull filter set, so that back-
    invalidations keep meeting transactions on their victim lines."""
    env = await start(dut, seed=67, watchdog=CYCLES + 40_000)
    env.track_model = False
    lines = set_lines(12)
    env.watch_lines(lines)
    traffic, back = await run_set_stress(env, 67, CYCLES, lines, workers=2, gap=(0, 4))
    if not back:
        env.fail("the filter set never overflowed")
    await final_image(env, rng=random.Random(67))
