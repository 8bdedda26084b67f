"""Maintenance engine in the pool build, where no operation snoops."""

import cocotb

from lib.maint import MAINTENANCE, Maintenance, by_address, region_walk, way_walk
from lib.pool_env import NUM_PORTS, PORT_HOSTS, SHARED_BASE, SHARED_LIMIT, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, \
    PoolEnv, expect_equal, line_at
from lib.registers import RegionSetting
from model.encodings import LINE_BYTES, address_of, tagged_line
from model.maint_model import MaintOp

LINES = 16
FULL_STROBE = (1 << LINE_BYTES) - 1


async def write_lines(env, lines, writer):
    for index, line in enumerate(lines):
        port = index % NUM_PORTS
        data = tagged_line(writer, index, line)
        result = await env.ports[port].write_burst(address_of(line), data, ident=port)
        expect_equal(env, f"write of {line:#x}", result.resp, 0)
        env.model.io_write_line(port, line, data, FULL_STROBE, False)


@cocotb.test()
async def test_maint_pool(dut):
    """Written lines are dirty in the SLC only. Clean to PoC, clean and
    invalidate and invalidate change nothing, clean to physical storage
    writes them to DRAM by done, the SLC walks clean and drop them, and a
    region closed to the engine makes its lines fail."""
    env = PoolEnv(dut, seed=205, watchdog=200_000)
    await env.init([
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, PORT_HOSTS | MAINTENANCE, shareable=False, time_critical=True),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, PORT_HOSTS, shareable=False, time_critical=False),
    ])
    maint = Maintenance(env)
    await maint.enable_done_irq()
    lines = [line_at(SHARED_BASE, 3 * index) for index in range(LINES)]
    await write_lines(env, lines, 0x81)

    for op in (MaintOp.CLEAN_POC, MaintOp.CLEAN_INVALID, MaintOp.INVALIDATE):
        writes = len(env.dram.write_log)
        await maint.run_checked(by_address(op, lines[0], lines[-1]))
        expect_equal(env, f"{op.name}: DRAM writes", len(env.dram.write_log), writes)
    await maint.probe(1, lines[::2])
    await maint.run_checked(by_address(MaintOp.CLEAN_PHYSICAL, lines[0], lines[-1]))

    await write_lines(env, lines, 0x82)
    await maint.run_checked(region_walk(MaintOp.SLC_CLEAN_REGION, 0))
    await write_lines(env, lines[::2], 0x83)
    await maint.run_checked(way_walk(MaintOp.SLC_CLEAN_INVALID_WAYS, 0xFF))
    await maint.probe(2, lines)
    await write_lines(env, lines[1::2], 0x84)
    await maint.run_checked(way_walk(MaintOp.SLC_CLEAN_WAYS, 0xFF))
    await maint.run_checked(region_walk(MaintOp.SLC_CLEAN_INVALID_REGION, 0))
    await maint.probe(3, lines)

    closed = [line_at(BEST_EFFORT_BASE, index) for index in range(4)]
    await write_lines(env, closed, 0x85)
    # The two lines ahead of the closed region end the shared region
    result, _ = await maint.run_checked(by_address(MaintOp.CLEAN_PHYSICAL, closed[0] - 2, closed[-1]))
    expect_equal(env, "failing lines", result.errors, len(closed))
    result, _ = await maint.run_checked(region_walk(MaintOp.SLC_CLEAN_REGION, 1))
    expect_equal(env, "failing lines of a walk in a closed region", result.errors, len(closed))
    env.finish()
