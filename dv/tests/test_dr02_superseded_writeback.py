"""Review finding DR-2: a superseded write-back."""

import cocotb

from lib.crossing import hold_write_back, release_held
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, State, tagged_line


@cocotb.test()
async def test_dr02_superseded_writeback(dut):
    """A write-back superseded by SnpUnique writes nothing and leaves the
    new owner in the filter."""
    env = await start(dut, seed=62, watchdog=30_000, before=lambda env: env.clusters[0].set_manual_credits(1, 1))
    line, blocker_line = shared_line(110), shared_line(111)
    env.watch_lines([line, blocker_line])
    v1, v2 = tagged_line(0x10, 1, line), tagged_line(0x11, 2, line)

    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=v1)
    blocker, write_back = await hold_write_back(env, 0, line, blocker_line)

    txn, outcome = await cluster_step(env, 1, Req.READ_UNIQUE, line, store=v2)
    expect_equal(env, "snoop of the writer", outcome.snoops, {0: Snp.UNIQUE})
    expect_equal(env, "new owner gets v1 dirty", (txn.data == v1, txn.state), (True, State.UD))

    await release_held(env, 0, blocker, write_back, blocker_line, line)

    # The stale write-back must not have cleared cluster 1 as owner
    txn, outcome = await cluster_step(env, 2, Req.READ_SHARED, line)
    expect_equal(env, "owner snooped", outcome.snoops, {1: Snp.SHARED})
    expect_equal(env, "reader gets v2", txn.data == v2, True)
    await final_image(env)
