"""Maintenance ranges across region edges, failing lines and SLC partition walks."""

import cocotb

from lib.maint import DONE, MAINTENANCE, Maintenance, by_address, region_walk, way_walk
from lib.registers import ALL_REQUESTERS, CLUSTERS, IRQ_DRAM_WRITE_ERROR, IRQ_STATUS, LOCKED_WAYS, RegionSetting
from lib.steps import cluster_step, expect_equal, final_image, io_write_step, start
from model.encodings import Req, State, address_of, line_of, tagged_line
from model.maint_model import MaintOp

EDGE_BASE = 0x0060_0000
EDGE_LIMIT = 0x0060_0FFF
CLOSED_BASE = 0x0061_0000
CLOSED_LIMIT = 0x0061_0FFF
PRIVATE_BASE = 0x0062_0000
PRIVATE_LIMIT = 0x0062_0FFF
CRITICAL_BASE = 0x0070_0000
CRITICAL_LIMIT = 0x0070_FFFF
BEST_EFFORT_BASE = 0x0080_0000
BEST_EFFORT_LIMIT = 0x0080_FFFF
HIGH_BASE = 0xA5_1234_0000
HIGH_LIMIT = 0xA5_1234_0FFF

GRANULE_LINES = 64
SLC_SETS = 256
LOCKED = 0x0F


def range_regions():
    everyone = ALL_REQUESTERS
    return [
        RegionSetting(0, EDGE_BASE, EDGE_LIMIT, everyone, shareable=True, time_critical=True),
        RegionSetting(1, CLOSED_BASE, CLOSED_LIMIT, CLUSTERS, shareable=True, time_critical=True),
        RegionSetting(2, PRIVATE_BASE, PRIVATE_LIMIT, 0x001 | 0x010 | MAINTENANCE, shareable=False,
                      time_critical=True),
        RegionSetting(3, CRITICAL_BASE, CRITICAL_LIMIT, everyone, shareable=True, time_critical=True,
                      way_mask=LOCKED),
        RegionSetting(4, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, everyone, shareable=True, time_critical=False),
        RegionSetting(5, HIGH_BASE, HIGH_LIMIT, everyone, shareable=True, time_critical=True),
    ]


async def make_dirty(env, cluster, line, writer, sequence):
    await cluster_step(env, cluster, Req.READ_UNIQUE, line, store=tagged_line(writer, sequence, line))


async def make_slc_dirty(env, cluster, line, writer, sequence):
    await make_dirty(env, cluster, line, writer, sequence)
    await cluster_step(env, cluster, Req.WRITE_BACK_FULL, line)


@cocotb.test()
async def test_maint_ranges(dut):
    """By-address ranges that start or end inside a region, run on into no
    region or into regions that exclude the engine, cover a whole region,
    are empty, and meet DRAM write errors."""
    env = await start(dut, regions=range_regions(), seed=64, watchdog=200_000)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    edge = line_of(EDGE_BASE)
    closed = line_of(CLOSED_BASE)
    private = line_of(PRIVATE_BASE)

    # From the middle of a region into the granule after it, which is in no
    # region: the last four lines fail with cause 3
    tail = [edge + GRANULE_LINES - 4 + offset for offset in range(8)]
    env.watch_lines(tail)
    for offset, line in enumerate(tail[:4]):
        await make_dirty(env, offset, line, 0x61, offset)
    result, _ = await maint.run_checked(by_address(MaintOp.CLEAN_PHYSICAL, tail[0], tail[-1]))
    expect_equal(env, "failing lines past the region", result.errors, 4)

    # From no region into the middle of one
    head = [edge - 3 + offset for offset in range(6)]
    env.watch_lines(head)
    for offset, line in enumerate(head[3:]):
        await make_slc_dirty(env, offset, line, 0x62, offset)
        await make_dirty(env, 3 - offset, line, 0x63, offset)
    await maint.run_checked(by_address(MaintOp.CLEAN_INVALID, head[0], head[-1]))

    # A whole region, dirty lines spread over every cluster
    whole = [edge + offset for offset in range(GRANULE_LINES)]
    env.watch_lines(whole[:16])
    for offset, line in enumerate(whole[:16]):
        await make_dirty(env, offset % 4, line, 0x64, offset)
    result, _ = await maint.run_checked(by_address(MaintOp.CLEAN_POC, whole[0], whole[-1]))
    expect_equal(env, "lines of a whole region", len(result.lines), GRANULE_LINES)

    # A region whose host mask leaves out the engine: cause 2, and the
    # dirty owner keeps its line
    env.watch_lines([closed, closed + 1])
    await make_dirty(env, 2, closed, 0x65, 0)
    await maint.run_checked(by_address(MaintOp.CLEAN_INVALID, closed, closed + 1))
    expect_equal(env, "owner in a region closed to the engine", env.clusters[2].state(closed), State.UD)

    # A private region: no snoop, and clean to physical storage writes only
    # the dirty SLC line
    await make_slc_dirty(env, 0, private, 0x66, 0)
    await make_dirty(env, 0, private + 1, 0x66, 1)
    for op in (MaintOp.CLEAN_INVALID, MaintOp.INVALIDATE, MaintOp.CLEAN_PHYSICAL):
        await maint.run_checked(by_address(op, private, private + 1))
    expect_equal(env, "private owner keeps its line", env.clusters[0].state(private + 1), State.UD)

    # An empty range ends at once with nothing done
    result, cycles = await maint.run_checked(by_address(MaintOp.INVALIDATE, edge + 9, edge + 8))
    expect_equal(env, "lines of an empty range", len(result.lines), 0)
    env.log.info(f"empty command done after {cycles} cycles")

    # DRAM write errors under clean to physical storage: cause 1 for the
    # failing lines, the walk goes on, and the DRAM error interrupt is set
    errors = [edge + 20, edge + 22]
    for offset in range(4):
        await make_dirty(env, offset, edge + 20 + offset, 0x67, offset)
    env.dram.write_errors.update(errors)
    await env.regs.write(IRQ_STATUS, IRQ_DRAM_WRITE_ERROR)
    result, _ = await maint.run_checked(by_address(MaintOp.CLEAN_PHYSICAL, edge + 19, edge + 24),
                                        dram_errors=errors, check_dram=False)
    expect_equal(env, "lines failed by DRAM", result.errors, 2)
    expect_equal(env, "DRAM write error interrupt", await env.regs.read(IRQ_STATUS) & IRQ_DRAM_WRITE_ERROR,
                 IRQ_DRAM_WRITE_ERROR)
    env.dram.write_errors.clear()
    await env.regs.write(IRQ_STATUS, IRQ_DRAM_WRITE_ERROR)

    # Above 4 GiB, so that every high address field is used: the last lines
    # of a region and the first lines after it
    high = line_of(HIGH_LIMIT) - 2
    env.watch_lines([high, high + 1, high + 2])
    for offset in range(3):
        await make_dirty(env, offset, high + offset, 0x6A, offset)
    result, _ = await maint.run_checked(by_address(MaintOp.CLEAN_PHYSICAL, high, high + 5))
    expect_equal(env, "failing lines above 4 GiB", (result.errors, result.first_error[0]), (3, high + 3))
    await final_image(env)


@cocotb.test()
async def test_maint_partitions(dut):
    """Partition walks with locked ways. Time-critical lines live in the
    locked ways 0 to 3 and best-effort lines in ways 4 to 7. A clean and
    invalidate of the locked partition leaves the other ways alone, so
    reads of the locked lines miss the SLC and reads of the others hit."""
    env = await start(dut, regions=range_regions(), seed=65, watchdog=200_000)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    await env.regs.write(LOCKED_WAYS, LOCKED)
    env.model.locked_ways = LOCKED

    critical = [line_of(CRITICAL_BASE) + SLC_SETS * way + index for way in range(3) for index in range(0, 40, 5)]
    best_effort = [line_of(BEST_EFFORT_BASE) + SLC_SETS * way + index for way in range(3)
                   for index in range(0, 40, 5)]
    sequence = 0
    for line in critical + best_effort:
        sequence += 1
        port = sequence % 4
        if sequence % 3:
            await io_write_step(env, port, address_of(line), tagged_line(0x68, sequence, line), snoop=False)
        else:
            await maint.probe(port, [line])

    # Nothing matches a zero mask
    result, _ = await maint.run_checked(way_walk(MaintOp.SLC_CLEAN_INVALID_WAYS, 0))
    expect_equal(env, "lines of a zero way mask", len(result.lines), 0)

    # Clean and invalidate of the locked ways
    result, _ = await maint.run_checked(way_walk(MaintOp.SLC_CLEAN_INVALID_WAYS, LOCKED))
    expect_equal(env, "lines of the locked partition", sorted(result.lines), sorted(critical))
    await maint.probe(1, critical + best_effort)

    # Clean of the other ways: the best-effort lines reach DRAM and stay
    for line, sequence in zip(best_effort, range(200, 300)):
        await io_write_step(env, sequence % 4, address_of(line) + 16, bytes([sequence]) * 16, snoop=False)
    result, _ = await maint.run_checked(way_walk(MaintOp.SLC_CLEAN_WAYS, 0xFF & ~LOCKED))
    expect_equal(env, "dirty lines of the unlocked partition", sorted(result.lines), sorted(best_effort))
    await maint.probe(2, best_effort)

    # A region walk of a region that only part of the SLC holds
    for line, sequence in zip(critical[::2], range(300, 400)):
        await io_write_step(env, sequence % 4, address_of(line), tagged_line(0x69, sequence, line), snoop=False)
    result, _ = await maint.run_checked(region_walk(MaintOp.SLC_CLEAN_REGION, 3))
    expect_equal(env, "dirty lines of the region", sorted(result.lines), sorted(critical[::2]))
    result, _ = await maint.run_checked(region_walk(MaintOp.SLC_CLEAN_INVALID_REGION, 4))
    expect_equal(env, "lines of the best-effort region", sorted(result.lines), sorted(best_effort))
    await maint.probe(3, critical + best_effort)
    expect_equal(env, "status", await maint.status(), DONE)

    # A walk of a disabled region still uses its base and limit, and every
    # line it finds is in no enabled region, so it fails and stays dirty
    for line, sequence in zip(best_effort[:4], range(400, 500)):
        await io_write_step(env, sequence % 4, address_of(line), tagged_line(0x6B, sequence, line), snoop=False)
    await env.regs.disable_region(4)
    writes = len(env.dram.write_log)
    result, _ = await maint.run_checked(region_walk(MaintOp.SLC_CLEAN_REGION, 4))
    expect_equal(env, "failing lines of a disabled region", (len(result.lines), result.errors), (4, 4))
    expect_equal(env, "DRAM writes of a disabled region's walk", len(env.dram.write_log), writes)
    await env.regs.program_region(range_regions()[4])
    await final_image(env)
