"""Reset in the middle of a maintenance command under traffic."""

import random

import cocotb

from lib.maint import BUSY, DONE, MAINT_LINES, MAINT_STATUS, Maintenance, by_address, region_walk
from lib.registers import IRQ_STATUS, STATUS, STATUS_INIT_DONE
from lib.steps import best_effort_line, expect_equal, final_image, shared_line, standard_regions, start
from lib.traffic import ClusterTraffic, IoTraffic
from model.encodings import Req
from model.maint_model import MaintOp

LONG_LINES = 2048
CHECK_LINES = 24


async def traffic(env, seed, cycles, lines, io_lines):
    end = env.cycle + cycles
    agents = [ClusterTraffic(env, cluster, lines, seed * 10 + cluster, workers=2, gap=(0, 8))
              for cluster in range(4)]
    agents += [IoTraffic(env, port, io_lines[port], seed * 10 + 4 + port, workers=4, partial=True)
               for port in range(4)]
    return [cocotb.start_soon(agent.run(end)) for agent in agents]


async def reset_mid_command(dut, seed, early):
    """Reset while a long command runs under traffic. In the first cycle
    after reset the maintenance registers read zero with no interrupt and a
    cluster request goes out. Then a new command runs, started before init
    done when early is set."""
    env = await start(dut, seed=seed, watchdog=120_000)
    env.track_model = False
    rng = random.Random(env.seed)
    lines = [shared_line(600 + index) for index in range(CHECK_LINES)]
    io_lines = [[best_effort_line(128 * port + index) for index in range(16)] for port in range(4)]
    env.watch_lines(lines)

    for round_index in range(2):
        maint = Maintenance(env)
        await maint.enable_done_irq()
        tasks = await traffic(env, 73 + round_index, 100_000, lines, io_lines)
        command = by_address(MaintOp.CLEAN_POC, lines[0], lines[0] + LONG_LINES - 1) if round_index == 0 \
            else region_walk(MaintOp.SLC_CLEAN_INVALID_REGION, 1)
        await env.cycles(rng.randint(200, 600))
        await maint.start(command)
        await env.cycles(rng.randint(300, 900))
        if not await maint.status() & BUSY:
            env.fail(f"round {round_index}: the command ended before the reset")
        await env.reset(cycles=rng.randint(2, 9), at_falling=bool(round_index))

        # First cycle after reset: an APB read and a cluster request
        released = env.reset_cycle
        read = env.clusters[1].request(Req.READ_SHARED, lines[round_index])
        status_read = cocotb.start_soon(env.regs.read(MAINT_STATUS))
        if env.cycle != released:
            env.fail("first accesses after reset were not issued in the first cycle")
        expect_equal(env, "MAINT_STATUS after reset", await status_read, 0)
        expect_equal(env, "MAINT_LINES after reset", await env.regs.read(MAINT_LINES), 0)
        expect_equal(env, "IRQ_STATUS after reset", await env.regs.read(IRQ_STATUS), 0)

        # A command started before init done
        maint = Maintenance(env)
        await env.regs.program_region(standard_regions()[0])
        await maint.enable_done_irq()
        command = by_address(MaintOp.CLEAN_PHYSICAL, lines[0], lines[-1])
        if not early:
            await env.regs.wait_init()
        await maint.start(command)
        init_done = bool(await env.regs.read(STATUS) & STATUS_INIT_DONE)
        if init_done == early:
            env.fail(f"the command started {'after' if early else 'before'} init done")
        expect_equal(env, "status of a running command", await maint.status(), BUSY)
        for region in standard_regions()[1:]:
            await env.regs.program_region(region)
        await maint.wait_done()
        expect_equal(env, "status of the command after reset", await maint.status(), DONE)
        expect_equal(env, "lines of the command after reset", (await maint.counters())[:2], (CHECK_LINES, 0))
        await read.finished.wait()
        if read.issue_cycle - released < 512:
            env.fail(f"cluster request went out {read.issue_cycle - released} cycles after reset, before init")
        for task in tasks:
            await task
        env.log.info(f"round {round_index}: command done {maint.watch.cycle - released} cycles after reset")

    tasks = await traffic(env, 79, 3000, lines, io_lines)
    for task in tasks:
        await task
    await final_image(env, rng=rng)


@cocotb.test()
async def test_maint_reset(dut):
    await reset_mid_command(dut, 73, early=False)
