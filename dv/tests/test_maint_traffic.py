"""Maintenance commands on lines that the clusters and AXI ports use at the same time."""

import random

import cocotb

from lib.maint import DONE, Maintenance, by_address, region_walk, way_walk
from lib.steps import best_effort_line, expect_equal, final_image, shared_line, start
from lib.traffic import ClusterTraffic, IoTraffic
from model.encodings import LINE_BYTES, Req, State, address_of
from model.maint_model import MaintOp

CYCLES = 30_000
MAX_RANGE = 6
MIN_COMMANDS = 8

# Lines that are only read, so that an invalidate can run on them under traffic
READ_ONLY = {
    State.I: [(Req.READ_SHARED, 100)],
    State.SC: [(Req.EVICT, 50), ("drop", 50)],
    State.UC: [(Req.EVICT, 50), ("drop", 50)],
}


def random_command(rng, lines, read_only):
    """A command that keeps every written value: no invalidate of written lines."""
    choice = rng.randrange(9)
    if choice < 3:
        first = rng.randrange(len(lines))
        last = rng.randrange(first, min(first + MAX_RANGE, len(lines)))
        return by_address(choice, lines[first], lines[last])
    if choice == 3:
        first = rng.randrange(len(read_only))
        return by_address(MaintOp.INVALIDATE, read_only[first], read_only[-1])
    if choice < 6:
        return region_walk(choice - 4 + MaintOp.SLC_CLEAN_REGION, rng.randrange(2))
    ways = 1 << rng.randrange(8) | 1 << rng.randrange(8)
    return way_walk(rng.choice((MaintOp.SLC_CLEAN_WAYS, MaintOp.SLC_CLEAN_INVALID_WAYS)), ways)


@cocotb.test()
async def test_maint_traffic(dut):
    """Random commands run back to back while the clusters and the AXI
    ports read and write the same lines, with the coherence order checks
    on. Every command must end without error and by-address commands must
    count every line. Then, alone, a clean to physical storage must leave
    the newest value of every line in DRAM in the cycle it reports done,
    and an SLC clean and invalidate of a region must make every read of
    that region miss the SLC."""
    env = await start(dut, seed=66, watchdog=CYCLES + 120_000)
    env.track_model = False
    rng = random.Random(env.seed)
    maint = Maintenance(env)
    await maint.enable_done_irq()

    lines = [shared_line(300 + index) for index in range(16)]
    read_only = [shared_line(340 + index) for index in range(8)]
    io_lines = [best_effort_line(2 * index) for index in range(24)]
    env.watch_lines(lines + read_only)
    end = env.cycle + CYCLES
    agents = [ClusterTraffic(env, cluster, lines, 660 + cluster, workers=2, gap=(0, 16)) for cluster in range(4)]
    agents += [ClusterTraffic(env, cluster, read_only, 670 + cluster, gap=(0, 40), choices=READ_ONLY)
               for cluster in range(2)]
    agents += [IoTraffic(env, port, lines, 680 + port, workers=2, snoop=True, partial=True, shared=True)
               for port in range(2)]
    agents += [IoTraffic(env, port, io_lines[port::2], 690 + port, workers=4, partial=True)
               for port in range(2, 4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in agents]

    commands = 0
    lines_done = 0
    while env.cycle < end:
        command = random_command(rng, lines, read_only)
        await maint.start(command)
        cycles = await maint.wait_done(limit=30_000)
        status = await maint.status()
        count, errors, _, _ = await maint.counters()
        expect_equal(env, f"{command.describe()}: status", status, DONE)
        expect_equal(env, f"{command.describe()}: errors", errors, 0)
        if command.op <= MaintOp.INVALIDATE:
            expect_equal(env, f"{command.describe()}: lines", count, command.last - command.first + 1)
        commands += 1
        lines_done += count
        env.log.info(f"{command.describe()}: {count} lines in {cycles} cycles")
        await env.cycles(rng.randint(0, 200))
    for task in tasks:
        await task
    env.log.info(f"{commands} commands, {lines_done} line operations, {env.scoreboard.writes} writes, "
                 f"{env.scoreboard.reads} checked reads")
    if commands < MIN_COMMANDS:
        env.fail(f"only {commands} maintenance commands ran under traffic")

    # Alone: clean to physical storage of every written line
    await env.quiesce()
    await maint.start(by_address(MaintOp.CLEAN_PHYSICAL, lines[0], read_only[-1]))
    await maint.wait_done()
    for line in lines + read_only:
        expect_equal(env, f"DRAM of {line:#x} when clean to physical storage was done",
                     maint.watch.memory.get(line, env.model.initial(line)), env.scoreboard.current(line))

    # Alone: no read of a cleaned and invalidated region hits the SLC
    await maint.start(region_walk(MaintOp.SLC_CLEAN_INVALID_REGION, 1))
    await maint.wait_done()
    for line in io_lines:
        reads = env.dram.reads_by_line.get(line, 0)
        result = await env.ports[2].read(address_of(line), LINE_BYTES, snoop=False)
        expect_equal(env, f"read of {line:#x} after the region was invalidated", int(result.resp), 0)
        if env.dram.reads_by_line.get(line, 0) != reads + 1:
            env.fail(f"read of {line:#x} hit the SLC after an SLC clean and invalidate of its region")
    await final_image(env, rng=rng)
