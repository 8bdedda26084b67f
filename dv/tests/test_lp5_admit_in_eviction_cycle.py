"""Pipeline model case LP-5: a read admitted as its line is evicted."""

import cocotb

from lib.eviction_race import sweep
from lib.steps import final_image, start

ANSWER_DELAYS = range(10, 23)
SEND_OFFSETS = (-2, 0, 2)


@cocotb.test()
async def test_lp5_admit_in_eviction_cycle(dut):
    """As the LP-4 test, with R sent a few cycles later, so that its
    admission rather than its issue falls near the cycle X's lookup evicts
    L1. The admission compare must then see the new back-invalidation, and
    R must see the owner's dirty data. Which trial hit the cycle exactly is
    not visible at the pins."""
    env = await start(dut, seed=115, watchdog=200_000)
    await sweep(env, ANSWER_DELAYS, SEND_OFFSETS)
    await final_image(env)
