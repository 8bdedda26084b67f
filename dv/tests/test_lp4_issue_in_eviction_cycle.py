"""Pipeline model case LP-4: a read issued into the lookup pipeline as its line is evicted."""

import cocotb

from lib.eviction_race import sweep
from lib.steps import final_image, start

ANSWER_DELAYS = range(10, 23)
SEND_OFFSETS = (-6, -4)


@cocotb.test()
async def test_lp4_issue_in_eviction_cycle(dut):
    """X waits behind a back-invalidation of L0 and, once released, evicts
    L1 in its lookup. A read R of L1 is sent so that it enters the lookup
    pipeline about when X's lookup writes the filter, and the back-
    invalidation delay moves X's release over every phase of the 8-cycle
    slot in which R is admitted. The pins do not show the pipeline stages,
    so the test cannot tell which trial hit the cycle exactly. R must see
    the owner's dirty data, either from its own snoop before the eviction
    or at home after the back-invalidation."""
    env = await start(dut, seed=114, watchdog=200_000)
    await sweep(env, ANSWER_DELAYS, SEND_OFFSETS)
    await final_image(env)
