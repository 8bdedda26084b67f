"""Validation recipes of the coherency reference."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from lib.steps import cluster_step, expect_equal, final_image, io_read_step, io_write_step, shared_line, start
from model.encodings import LINE_BYTES, Req, Snp, State, address_of, tagged_line

WATCHDOG = 30_000
FILTER_ENTRIES = 4096
FOOTPRINT = FILTER_ENTRIES + 512


@cocotb.test()
async def test_recipe_dirty_to_io(dut):
    """A cluster leaves a pattern dirty with no maintenance, an AXI master
    reads it. The coherent path returns the pattern and snoops the cluster."""
    env = await start(dut, seed=51, watchdog=WATCHDOG)
    for index, port in enumerate(range(4)):
        line = shared_line(64 + index)
        env.watch_lines([line])
        await cluster_step(env, index, Req.READ_UNIQUE, line, store=tagged_line(0x55, index, line))
        before = len(env.snoops)
        result = await io_read_step(env, port, address_of(line), LINE_BYTES)
        expect_equal(env, "pattern seen by the master", result.data, tagged_line(0x55, index, line))
        snooped = [(cluster, Snp(snoop.opcode)) for cluster, snoop in env.snoops[before:]]
        expect_equal(env, "snoop sent", snooped, [(index, Snp.SHARED)])
        expect_equal(env, "cluster keeps the dirty line", env.clusters[index].state(line), State.SD)
    await final_image(env)


@cocotb.test()
async def test_recipe_io_to_cluster(dut):
    """An AXI master writes lines that clusters held, and the clusters then
    read the new values, never their stale copies."""
    env = await start(dut, seed=52, watchdog=WATCHDOG)
    for index in range(4):
        line = shared_line(80 + index)
        env.watch_lines([line])
        await cluster_step(env, index, Req.READ_SHARED, line)
        await cluster_step(env, (index + 1) % 4, Req.READ_SHARED, line)
        data = tagged_line(0x66, index, line)
        if index % 2:
            await io_write_step(env, index, address_of(line), data)
        else:
            await io_write_step(env, index, address_of(line) + 16, data[16:40])
        expect_equal(env, "copies invalidated", env.cluster_states(line), [State.I] * 4)
        txn, _ = await cluster_step(env, index, Req.READ_SHARED, line)
        await io_read_step(env, (index + 2) % 4, address_of(line), LINE_BYTES)
    await final_image(env)


@cocotb.test()
async def test_recipe_footprint(dut):
    """The clusters read more distinct lines than the filter tracks, so the
    filter must back-invalidate. Dirty lines that are back-invalidated keep
    their data."""
    env = await start(dut, seed=53, watchdog=FOOTPRINT * 24 + 40_000)
    env.track_model = False
    rng = random.Random(env.seed)
    lines = [shared_line(index) for index in range(FOOTPRINT)]
    asked = [set() for _ in range(4)]
    dirty = set()
    queues = [lines[cluster::4] for cluster in range(4)]
    write_backs = []
    env.request_listeners.append(lambda cluster, txn: write_backs.append(txn)
                                 if txn.opcode == Req.WRITE_BACK_FULL else None)

    async def reader(cluster):
        agent = env.clusters[cluster]
        pending = []
        for line in queues[cluster]:
            asked[cluster].add(line)
            victim = agent.make_room(line)
            if victim is not None:
                pending.append(victim)
            if rng.random() < 0.05:
                dirty.add(line)
                pending.append(agent.request(Req.READ_UNIQUE, line, store=tagged_line(0x30 + cluster, 1, line)))
            else:
                pending.append(agent.request(Req.READ_SHARED, line))
            while len([txn for txn in pending if not txn.finished.is_set()]) >= 4:
                await ClockCycles(env.clock, 1)
            pending = [txn for txn in pending if not txn.finished.is_set()]
        for txn in pending:
            await txn.finished.wait()

    tasks = [cocotb.start_soon(reader(cluster)) for cluster in range(4)]
    for task in tasks:
        await task
    await env.quiesce()

    # Every SnpCleanInvalid here is a back-invalidation, for a line the
    # snooped cluster may hold but is not asking for
    back = [(cluster, snoop) for cluster, snoop in env.snoops if snoop.opcode == Snp.CLEAN_INVALID]
    tagged = [item for item in back if item[1].snoop_id & 1]
    lines_hit = {snoop.line for _, snoop in back}
    env.log.info(f"footprint {FOOTPRINT} lines: {len(back)} back-invalidation snoops over "
                 f"{len(lines_hit)} lines, {len(tagged)} with the back-invalidation bit")
    if len(tagged) != len(back):
        env.fail("a SnpCleanInvalid without the back-invalidation bit in a read-only footprint")
    # Every allocation past the filter's capacity evicts an entry, unless a
    # write-back freed one
    needed = FOOTPRINT - FILTER_ENTRIES - len(write_backs)
    env.log.info(f"{len(write_backs)} write-backs freed at most as many entries, so at least {needed} "
                 f"back-invalidations")
    if len(lines_hit) < needed:
        env.fail(f"only {len(lines_hit)} lines back-invalidated, at least {needed} needed")
    for cluster, snoop in back:
        if snoop.line not in asked[cluster]:
            env.fail(f"back-invalidation of {snoop.line:#x} at cluster {cluster}, which never read it")

    await final_image(env, sample=384, rng=rng)
