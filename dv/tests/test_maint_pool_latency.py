"""Pool build: the eight ports' latency bounds while the engine cleans their lines."""

import random

import cocotb

from lib.maint import DONE, MAINTENANCE, Maintenance, by_address, region_walk, way_walk
from lib.pool_env import PORT_HOSTS, SHARED_BASE, SHARED_LIMIT, NUM_PORTS, PoolEnv, expect_equal, line_at
from lib.pool_traffic import PoolTraffic
from lib.registers import RegionSetting
from model.maint_model import MaintOp

SLC_KIB = 32
LATENCY_CYCLES = 12_000
SHARED_LINES = 48
MIN_COMMANDS = 6


async def engine_loop(env, maint, rng, lines, until, counts):
    """Short commands back to back: two lines by address, or one way of the
    SLC, so that the engine keeps a line operation waiting in most slots."""
    while env.cycle < until:
        if rng.randrange(2):
            first = rng.randrange(len(lines) - 1)
            command = by_address(rng.choice((MaintOp.CLEAN_POC, MaintOp.CLEAN_PHYSICAL)), lines[first],
                                 lines[first + 1])
        else:
            command = way_walk(rng.choice((MaintOp.SLC_CLEAN_WAYS, MaintOp.SLC_CLEAN_INVALID_WAYS)),
                               1 << rng.randrange(8))
        await maint.start(command)
        await maint.wait_done(limit=40_000)
        expect_equal(env, f"{command.describe()}: status", await maint.status(), DONE)
        counts.append(command)


@cocotb.test()
async def test_maint_pool_latency(dut):
    """All eight ports run random single-line bursts on one region that the
    engine may reach, while the engine cleans those lines by address and
    walks the SLC. Every transaction must meet its port's bound, which
    counts one maintenance line operation, and after a final clean and
    invalidate DRAM must hold every line's newest value."""
    env = PoolEnv(dut, seed=206, watchdog=120_000, slc_kib=SLC_KIB)
    await env.init([RegionSetting(0, SHARED_BASE, SHARED_LIMIT, PORT_HOSTS | MAINTENANCE, shareable=False,
                                  time_critical=True)])
    rng = random.Random(env.seed)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    lines = [line_at(SHARED_BASE, index) for index in range(SHARED_LINES)]

    since = env.cycle
    end = env.cycle + LATENCY_CYCLES
    commands = []
    engine = cocotb.start_soon(engine_loop(env, maint, rng, lines, end, commands))
    traffic = [PoolTraffic(env, port, [(lines, 1)], 2060 + port, workers=16) for port in range(NUM_PORTS)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in traffic]
    for task in tasks:
        await task
    await engine
    await env.quiesce()
    rows = env.check_latency(since)
    for port, count, *_ in rows:
        if count < 100:
            env.fail(f"io{port} finished only {count} transactions beside the engine")
    if len(commands) < MIN_COMMANDS:
        env.fail(f"only {len(commands)} maintenance commands ran beside the ports")
    env.log.info(f"{len(commands)} maintenance commands beside {[agent.done for agent in traffic]} bursts")

    await maint.start(region_walk(MaintOp.SLC_CLEAN_INVALID_REGION, 0))
    await maint.wait_done()
    await env.quiesce()
    for line in lines:
        env.scoreboard.check_final(line, env.dram.line(line), where="DRAM")
    env.finish()
