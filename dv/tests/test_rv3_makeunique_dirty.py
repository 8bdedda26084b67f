"""Review finding RV-3: MakeUnique keeps dirty data."""

import cocotb

from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, State, tagged_line


@cocotb.test()
async def test_rv3_makeunique_dirty(dut):
    """Dirty data that comes back to a MakeUnique goes into the SLC, so a
    requester that never writes the line loses nothing."""
    env = await start(dut, seed=83, watchdog=30_000)
    for round_index in range(3):
        line = shared_line(170 + round_index)
        env.watch_lines([line])
        owner, requester, reader = round_index % 4, (round_index + 1) % 4, (round_index + 2) % 4
        v1 = tagged_line(0x20 + owner, 1, line)
        await cluster_step(env, owner, Req.READ_UNIQUE, line, store=v1)
        if round_index == 2:
            # owner in SD with the requester sharing
            await cluster_step(env, requester, Req.READ_SHARED, line)

        txn, outcome = await cluster_step(env, requester, Req.MAKE_UNIQUE, line)
        expect_equal(env, "MakeUnique", (txn.state, outcome.snoops), (State.UCE, {owner: Snp.CLEAN_INVALID}))
        if round_index == 1:
            v2 = tagged_line(0x20 + requester, 2, line)
            env.clusters[requester].store(line, v2)
            expected = v2
        else:
            env.clusters[requester].silent_evict(line)
            expected = v1
        txn, _ = await cluster_step(env, reader, Req.READ_SHARED, line)
        expect_equal(env, "value after MakeUnique", txn.data == expected, True)
    await final_image(env)
