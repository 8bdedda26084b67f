"""Pool build: clean to physical storage, SLC clean and invalidate, and failing lines of the maintenance engine."""

import cocotb

from lib.pool_env import SHARED_BASE, SHARED_LIMIT, UNMAPPED_BASE, PoolEnv, expect_equal, line_at
from lib.registers import IRQ_STATUS, RegionSetting
from model.encodings import LINE_BYTES, address_of, line_of, tagged_line
from test_maint_smoke import BUSY, CLEAN_PHYSICAL, DONE, ERROR, IRQ_MAINT_DONE, IRQ_MAINT_ERROR, \
    MAINT_ERROR_LO, MAINT_ERRORS, MAINT_LINES, SLC_CLEAN_INV_WAYS, run

ALL_HOSTS = 0x1FF


@cocotb.test()
async def test_pool_maint_smoke(dut):
    env = PoolEnv(dut, seed=205, watchdog=100_000)
    await env.init([RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_HOSTS, shareable=False,
                                  time_critical=True)])
    regs = env.regs

    # A full line written by a port sits dirty in the SLC until the clean
    line = line_at(SHARED_BASE, 40)
    data = tagged_line(0x52, 1, line)
    result = await env.ports[2].write_burst(address_of(line), data, ident=2)
    env.model.io_write_line(2, line, data, (1 << LINE_BYTES) - 1, False)
    expect_equal(env, "write", result.resp, 0)
    if env.dram.line(line) == data:
        env.fail("the written line reached DRAM before any clean")
    status = await run(env, CLEAN_PHYSICAL, first=line - 1, last=line + 1)
    expect_equal(env, "STATUS after clean to physical storage", status & ~BUSY, DONE)
    expect_equal(env, "DRAM at done", env.dram.line(line), data)
    expect_equal(env, "lines", await regs.read(MAINT_LINES), 3)

    # Clean and invalidate every way, then the line comes from DRAM again
    status = await run(env, SLC_CLEAN_INV_WAYS, ways=0xFF)
    expect_equal(env, "STATUS after SLC invalidate", status, DONE)
    before = env.dram.reads_by_line.get(line, 0)
    result = await env.ports[5].read_burst(address_of(line), LINE_BYTES, ident=5)
    expect_equal(env, "read after invalidate", (result.resp, result.data), (0, data))
    expect_equal(env, "DRAM reads after invalidate", env.dram.reads_by_line.get(line, 0), before + 1)

    # Lines in no region fail
    bad = line_of(UNMAPPED_BASE)
    status = await run(env, CLEAN_PHYSICAL, first=bad, last=bad + 2)
    expect_equal(env, "STATUS after failing lines", status, DONE | ERROR)
    expect_equal(env, "errors", await regs.read(MAINT_ERRORS), 3)
    expect_equal(env, "first failing line", await regs.read(MAINT_ERROR_LO), (address_of(bad) & 0xFFFF_FFC0) | 3)
    expect_equal(env, "IRQ_STATUS", await regs.read(IRQ_STATUS) & (IRQ_MAINT_DONE | IRQ_MAINT_ERROR),
                 IRQ_MAINT_DONE | IRQ_MAINT_ERROR)

    await env.quiesce()
    env.finish()
