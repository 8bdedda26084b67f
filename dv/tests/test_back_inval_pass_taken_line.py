"""A back-invalidation without dirty data passes on the line it took from the entry ahead."""

import cocotb

from lib.back_inval_pass import PHASES, behind_back_invalidation, expect_initial, run_chain, start_no_fill
from lib.chain_cases import expect_no_timeouts
from lib.steps import final_image
from model.encodings import Req


@cocotb.test()
async def test_back_inval_pass_taken_line(dut):
    """Cluster 0 reads the eight lines of a filter set and drops V silently.
    Cluster 1 reads V, snoops cluster 0 for nothing and reads DRAM. Cluster 2
    then evicts V from the filter, and cluster 3 reads V. Where the back-
    invalidation lands between the two reads of V, its round finds no dirty
    data, so it passes on cluster 1's line and cluster 3 reads nothing. In
    every admission order the chain reads V from DRAM exactly once, also
    when that read fails and the error is passed on."""
    env, reads = await start_no_fill(dut, seed=601)
    passed_through = 0
    for number, phase in enumerate(PHASES):
        victim, ahead, reader, counts, back = await run_chain(
            env, reads, 300 + number, phase, Req.READ_SHARED, None, dirty_fill=False)
        what = f"phase {phase}"
        expect_initial(env, f"{what}: cluster 1", ahead, victim)
        expect_initial(env, f"{what}: cluster 3", reader, victim)
        counts.check(what, 1)
        if behind_back_invalidation(reader, back) and back.cycle > ahead.compack_cycle:
            passed_through += 1
        env.log.info(f"{what}: back-invalidation {back.cycle if back else None}, "
                     f"cluster 1 CompAck {ahead.compack_cycle}, cluster 3 end {reader.end_cycle}")
    if passed_through == 0:
        env.fail("no trial put the back-invalidation between the two reads of V")
    env.log.info(f"{passed_through} of {len(PHASES)} trials passed V through a back-invalidation")

    # The same with every DRAM read of V failing: the error passes through
    # the back-invalidation as a poisoned line, so cluster 3 answers ErrData
    # without reading DRAM again
    poisoned_through = 0
    for number, phase in enumerate(PHASES):
        victim, ahead, reader, counts, back = await run_chain(
            env, reads, 340 + number, phase, Req.READ_SHARED, None, dirty_fill=False, read_error=True)
        counts.check(f"phase {phase} with a DRAM read error", 1)
        if behind_back_invalidation(reader, back) and back.cycle > (ahead.compack_cycle or ahead.end_cycle):
            poisoned_through += 1
    if poisoned_through == 0:
        env.fail("no trial passed a poisoned line through a back-invalidation")
    env.log.info(f"{poisoned_through} of {len(PHASES)} trials passed the error through a back-invalidation")
    await expect_no_timeouts(env, dram_read_error=True)
    await final_image(env)
