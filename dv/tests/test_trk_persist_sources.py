"""Tracker review: clean to physical storage of a line dirty in only one place."""

import cocotb

from lib.registers import LOCKED_WAYS
from lib.steps import best_effort_line, cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, State, tagged_line

ALL_WAYS = 0xFF


def writes_of(env, line, since):
    return [item for item in env.dram.write_log if item[1] == line][since:]


async def persist(env, cluster, line, newest, snoops):
    """Clean the line to physical storage and check that exactly one DRAM
    write carries the newest data and that the response follows its write
    response."""
    before = len(writes_of(env, line, 0))
    txn, outcome = await cluster_step(env, cluster, Req.CLEAN_PHYSICAL, line)
    expect_equal(env, f"snoops of the clean of {line:#x}", outcome.snoops, snoops)
    logged = writes_of(env, line, before)
    expect_equal(env, f"DRAM writes of {line:#x}", [item[2] == newest for item in logged], [True])
    answered = [cycle for cycle, written in env.dram.response_log if written == line and cycle >= logged[0][0]]
    if not answered or txn.end_cycle <= answered[0]:
        env.fail(f"clean to physical storage of {line:#x} answered before its DRAM write response")


@cocotb.test()
async def test_trk_persist_sources(dut):
    """The SLC way of a clean to physical storage is marked clean at its
    lookup, so the line must reach DRAM from the SLC alone, and from the
    cluster alone when the SLC has no copy."""
    env = await start(dut, seed=95, watchdog=40_000)

    # Dirty in the SLC only: a write-back left it there
    line = shared_line(300)
    env.watch_lines([line])
    value = tagged_line(0x30, 1, line)
    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=value)
    await cluster_step(env, 0, Req.WRITE_BACK_FULL, line)
    await persist(env, 1, line, value, {})
    txn, _ = await cluster_step(env, 2, Req.READ_SHARED, line)
    expect_equal(env, "read after the clean", txn.data == value, True)

    # Dirty in a cluster only: best-effort fills find every way locked
    await env.regs.write(LOCKED_WAYS, ALL_WAYS)
    env.model.locked_ways = ALL_WAYS
    line = best_effort_line(301)
    env.watch_lines([line])
    value = tagged_line(0x30, 2, line)
    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=value)
    await persist(env, 1, line, value, {0: Snp.CLEAN_INVALID})
    expect_equal(env, "owner after the clean", env.clusters[0].state(line), State.I)
    txn, _ = await cluster_step(env, 2, Req.READ_SHARED, line)
    expect_equal(env, "read after the clean", txn.data == value, True)

    await final_image(env)
