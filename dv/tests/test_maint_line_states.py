"""Every maintenance operation on lines in every cluster and SLC condition."""

import cocotb

from lib.maint import CONDITIONS, Maintenance, by_address, region_walk, way_walk
from lib.steps import best_effort_line, cluster_step, final_image, shared_line, start
from model.encodings import State, Req, tagged_line
from model.maint_model import BY_ADDRESS, MaintOp

LINES_PER_OP = 7
SLC_REGION = 1


async def prepare(env, lines, writer):
    """One line in each condition, in this order: absent, clean in a
    cluster, dirty in a cluster, dirty in the SLC only, dirty in a cluster
    and the SLC, shared with a dirty owner, shared clean."""
    absent, clean, dirty_cluster, dirty_slc, dirty_both, shared_dirty, shared_clean = lines
    sequence = 0

    def value(line):
        nonlocal sequence
        sequence += 1
        return tagged_line(writer, sequence, line)

    await cluster_step(env, 0, Req.READ_SHARED, clean)
    await cluster_step(env, 1, Req.READ_UNIQUE, dirty_cluster, store=value(dirty_cluster))
    await cluster_step(env, 2, Req.READ_UNIQUE, dirty_slc, store=value(dirty_slc))
    await cluster_step(env, 2, Req.WRITE_BACK_FULL, dirty_slc)
    await cluster_step(env, 3, Req.READ_UNIQUE, dirty_both, store=value(dirty_both))
    await cluster_step(env, 3, Req.WRITE_BACK_FULL, dirty_both)
    await cluster_step(env, 3, Req.READ_UNIQUE, dirty_both, store=value(dirty_both))
    await cluster_step(env, 0, Req.READ_UNIQUE, shared_dirty, store=value(shared_dirty))
    await cluster_step(env, 1, Req.READ_SHARED, shared_dirty)
    await cluster_step(env, 2, Req.READ_SHARED, shared_dirty)
    await cluster_step(env, 1, Req.READ_SHARED, shared_clean)
    await cluster_step(env, 3, Req.READ_SHARED, shared_clean)
    if env.clusters[0].state(shared_dirty) != State.SD:
        env.fail(f"setup: cluster 0 holds {shared_dirty:#x} as {env.clusters[0].state(shared_dirty).name}")
    del absent


def quiet_lines(env, lines):
    """Lines whose value the SLC or DRAM holds, so a non-snoopable read sees it."""
    return [line for line in lines
            if all(env.model.copy_state(cluster, line) not in (State.UD, State.SD) for cluster in range(4))]


@cocotb.test()
async def test_maint_by_address(dut):
    """Operations 0 to 3, each over seven lines in different conditions,
    then reads that show what the SLC kept."""
    env = await start(dut, seed=62, watchdog=150_000)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    for index, op in enumerate(BY_ADDRESS):
        lines = [shared_line(64 * index + offset) for offset in range(LINES_PER_OP)]
        env.watch_lines(lines)
        await prepare(env, lines, 0x50 + index)
        result, cycles = await maint.run_checked(by_address(op, lines[0], lines[-1]))
        env.log.info(f"{MaintOp(op).name}: {len(result.lines)} lines in {cycles} cycles")
        await maint.probe(index % 4, quiet_lines(env, lines))
    maint.coverage.require(env, BY_ADDRESS, CONDITIONS)
    await final_image(env)


@cocotb.test()
async def test_maint_slc_walks(dut):
    """Operations 4 to 7 on lines in every condition, by region and by all
    ways. Cluster copies are never touched, and after a clean and
    invalidate every read of the walked lines misses the SLC."""
    env = await start(dut, seed=63, watchdog=150_000)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    walks = [region_walk(MaintOp.SLC_CLEAN_REGION, SLC_REGION),
             region_walk(MaintOp.SLC_CLEAN_INVALID_REGION, SLC_REGION),
             way_walk(MaintOp.SLC_CLEAN_WAYS, 0xFF),
             way_walk(MaintOp.SLC_CLEAN_INVALID_WAYS, 0xFF)]
    outside = [shared_line(900 + offset) for offset in range(LINES_PER_OP)]
    env.watch_lines(outside)
    await prepare(env, outside, 0x5F)
    for index, command in enumerate(walks):
        lines = [best_effort_line(64 * index + offset) for offset in range(LINES_PER_OP)]
        env.watch_lines(lines)
        await prepare(env, lines, 0x58 + index)
        held = {line: env.cluster_states(line) for line in lines + outside}
        result, cycles = await maint.run_checked(command)
        env.log.info(f"{command.describe()}: {len(result.lines)} lines in {cycles} cycles")
        if not result.lines:
            env.fail(f"{command.describe()} found no line, so it checks nothing")
        for line, states in held.items():
            if env.cluster_states(line) != states:
                env.fail(f"{command.describe()} changed the cluster copies of {line:#x}")
        await maint.probe(index % 4, quiet_lines(env, lines + outside))
    walked = [MaintOp.SLC_CLEAN_REGION, MaintOp.SLC_CLEAN_INVALID_REGION, MaintOp.SLC_CLEAN_WAYS,
              MaintOp.SLC_CLEAN_INVALID_WAYS]
    maint.coverage.require(env, walked[1::2], ("clean", "dirty_slc", "dirty_both", "shared"))
    maint.coverage.require(env, walked[0::2], ("dirty_slc", "dirty_both"))
    await final_image(env)
