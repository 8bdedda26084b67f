"""Each cluster request class of this release, alone, against the reference model."""

import cocotb

from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, State, tagged_line

WATCHDOG = 30_000


def value(cluster, sequence, line):
    return tagged_line(0x10 + cluster, sequence, line)


@cocotb.test()
async def test_read_shared(dut):
    env = await start(dut, seed=11, watchdog=WATCHDOG)
    line = shared_line(0)
    env.watch_lines([line])

    # First reader gets UC and becomes owner, later readers SC
    txn, _ = await cluster_step(env, 0, Req.READ_SHARED, line)
    expect_equal(env, "first reader", txn.state, State.UC)
    txn, _ = await cluster_step(env, 1, Req.READ_SHARED, line)
    expect_equal(env, "second reader", txn.state, State.SC)
    await cluster_step(env, 2, Req.READ_SHARED, line)

    # The owner dropped its copy silently and is still snooped
    env.clusters[0].silent_evict(line)
    await cluster_step(env, 3, Req.READ_SHARED, line)

    # Reading a dirty line leaves the writer in SD
    dirty = shared_line(1)
    await cluster_step(env, 1, Req.READ_UNIQUE, dirty, store=value(1, 1, dirty))
    txn, outcome = await cluster_step(env, 2, Req.READ_SHARED, dirty)
    expect_equal(env, "writer after SnpShared", env.clusters[1].state(dirty), State.SD)
    expect_equal(env, "snoops", outcome.snoops, {1: Snp.SHARED})

    await final_image(env)


@cocotb.test()
async def test_read_unique(dut):
    env = await start(dut, seed=12, watchdog=WATCHDOG)
    line = shared_line(2)
    env.watch_lines([line])

    await cluster_step(env, 0, Req.READ_SHARED, line)
    await cluster_step(env, 1, Req.READ_SHARED, line)
    txn, outcome = await cluster_step(env, 2, Req.READ_UNIQUE, line, store=value(2, 1, line))
    expect_equal(env, "unique from sharers", txn.state, State.UC)

    # Dirty data passes to the next writer, which gets UD
    txn, outcome = await cluster_step(env, 3, Req.READ_UNIQUE, line, store=value(3, 1, line))
    expect_equal(env, "unique from a dirty owner", txn.state, State.UD)
    expect_equal(env, "snoops", outcome.snoops, {2: Snp.UNIQUE})

    # An SC reader upgrades by ReadUnique as well
    await cluster_step(env, 0, Req.READ_SHARED, line)
    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=value(0, 2, line))

    await final_image(env)


@cocotb.test()
async def test_clean_unique(dut):
    env = await start(dut, seed=13, watchdog=WATCHDOG)
    line = shared_line(4)
    env.watch_lines([line])

    # The recorded owner gets UD, another sharer UC
    await cluster_step(env, 0, Req.READ_SHARED, line)
    await cluster_step(env, 1, Req.READ_SHARED, line)
    txn, outcome = await cluster_step(env, 1, Req.CLEAN_UNIQUE, line, store=value(1, 1, line))
    expect_equal(env, "sharer upgrade", txn.state, State.UC)
    expect_equal(env, "snoops", outcome.snoops, {0: Snp.CLEAN_INVALID})

    # SD owner upgrades, and a plain sharer's upgrade pushes SD data to the SLC
    await cluster_step(env, 2, Req.READ_SHARED, line)
    txn, _ = await cluster_step(env, 1, Req.CLEAN_UNIQUE, line, store=value(1, 2, line))
    expect_equal(env, "SD owner upgrade", txn.state, State.UD)
    await cluster_step(env, 2, Req.READ_SHARED, line)
    await cluster_step(env, 3, Req.READ_SHARED, line)
    txn, outcome = await cluster_step(env, 3, Req.CLEAN_UNIQUE, line, store=value(3, 1, line))
    expect_equal(env, "snoops", outcome.snoops, {1: Snp.CLEAN_INVALID, 2: Snp.CLEAN_INVALID})
    await cluster_step(env, 0, Req.READ_SHARED, line)

    await final_image(env)


@cocotb.test()
async def test_clean_unique_lost_copy(dut):
    """Cluster 1 sends CleanUnique while it holds SC but has no data credit
    at the home, so the request waits. Cluster 2's ReadUnique invalidates
    it meanwhile, and the CleanUnique must be answered with data."""
    def before(env):
        env.clusters[1].set_manual_credits(2, 1)

    env = await start(dut, seed=14, watchdog=WATCHDOG, before=before)
    line = shared_line(6)
    env.watch_lines([line])
    requester = env.clusters[1]

    await cluster_step(env, 0, Req.READ_SHARED, line)
    await cluster_step(env, 1, Req.READ_SHARED, line)
    clean = requester.request(Req.CLEAN_UNIQUE, line)
    await env.cycles(80)
    if clean.answered.is_set():
        env.fail("CleanUnique was answered without a data credit at the home")

    await cluster_step(env, 2, Req.READ_UNIQUE, line, store=value(2, 1, line))
    expect_equal(env, "sharer after SnpUnique", requester.state(line), State.I)

    requester.give_credits(data=1)
    await clean.finished.wait()
    outcome = env.model.cluster_request(1, Req.CLEAN_UNIQUE, line)
    expect_equal(env, "lost copy answered with data", clean.with_data, True)
    expect_equal(env, "lost copy state", clean.state, outcome.state)
    expect_equal(env, "lost copy data", clean.data, value(2, 1, line))
    requester.store(line, value(1, 1, line))

    await final_image(env)


@cocotb.test()
async def test_make_unique(dut):
    env = await start(dut, seed=15, watchdog=WATCHDOG)
    line = shared_line(8)
    env.watch_lines([line])

    await cluster_step(env, 0, Req.READ_SHARED, line)
    txn, _ = await cluster_step(env, 1, Req.MAKE_UNIQUE, line)
    expect_equal(env, "MakeUnique grant", txn.state, State.UCE)
    expect_equal(env, "MakeUnique is dataless", txn.with_data, False)
    env.clusters[1].store(line, value(1, 1, line))

    # From SC, with a dirty owner elsewhere
    await cluster_step(env, 2, Req.READ_SHARED, line)
    txn, outcome = await cluster_step(env, 2, Req.MAKE_UNIQUE, line)
    expect_equal(env, "snoops", outcome.snoops, {1: Snp.CLEAN_INVALID})
    env.clusters[2].store(line, value(2, 1, line))
    await cluster_step(env, 3, Req.READ_SHARED, line)

    await final_image(env)


@cocotb.test()
async def test_write_back_full(dut):
    env = await start(dut, seed=16, watchdog=WATCHDOG)
    line = shared_line(10)
    env.watch_lines([line])

    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=value(0, 1, line))
    await cluster_step(env, 0, Req.WRITE_BACK_FULL, line)
    txn, outcome = await cluster_step(env, 1, Req.READ_SHARED, line)
    expect_equal(env, "no snoop after the write-back", outcome.snoops, {})

    # From SD with another sharer present
    env.clusters[1].store(line, value(1, 1, line))
    await cluster_step(env, 2, Req.READ_SHARED, line)
    await cluster_step(env, 1, Req.WRITE_BACK_FULL, line)
    txn, outcome = await cluster_step(env, 3, Req.READ_SHARED, line)
    expect_equal(env, "reader beside a sharer", txn.state, State.SC)

    await final_image(env)


@cocotb.test()
async def test_write_clean_full(dut):
    env = await start(dut, seed=17, watchdog=WATCHDOG)
    line = shared_line(12)
    env.watch_lines([line])

    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=value(0, 1, line))
    await cluster_step(env, 0, Req.WRITE_CLEAN_FULL, line)
    expect_equal(env, "writer after WriteCleanFull", env.clusters[0].state(line), State.UC)
    env.clusters[0].store(line, value(0, 2, line))
    txn, outcome = await cluster_step(env, 1, Req.READ_SHARED, line)
    expect_equal(env, "owner still snooped", outcome.snoops, {0: Snp.SHARED})

    # From SD: the writer keeps SC and stays owner
    await cluster_step(env, 0, Req.WRITE_CLEAN_FULL, line)
    expect_equal(env, "SD writer after WriteCleanFull", env.clusters[0].state(line), State.SC)
    await cluster_step(env, 2, Req.READ_SHARED, line)

    await final_image(env)


@cocotb.test()
async def test_evict(dut):
    env = await start(dut, seed=18, watchdog=WATCHDOG)
    line = shared_line(14)
    env.watch_lines([line])

    await cluster_step(env, 0, Req.READ_SHARED, line)
    await cluster_step(env, 0, Req.EVICT, line)
    txn, outcome = await cluster_step(env, 1, Req.READ_SHARED, line)
    expect_equal(env, "reader after the owner's Evict", (txn.state, outcome.snoops), (State.UC, {}))

    # A sharer that is not the owner leaves the owner in place
    await cluster_step(env, 2, Req.READ_SHARED, line)
    await cluster_step(env, 2, Req.EVICT, line)
    txn, outcome = await cluster_step(env, 3, Req.READ_SHARED, line)
    expect_equal(env, "owner kept", outcome.snoops, {1: Snp.SHARED})

    await final_image(env)
