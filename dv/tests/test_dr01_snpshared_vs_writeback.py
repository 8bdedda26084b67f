"""Review finding DR-1: SnpShared against a buffered write-back."""

import cocotb

from lib.crossing import hold_write_back, release_held
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, State, tagged_line


@cocotb.test()
async def test_dr01_snpshared_vs_writeback(dut):
    """A SnpShared that meets a buffered write-back takes a copy and the
    write-back still writes the SLC."""
    env = await start(dut, seed=61, watchdog=30_000, before=lambda env: env.clusters[0].set_manual_credits(1, 1))
    line, blocker_line = shared_line(100), shared_line(101)
    env.watch_lines([line, blocker_line])
    v1 = tagged_line(0x10, 1, line)

    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=v1)
    blocker, write_back = await hold_write_back(env, 0, line, blocker_line)

    # The reader's snoop finds cluster 0 without the line and its port copies v1
    txn, outcome = await cluster_step(env, 1, Req.READ_SHARED, line)
    expect_equal(env, "snoop of the owner", outcome.snoops, {0: Snp.SHARED})
    expect_equal(env, "reader gets v1", (txn.data == v1, txn.state), (True, State.SC))

    await release_held(env, 0, blocker, write_back, blocker_line, line)

    # v1 reached the SLC: the next reader gets it with no owner to snoop
    txn, outcome = await cluster_step(env, 2, Req.READ_SHARED, line)
    expect_equal(env, "reader after the write-back", (txn.data == v1, outcome.snoops), (True, {}))
    await final_image(env)
