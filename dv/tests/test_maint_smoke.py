"""Maintenance engine smoke test: one command of each kind, errors, refusal and abort."""

import cocotb

from lib.registers import IRQ_STATUS
from lib.steps import BEST_EFFORT_BASE, RESTRICTED_BASE, UNMAPPED_BASE, best_effort_line, cluster_step, \
    expect_equal, final_image, shared_line, start
from model.encodings import Req, State, address_of, line_of, tagged_line

MAINT_OP = 0xC00
MAINT_START_LO = 0xC04
MAINT_START_HI = 0xC08
MAINT_END_LO = 0xC0C
MAINT_END_HI = 0xC10
MAINT_CMD = 0xC14
MAINT_STATUS = 0xC18
MAINT_LINES = 0xC1C
MAINT_ERRORS = 0xC20
MAINT_ERROR_LO = 0xC24
MAINT_ERROR_HI = 0xC28

CLEAN_PHYSICAL = 1
CLEAN_POC = 0
SLC_CLEAN_REGION = 4
SLC_CLEAN_WAYS = 6
SLC_CLEAN_INV_WAYS = 7

BUSY, DONE, ABORTED, REFUSED, ERROR = 1, 2, 4, 8, 16
IRQ_MAINT_DONE = 1 << 5
IRQ_MAINT_ERROR = 1 << 6


async def program(env, op, first=0, last=0, region=0, ways=0):
    regs = env.regs
    await regs.write(MAINT_OP, op | (region << 8) | (ways << 16))
    await regs.write(MAINT_START_LO, address_of(first) & 0xFFFF_FFC0)
    await regs.write(MAINT_START_HI, address_of(first) >> 32)
    await regs.write(MAINT_END_LO, address_of(last) & 0xFFFF_FFC0)
    await regs.write(MAINT_END_HI, address_of(last) >> 32)


async def wait_done(env, limit=40_000):
    begin = env.cycle
    while True:
        status = await env.regs.read(MAINT_STATUS)
        if not status & BUSY:
            return status
        if env.cycle - begin > limit:
            env.fail(f"maintenance command still busy after {limit} cycles")


async def run(env, op, **fields):
    await program(env, op, **fields)
    await env.regs.write(MAINT_CMD, 1)
    return await wait_done(env)


@cocotb.test()
async def test_maint_smoke(dut):
    env = await start(dut, seed=61, watchdog=200_000)
    regs = env.regs

    # Clean to physical storage of a line dirty in a cluster: DRAM holds the
    # cluster's data when the command reports done, and the owner lost its copy
    line = shared_line(5)
    value = tagged_line(0x31, 1, line)
    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=value)
    env.track_model = False
    status = await run(env, CLEAN_PHYSICAL, first=line - 1, last=line + 2)
    expect_equal(env, "STATUS after clean to physical storage", status, DONE)
    expect_equal(env, "DRAM at done", env.dram.line(line), value)
    expect_equal(env, "owner after the clean", env.clusters[0].state(line), State.I)
    expect_equal(env, "lines", await regs.read(MAINT_LINES), 4)
    expect_equal(env, "IRQ_STATUS", await regs.read(IRQ_STATUS), IRQ_MAINT_DONE)
    await regs.write(IRQ_STATUS, IRQ_MAINT_DONE)

    # SLC clean of region 1 writes a dirty SLC line to DRAM
    other = best_effort_line(7)
    data = bytes(range(64))
    await env.ports[1].write(address_of(other), data)
    status = await run(env, SLC_CLEAN_REGION, region=1)
    expect_equal(env, "STATUS after SLC clean", status, DONE)
    expect_equal(env, "SLC clean lines", await regs.read(MAINT_LINES), 1)
    expect_equal(env, "DRAM after SLC clean", env.dram.line(other), data)

    # SLC clean and invalidate of every way: the next read misses the SLC
    status = await run(env, SLC_CLEAN_INV_WAYS, ways=0xFF)
    expect_equal(env, "STATUS after SLC invalidate", status, DONE)
    if await regs.read(MAINT_LINES) < 2:
        env.fail("SLC clean and invalidate found fewer than the two lines written")
    reads = env.dram.reads_by_line.get(other, 0)
    result = await env.ports[1].read(address_of(other), 64)
    expect_equal(env, "read after invalidate", result.data, data)
    expect_equal(env, "DRAM reads of the invalidated line", env.dram.reads_by_line.get(other, 0), reads + 1)

    # Lines in no region and in a region that excludes requester 8 fail and are counted
    await regs.write(IRQ_STATUS, 0x7F)
    bad = line_of(UNMAPPED_BASE) + 2
    status = await run(env, CLEAN_POC, first=bad, last=bad + 1)
    expect_equal(env, "STATUS after failing lines", status, DONE | ERROR)
    expect_equal(env, "errors", await regs.read(MAINT_ERRORS), 2)
    expect_equal(env, "first failing line", await regs.read(MAINT_ERROR_LO), (address_of(bad) & 0xFFFF_FFC0) | 3)
    expect_equal(env, "first failing line, high", await regs.read(MAINT_ERROR_HI), 0)
    expect_equal(env, "IRQ_STATUS", await regs.read(IRQ_STATUS), IRQ_MAINT_DONE | IRQ_MAINT_ERROR)
    restricted = line_of(RESTRICTED_BASE)
    await run(env, CLEAN_POC, first=restricted, last=restricted)
    expect_equal(env, "host mask error", await regs.read(MAINT_ERROR_LO) & 3, 2)

    # A start while busy is refused, and an abort leaves a prefix done
    first = line_of(BEST_EFFORT_BASE)
    await program(env, CLEAN_POC, first=first, last=first + 4095)
    await regs.write(MAINT_CMD, 1)
    await env.cycles(200)
    await regs.write(MAINT_CMD, 1)
    expect_equal(env, "refused", await regs.read(MAINT_STATUS), BUSY | REFUSED)
    await regs.write(MAINT_CMD, 2)
    status = await wait_done(env)
    expect_equal(env, "STATUS after abort", status, DONE | ABORTED | REFUSED)
    lines = await regs.read(MAINT_LINES)
    if not 0 < lines < 4096:
        env.fail(f"aborted command completed {lines} lines")
    env.log.info(f"aborted after {lines} lines")

    # An abort in the middle of a walk, and a walk right after it that sees
    # the line written in between
    await program(env, SLC_CLEAN_WAYS, ways=0xFF)
    await regs.write(MAINT_CMD, 1)
    await env.cycles(101)
    await regs.write(MAINT_CMD, 2)
    status = await wait_done(env)
    expect_equal(env, "STATUS after an aborted walk", status, DONE | ABORTED)
    late = best_effort_line(9)
    await env.ports[2].write(address_of(late), bytes(range(64, 128)))
    status = await run(env, SLC_CLEAN_WAYS, ways=0xFF)
    expect_equal(env, "STATUS after the next walk", status, DONE)
    expect_equal(env, "lines of the next walk", await regs.read(MAINT_LINES), 1)
    expect_equal(env, "DRAM after the next walk", env.dram.line(late), bytes(range(64, 128)))

    await final_image(env)
