"""Maintenance registers, refused starts, aborts, table swaps and region changes in mid-command."""

import random

import cocotb

from lib.maint import (
    ABORTED, BUSY, CMD_ABORT, CMD_START, DONE, ERROR, MAINT_CMD, MAINT_END_HI, MAINT_END_LO, MAINT_LAST,
    MAINT_OP, MAINT_START_HI, MAINT_START_LO, MAINT_STATUS, MAINT_WINDOW_END, REFUSED, Maintenance, by_address,
    region_walk,
)
from lib.registers import IRQ_STATUS, REGION, REGION_STRIDE
from lib.steps import best_effort_line, cluster_step, expect_equal, final_image, io_write_step, shared_line, \
    standard_regions, start
from model.encodings import Req, State, address_of, tagged_line
from model.maint_model import Command, MaintOp

# Writable bits of the command registers
COMMAND_FIELDS = {
    MAINT_OP: 0x00FF_0F07,
    MAINT_START_LO: 0xFFFF_FFC0,
    MAINT_START_HI: 0x0000_00FF,
    MAINT_END_LO: 0xFFFF_FFC0,
    MAINT_END_HI: 0x0000_00FF,
}
LONG_LINES = 48
WALK_SETS = 64
WALK_ABORTS = 4
NO_ENGINE_TABLE = [slot % 8 for slot in range(32)]
ENGINE_TABLE = [8 if slot % 4 == 3 else slot % 8 for slot in range(32)]


async def dirty_lines(env, lines, writer):
    for index, line in enumerate(lines):
        await cluster_step(env, index % 4, Req.READ_UNIQUE, line, store=tagged_line(writer, index, line))


def check_prefix(env, maint, lines, done, writes_before, what):
    """After a clean to physical storage that was cut short: the first lines
    are in DRAM when done rises and their owners lost them, and the rest
    are still dirty in their owners and were never written to DRAM."""
    written = {item[1] for item in env.dram.write_log[writes_before:]}
    for index, line in enumerate(lines):
        owner = env.clusters[index % 4]
        if index < done:
            expect_equal(env, f"{what}: owner of completed line {line:#x}", owner.state(line), State.I)
            expect_equal(env, f"{what}: DRAM of completed line {line:#x} at done",
                         maint.watch.memory.get(line), env.scoreboard.current(line))
        else:
            expect_equal(env, f"{what}: owner of untouched line {line:#x}", owner.state(line), State.UD)
            if line in written:
                env.fail(f"{what}: untouched line {line:#x} was written to DRAM")


@cocotb.test()
async def test_maint_registers(dut):
    """Reset values, writable fields, the window's error offsets, a start
    before init done and an abort while idle."""
    env = await start(dut, seed=67, watchdog=60_000)
    regs = env.regs
    for offset in range(0xC00, MAINT_LAST + 4, 4):
        expect_equal(env, f"reset value at {offset:#x}", await regs.read(offset), 0)
    for offset, mask in COMMAND_FIELDS.items():
        await regs.write(offset, 0xFFFF_FFFF)
        expect_equal(env, f"all ones at {offset:#x}", await regs.read(offset), mask)
        await regs.write(offset, 0)
    expect_equal(env, "MAINT_CMD reads", await regs.read(MAINT_CMD), 0)
    for offset in (MAINT_LAST + 4, 0xC80, MAINT_WINDOW_END - 3, 0xC02):
        await regs.read(offset, error=True)
        await regs.write(offset, 0, error=True)
    await regs.write(MAINT_STATUS, 0xFFFF_FFFF)
    expect_equal(env, "MAINT_STATUS after a write", await regs.read(MAINT_STATUS), 0)

    await regs.write(MAINT_CMD, CMD_ABORT)
    expect_equal(env, "abort while idle", await regs.read(MAINT_STATUS), 0)
    expect_equal(env, "no interrupt from an idle abort", await regs.read(IRQ_STATUS), 0)

    # Byte 0 must be enabled for the command to act
    maint = Maintenance(env)
    await maint.enable_done_irq()
    line = shared_line(3)
    await maint.program(by_address(MaintOp.CLEAN_POC, line, line))
    await regs.host.write(MAINT_CMD, CMD_START, strb=0b1110)
    await env.cycles(50)
    expect_equal(env, "start without byte 0", await regs.read(MAINT_STATUS), 0)
    await maint.run_checked(by_address(MaintOp.CLEAN_POC, line, line + 3))
    await final_image(env)


@cocotb.test()
async def test_maint_refuse_and_abort(dut):
    """A start while busy is refused and changes nothing, new command
    registers only prepare the next command, and an abort completes
    exactly a prefix of the walk."""
    env = await start(dut, seed=68, watchdog=150_000)
    rng = random.Random(env.seed)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    lines = [shared_line(400 + index) for index in range(LONG_LINES)]
    env.watch_lines(lines)
    await dirty_lines(env, lines, 0x71)

    # Refused start, with other command registers written meanwhile
    command = by_address(MaintOp.CLEAN_PHYSICAL, lines[0], lines[LONG_LINES // 2 - 1])
    writes_before = len(env.dram.write_log)
    await maint.start(command)
    await maint.program(by_address(MaintOp.INVALIDATE, lines[LONG_LINES // 2], lines[-1]))
    await env.regs.write(MAINT_CMD, CMD_START)
    expect_equal(env, "refused start", await maint.status(), BUSY | REFUSED)
    await maint.wait_done()
    expect_equal(env, "status after a refused start", await maint.status(), DONE | REFUSED)
    lines_done, errors, _, _ = await maint.counters()
    expect_equal(env, "lines of the running command", (lines_done, errors), (LONG_LINES // 2, 0))
    maint.model.run(command)
    env.check_copies_against_model(lines)
    check_prefix(env, maint, lines[:LONG_LINES // 2], LONG_LINES // 2, writes_before, "refused start")

    # Aborts at random points of clean to physical storage
    rest = lines[LONG_LINES // 2:]
    for attempt in range(3):
        writes_before = len(env.dram.write_log)
        await maint.start(by_address(MaintOp.CLEAN_PHYSICAL, rest[0], rest[-1]))
        await env.cycles(rng.randint(20, 200))
        await maint.abort()
        await maint.wait_done()
        status = await maint.status()
        lines_done, errors, _, _ = await maint.counters()
        expect_equal(env, f"abort {attempt}: status", status, DONE | ABORTED)
        if lines_done >= len(rest):
            env.fail(f"abort {attempt} came too late to test anything: {lines_done} lines done")
        env.log.info(f"abort {attempt}: {lines_done} of {len(rest)} lines done")
        maint.model.run(by_address(MaintOp.CLEAN_PHYSICAL, rest[0], rest[-1]), lines=lines_done)
        check_prefix(env, maint, rest, lines_done, writes_before, f"abort {attempt}")
        env.check_copies_against_model(rest)
        if lines_done == 0:
            continue
        # Dirty the completed lines again for the next attempt
        for index, line in enumerate(rest[:lines_done]):
            await cluster_step(env, index % 4, Req.READ_UNIQUE, line, store=tagged_line(0x72 + attempt, index, line))
    await final_image(env)


@cocotb.test()
async def test_maint_mode_changes(dut):
    """A table swap in mid-command moves the engine's line operations to
    the new table's slots, and a region disabled in mid-command makes
    exactly the later line operations fail, with the first of them logged."""
    env = await start(dut, seed=69, watchdog=200_000)
    rng = random.Random(env.seed)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    lines = [shared_line(500 + index) for index in range(LONG_LINES)]
    env.watch_lines(lines)

    # Swap to a table without the engine, then to one with eight of its slots
    await dirty_lines(env, lines, 0x73)
    for table in (NO_ENGINE_TABLE, ENGINE_TABLE):
        await env.regs.set_shadow_table(table)
        command = by_address(MaintOp.CLEAN_POC, lines[0], lines[-1])
        await maint.start(command)
        await env.cycles(rng.randint(10, 100))
        await env.regs.swap()
        await maint.wait_done()
        expect_equal(env, "status after a swap", await maint.status(), DONE)
        expect_equal(env, "lines after a swap", (await maint.counters())[:2], (LONG_LINES, 0))
        maint.model.run(command)
        env.check_copies_against_model(lines)
        expect_equal(env, "active table", await env.regs.active_table(), table)
        await dirty_lines(env, lines, 0x74)

    # Disable the region in mid-command: a suffix of the lines fails with cause 3
    region = standard_regions()[0]
    command = by_address(MaintOp.CLEAN_PHYSICAL, lines[0], lines[-1])
    writes_before = len(env.dram.write_log)
    await maint.start(command)
    await env.cycles(rng.randint(60, 160))
    await env.regs.write(REGION + REGION_STRIDE * region.index, 0)
    await maint.wait_done()
    lines_done, errors, low, high = await maint.counters()
    expect_equal(env, "status after a region change", await maint.status(), DONE | ERROR)
    expect_equal(env, "lines after a region change", lines_done, LONG_LINES)
    first = ((high << 32) | (low & ~0x3F)) >> 6
    expect_equal(env, "cause of the first failing line", low & 3, 3)
    expect_equal(env, "failing lines are the suffix from the logged one", first + errors, lines[-1] + 1)
    done = first - lines[0]
    if not 0 < done < LONG_LINES:
        env.fail(f"the region change fell outside the command ({done} lines done before it)")
    env.log.info(f"{done} lines cleaned before the region was disabled")
    maint.model.run(Command(MaintOp.CLEAN_PHYSICAL, lines[0], lines[-1]), lines=done)
    check_prefix(env, maint, lines, done, writes_before, "region change")
    await env.regs.program_region(region)
    await final_image(env)


@cocotb.test()
async def test_maint_walk_abort(dut):
    """Aborts of an SLC clean by region at several points complete a prefix
    of the walk order. With one dirty line in each of the first sets, the
    lines that reach DRAM are exactly those of the first MAINT_LINES sets."""
    env = await start(dut, seed=70, watchdog=80_000)
    rng = random.Random(env.seed)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    lines = [best_effort_line(index) for index in range(WALK_SETS)]
    command = region_walk(MaintOp.SLC_CLEAN_REGION, 1)
    for attempt in range(WALK_ABORTS):
        for index, line in enumerate(lines):
            await io_write_step(env, index % 4, address_of(line), tagged_line(0x75 + attempt, index, line),
                                snoop=False)
        writes_before = len(env.dram.write_log)
        await maint.start(command)
        await env.cycles(rng.randint(40, 140))
        await maint.abort()
        await maint.wait_done()
        lines_done, errors, _, _ = await maint.counters()
        expect_equal(env, f"abort {attempt}: status", await maint.status(), DONE | ABORTED)
        if not 0 < lines_done < WALK_SETS:
            env.fail(f"abort {attempt} fell outside the walk: {lines_done} of {WALK_SETS} lines done")
        await env.cycles(100)
        written = sorted({item[1] for item in env.dram.write_log[writes_before:]})
        expect_equal(env, f"abort {attempt}: lines written", written, lines[:lines_done])
        maint.model.run(command, lines=lines_done)
        env.log.info(f"abort {attempt}: walk stopped after {lines_done} of {WALK_SETS} lines")
    await maint.probe(0, lines)
    await final_image(env)
