"""Review finding RV-2: clean operations and the filter's presence bits."""

import cocotb

from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, State, tagged_line


@cocotb.test()
async def test_rv2_clean_presence(dut):
    """Each clean operation comes from I or SC. The owner, when it is not
    the requester, is invalidated and loses its presence bit, so a later
    store from it is snooped again after it gains the line back."""
    env = await start(dut, seed=82, watchdog=30_000)
    line = shared_line(210)
    env.watch_lines([line])

    # CleanShared from I cleans the dirty owner out
    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=tagged_line(0x20, 1, line))
    txn, outcome = await cluster_step(env, 1, Req.CLEAN_SHARED, line)
    expect_equal(env, "CleanShared", (txn.state, outcome.snoops), (State.I, {0: Snp.CLEAN_INVALID}))
    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=tagged_line(0x20, 2, line))
    txn, outcome = await cluster_step(env, 2, Req.READ_SHARED, line)
    expect_equal(env, "owner snooped again", outcome.snoops, {0: Snp.SHARED})

    # From SC the requester keeps its copy, and the SD owner goes
    txn, outcome = await cluster_step(env, 2, Req.CLEAN_OUTER, line)
    expect_equal(env, "requester keeps SC", env.clusters[2].state(line), State.SC)
    txn, outcome = await cluster_step(env, 3, Req.READ_SHARED, line)
    expect_equal(env, "no owner after the clean", outcome.snoops, {})

    # CleanInvalid from I takes every copy and keeps the data
    env.clusters[3].silent_evict(line)
    await cluster_step(env, 3, Req.CLEAN_INVALID, line)
    expect_equal(env, "copies after CleanInvalid", env.cluster_states(line), [State.I] * 4)
    txn, outcome = await cluster_step(env, 1, Req.READ_SHARED, line)
    expect_equal(env, "reader after CleanInvalid", (txn.state, outcome.snoops), (State.UC, {}))

    # MakeInvalid drops dirty data, so the line goes back to the SLC value
    env.clusters[1].silent_evict(line)
    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=tagged_line(0x20, 3, line))
    await cluster_step(env, 3, Req.MAKE_INVALID, line)
    env.scoreboard.write("cluster3", line, env.model.poc_line(line))
    txn, outcome = await cluster_step(env, 2, Req.READ_SHARED, line)
    expect_equal(env, "value after MakeInvalid", txn.data == tagged_line(0x20, 2, line), True)
    await final_image(env)
