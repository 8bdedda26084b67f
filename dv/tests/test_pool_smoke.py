"""Pool build: reset, init, build registers, and one line written and read on every port."""

import cocotb

from lib.pool_env import NUM_PORTS, PORT_HOSTS, SHARED_BASE, SHARED_LIMIT, PoolEnv, expect_equal, line_at, \
    pool_reset_table
from lib.registers import ACTIVE_SLOT, BUILD, ID, ID_VALUE, SHADOW_SLOT, STATUS, STATUS_INIT_DONE, RegionSetting
from model.encodings import LINE_BYTES, NUM_SLOTS, AxiResp, address_of, tagged_line

SLC_KIB = 128
WALK_CYCLES = 256
INIT_SLACK = 8
POOL_BUILD = 1


@cocotb.test()
async def test_pool_smoke(dut):
    env = PoolEnv(dut, seed=201, watchdog=20_000, slc_kib=SLC_KIB)
    await env.start()

    # APB answers from the first cycle, and init ends after the walk
    expect_equal(env, "ID", await env.regs.read(ID), ID_VALUE)
    clear, done = await env.init_done_cycle()
    env.log.info(f"init done seen {done - env.reset_cycle} cycles after reset, still clear at "
                 f"{None if clear is None else clear - env.reset_cycle}")
    if done - env.reset_cycle < WALK_CYCLES:
        env.fail(f"init done {done - env.reset_cycle} cycles after reset, before the {WALK_CYCLES}-cycle walk")
    if clear is not None and clear - env.reset_cycle > WALK_CYCLES + INIT_SLACK + 4:
        env.fail(f"init done still clear {clear - env.reset_cycle} cycles after reset")

    # Build, status and the reset schedule of the pool
    build = await env.regs.read(BUILD)
    expect_equal(env, "BUILD", build, POOL_BUILD | ((SLC_KIB // 4) << 8))
    status = await env.regs.read(STATUS)
    expect_equal(env, "STATUS.init_done", status & STATUS_INIT_DONE, STATUS_INIT_DONE)
    table = pool_reset_table()
    expect_equal(env, "ACTIVE_SLOT", [await env.regs.read(ACTIVE_SLOT + 4 * slot) for slot in range(NUM_SLOTS)],
                 table)
    expect_equal(env, "SHADOW_SLOT", [await env.regs.read(SHADOW_SLOT + 4 * slot) for slot in range(NUM_SLOTS)],
                 table)

    # Before any region, every access is refused
    refused = await env.ports[3].read_burst(address_of(line_at(SHARED_BASE, 100)), LINE_BYTES, check=False)
    expect_equal(env, "read with no region", refused.resp, int(AxiResp.DECERR))

    await env.program([RegionSetting(0, SHARED_BASE, SHARED_LIMIT, PORT_HOSTS, shareable=False,
                                     time_critical=True)])

    # One full line written and read back on each port
    lines = [line_at(SHARED_BASE, 16 * port + 3) for port in range(NUM_PORTS)]
    for port, line in enumerate(lines):
        data = tagged_line(0x40 + port, 1, line)
        result = await env.ports[port].write_burst(address_of(line), data, ident=port)
        env.model.io_write_line(port, line, data, (1 << LINE_BYTES) - 1, False)
        expect_equal(env, f"io{port} write", result.resp, 0)
        result = await env.ports[port].read_burst(address_of(line), LINE_BYTES, ident=port)
        _, outcome = env.model.io_read_line(port, line, False)
        expect_equal(env, f"io{port} read", (result.resp, result.data), (0, outcome.data))

    # Each port reads the line of its neighbour, and an untouched line comes from DRAM
    for port in range(NUM_PORTS):
        line = lines[(port + 1) % NUM_PORTS]
        result = await env.ports[port].read_burst(address_of(line), LINE_BYTES, ident=port)
        expect_equal(env, f"io{port} reads the neighbour's line", result.data, env.model.poc_line(line))
    fresh = line_at(SHARED_BASE, 200)
    result = await env.ports[5].read_burst(address_of(fresh), LINE_BYTES)
    expect_equal(env, "untouched line", result.data, env.dram.line(fresh))

    await env.quiesce()
    rows = env.check_latency(since=0)
    env.log.info(f"smoke done at cycle {env.cycle}, {sum(row[1] for row in rows)} transactions measured")
    env.finish()
