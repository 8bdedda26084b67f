"""Maintenance commands on lines that the clusters and AXI ports use at the same time."""

import random

import cocotb

from lib.bounds import line_bound, reset_table, retire_allowance
from lib.maint import DONE, UNTIL_STOPPED, Maintenance, by_address, region_walk, way_walk
from lib.steps import best_effort_line, expect_equal, final_image, shared_line, start
from lib.traffic import ClusterTraffic, IoTraffic
from model.encodings import FRAME_CYCLES, LINE_BYTES, MAINT_REQUESTER, NUM_CLUSTERS, NUM_IO_PORTS, Req, State, address_of
from model.maint_model import BY_ADDRESS, MaintOp

COMMANDS = 8
MAX_RANGE = 6
WALK_SETS = 256
SET_READ_CYCLES = 3

# The first line is offered two cycles after the start write and done rises
# two edges after the last line completes. In the worst case each line waits
# for the one before to free the engine's reserved tracker entry.
COMMAND_EDGES = 4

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


def command_bound(env, line, lines):
    """One engine line operation on these lines, from eligibility to
    completion, with Wp once because the AXI ports write them partially, and
    the retire allowance before the next line."""
    _, region = env.model.region_for(line)
    engine = line_bound(MAINT_REQUESTER, region, reset_table(), env.model.regions, write_queue=True)
    return COMMAND_EDGES + lines * (engine + retire_allowance(MAINT_REQUESTER, env.model.regions))


@cocotb.test()
async def test_maint_traffic(dut):
    """Random commands run back to back while the clusters and the AXI
    ports read and write the same lines, with the coherence order checks
    on. Every command must end without error, and by-address commands must
    count every line and end within the engine's bound for each line. An
    SLC walk takes at least three cycles a set. Then, alone, a clean to
    physical storage must leave the newest value of every line in DRAM in
    the cycle it reports done, and an SLC clean and invalidate of a region
    must make every read of that region miss the SLC."""
    env = await start(dut, seed=66, watchdog=300_000)
    env.track_model = False
    rng = random.Random(env.seed)
    maint = Maintenance(env)
    await maint.enable_done_irq()

    lines = [shared_line(300 + index) for index in range(16)]
    read_only = [shared_line(340 + index) for index in range(8)]
    io_lines = [best_effort_line(2 * index) for index in range(24)]
    env.watch_lines(lines + read_only)
    # The engine owns one slot in 32, so under this traffic a walk that finds
    # many lines runs one line a frame, and the traffic lasts as long as the
    # commands do
    end = UNTIL_STOPPED
    agents = [ClusterTraffic(env, cluster, lines, 660 + cluster, workers=2, gap=(0, 16)) for cluster in range(4)]
    agents += [ClusterTraffic(env, cluster, read_only, 670 + cluster, gap=(0, 40), choices=READ_ONLY)
               for cluster in range(2)]
    agents += [IoTraffic(env, port, lines, 680 + port, workers=2, snoop=True, partial=True, shared=True)
               for port in range(2)]
    agents += [IoTraffic(env, port, io_lines[port::2], 690 + port, workers=4, partial=True)
               for port in range(2, 4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in agents]

    lines_done = 0
    for _ in range(COMMANDS):
        command = random_command(rng, lines, read_only)
        await maint.start(command)
        cycles = await maint.wait_done(limit=60_000)
        status = await maint.status()
        count, errors, _, _ = await maint.counters()
        what = command.describe()
        expect_equal(env, f"{what}: status", status, DONE)
        expect_equal(env, f"{what}: errors", errors, 0)
        if command.op in BY_ADDRESS:
            expect_equal(env, f"{what}: lines", count, command.last - command.first + 1)
            if cycles > command_bound(env, lines[0], count):
                env.fail(f"{what} took {cycles} cycles, over {command_bound(env, lines[0], count)} for {count} lines")
        elif cycles < WALK_SETS * SET_READ_CYCLES:
            env.fail(f"{what} took {cycles} cycles, under three cycles for each of {WALK_SETS} sets")
        lines_done += count
        env.log.info(f"{what}: {count} lines in {cycles} cycles")
        await env.cycles(rng.randint(0, 200))
    for agent in agents:
        agent.stopped = True
    for task in tasks:
        await task
    env.log.info(f"{COMMANDS} commands, {lines_done} line operations, {env.scoreboard.writes} writes, "
                 f"{env.scoreboard.reads} checked reads")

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
