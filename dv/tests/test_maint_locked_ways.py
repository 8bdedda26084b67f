"""LOCKED_WAYS written while a range command or a partition walk runs."""

import cocotb

from lib.admission import TC_ENTRIES
from lib.maint import BUSY, DONE, MAINT_LINES, BusyOwners, Maintenance, by_address, cluster_table, wait_for_slot, \
    way_walk
from lib.registers import ALL_REQUESTERS, IDLE_SLOTS, LOCKED_WAYS, RECLAIMED_SLOTS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    cluster_step, expect_equal, final_image, io_write_step, own_snoops, shared_line, start
from model.encodings import FRAME_CYCLES, NUM_CLUSTERS, NUM_SLOTS, Req, address_of, tagged_line
from model.maint_model import CommandResult, MaintOp

COMMAND_LINES = 8
CUT = 3
ENGINE_SLOT = NUM_SLOTS - 1
SAMPLE_SLOT = NUM_SLOTS // 2
NO_WAYS = 0x00
ALL_WAYS = 0xFF

SLC_SETS = 256
SET_STRIDE = 16
LOW_WAYS = 0x0F
HIGH_WAYS = 0xF0
# Completed lines when LOCKED_WAYS changes in the partition walk, and the
# most lines the engine can have admitted beyond them (four tracker
# entries and the line on offer)
WALK_CUT = 8
IN_FLIGHT = 5
LATE_SET = SLC_SETS - 8
# The busy clusters keep two time-critical requests each in flight
TWO_FOR_EVERY_CLUSTER = 0xAA


def owner_lines(cluster):
    return [shared_line(128 + 16 * cluster + index) for index in range(8)]


def region_writes(env, since):
    return [item[1] for item in env.dram.write_log[since:]]


@cocotb.test()
async def test_maint_locked_ways_range(dut):
    """Clean and invalidate of best-effort lines that are dirty in the
    clusters and absent from the SLC. The clusters keep every other slot
    busy, so the engine runs one line a frame in slot 31. After the third
    line LOCKED_WAYS goes from no way to every way, so the first three
    lines' data fills the SLC and the rest cannot allocate and go to DRAM."""
    env = await start(dut, seed=84, watchdog=80_000)
    regs = env.regs
    await regs.write(TC_ENTRIES, TWO_FOR_EVERY_CLUSTER)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    lines = [best_effort_line(index) for index in range(COMMAND_LINES)]
    env.watch_lines(lines)
    for index, line in enumerate(lines):
        await cluster_step(env, index % NUM_CLUSTERS, Req.MAKE_UNIQUE, line, store=tagged_line(0x84, index, line))
    command = by_address(MaintOp.CLEAN_INVALID, lines[0], lines[-1])

    env.track_model = False
    owners = BusyOwners(env, [owner_lines(cluster) for cluster in range(NUM_CLUSTERS)], seed=840)
    await regs.set_shadow_table(cluster_table(engine_slots=(ENGINE_SLOT,)))
    await regs.swap()
    owners.start()
    await env.cycles(2 * FRAME_CYCLES)
    await regs.write(IDLE_SLOTS, 0)
    await regs.write(RECLAIMED_SLOTS, 0)

    # Lock every way in the middle of the frame after the third line
    started = env.cycle
    writes_before = len(env.dram.write_log)
    await maint.start(command)
    await wait_for_slot(env, SAMPLE_SLOT)
    middle = env.cycle
    for frame in range(1, CUT + 2):
        if await regs.read(MAINT_LINES) == CUT:
            break
        await env.cycles(middle + frame * FRAME_CYCLES - env.cycle)
    expect_equal(env, "MAINT_LINES before LOCKED_WAYS changes", await regs.read(MAINT_LINES), CUT)
    await regs.write(LOCKED_WAYS, ALL_WAYS)
    expect_equal(env, "idle and reclaimed slots before LOCKED_WAYS changed",
                 (await regs.read(IDLE_SLOTS), await regs.read(RECLAIMED_SLOTS)), (0, 0))
    expect_equal(env, "MAINT_STATUS when LOCKED_WAYS changed", await maint.status(), BUSY)
    await env.cycles(FRAME_CYCLES)
    await owners.stop()
    await maint.wait_done()

    # The model applies each line with the LOCKED_WAYS of its turn
    home = env.model
    result = CommandResult(command, lines=lines)
    for index, line in enumerate(lines):
        home.locked_ways = NO_WAYS if index < CUT else ALL_WAYS
        result.results.append(maint.model.line_operation(command.op, line, result))
    expect_equal(env, "MAINT_STATUS", await maint.status(), DONE)
    expect_equal(env, "MAINT_LINES and MAINT_ERRORS", (await maint.counters())[:2], (COMMAND_LINES, 0))
    for line_result in result.results:
        line = line_result.line
        expect_equal(env, f"snoops of {line:#x}", own_snoops(env, started, env.cycle, line),
                     line_result.outcome.snoops)
    env.check_copies_against_model(lines)
    await env.cycles(100)
    expect_equal(env, "lines written to DRAM", sorted(region_writes(env, writes_before)), lines[CUT:])
    for line in lines:
        expect_equal(env, f"DRAM of {line:#x}", env.dram.line(line), home.dram_line(line))
    env.track_model = True
    await maint.probe(0, lines)
    await final_image(env)


def partition_regions():
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                      way_mask=LOW_WAYS),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, ALL_REQUESTERS, shareable=True,
                      time_critical=False),
    ]


@cocotb.test()
async def test_maint_locked_ways_partition(dut):
    """An SLC clean of ways 0 to 3 while LOCKED_WAYS moves from those ways
    to ways 4 to 7. Time-critical lines live in ways 0 to 3 and best-effort
    lines in ways 4 to 7. The walk keeps its own way mask, so it cleans the
    time-critical lines and leaves the best-effort ones dirty. A best-effort
    line written after the change fills ways 0 to 3. The walk cleans it in
    a set it has not read yet, and leaves it dirty in a set it has passed."""
    env = await start(dut, regions=partition_regions(), seed=85, watchdog=80_000)
    regs = env.regs
    maint = Maintenance(env)
    await maint.enable_done_irq()
    await regs.write(LOCKED_WAYS, LOW_WAYS)
    env.model.locked_ways = LOW_WAYS
    sets = range(0, SLC_SETS, SET_STRIDE)
    critical = [shared_line(SLC_SETS * copy + index) for index in sets for copy in range(2)]
    best_effort = [best_effort_line(SLC_SETS * copy + index) for index in sets for copy in range(2)]
    for sequence, line in enumerate(critical + best_effort):
        await io_write_step(env, sequence % 4, address_of(line), tagged_line(0x85, sequence, line), snoop=False)

    command = way_walk(MaintOp.SLC_CLEAN_WAYS, LOW_WAYS)
    writes_before = len(env.dram.write_log)
    await maint.start(command)
    done = 0
    for _ in range(200):
        done = await regs.read(MAINT_LINES)
        if done >= WALK_CUT:
            break
    if not WALK_CUT <= done < len(critical) - IN_FLIGHT:
        env.fail(f"LOCKED_WAYS would change after {done} of {len(critical)} lines, outside the walk")
    await regs.write(LOCKED_WAYS, HIGH_WAYS)
    env.model.locked_ways = HIGH_WAYS
    env.log.info(f"LOCKED_WAYS moved with {done} of {len(critical)} lines done")

    # A fill ahead of the walk, checked to be still ahead once it is written
    ahead = best_effort_line(2 * SLC_SETS + LATE_SET)
    await io_write_step(env, 1, address_of(ahead), tagged_line(0x86, 0, ahead), snoop=False)
    done = await regs.read(MAINT_LINES)
    if done + IN_FLIGHT >= len(critical):
        env.fail(f"the walk may have read set {LATE_SET} before its fill ({done} lines done)")
    env.log.info(f"the fill of set {LATE_SET} landed with {done} lines done")

    # A fill behind the walk, kept out of the model until the walk is done
    behind = best_effort_line(2 * SLC_SETS)
    behind_data = tagged_line(0x86, 1, behind)
    response = await env.ports[2].write(address_of(behind), behind_data, snoop=False)
    expect_equal(env, "write behind the walk", int(response.resp), 0)
    await maint.wait_done()

    result = maint.model.run(command)
    env.model.io_write(2, address_of(behind), behind_data)
    expect_equal(env, "lines of the walk", sorted(result.lines), sorted(critical + [ahead]))
    expect_equal(env, "MAINT_STATUS", await maint.status(), DONE)
    expect_equal(env, "MAINT_LINES and MAINT_ERRORS", (await maint.counters())[:2], (len(critical) + 1, 0))
    await env.cycles(100)
    expect_equal(env, "lines written to DRAM", sorted(region_writes(env, writes_before)), sorted(critical + [ahead]))
    for line in critical + best_effort + [ahead, behind]:
        expect_equal(env, f"DRAM of {line:#x}", env.dram.line(line), env.model.dram_line(line))
    await maint.probe(3, critical + best_effort + [ahead, behind])
    await final_image(env)
