"""Reset, init, one region, one cluster read and one AXI write and read."""

import cocotb

from lib.env import Env
from lib.registers import ALL_REQUESTERS, ID, ID_VALUE, STATUS, STATUS_INIT_DONE, RegionSetting
from lib.steps import SHARED_BASE, SHARED_LIMIT, cluster_step, expect_equal, final_image, io_read_step, \
    io_write_step, shared_line
from model.encodings import Req, State, address_of, initial_line

WALK_CYCLES = 512
INIT_SLACK = 8


@cocotb.test()
async def test_smoke(dut):
    env = Env(dut, seed=1, watchdog=20_000)
    await env.start()

    # APB works from the first cycle and init ends after the walk
    expect_equal(env, "ID", await env.regs.read(ID), ID_VALUE)
    waited = await env.regs.wait_init()
    released = env.reset_cycle
    env.log.info(f"init done seen {env.cycle - released} cycles after reset")
    if env.cycle - released < WALK_CYCLES:
        env.fail(f"init done after {env.cycle - released} cycles, before the {WALK_CYCLES}-cycle walk")
    status = await env.regs.read(STATUS)
    expect_equal(env, "STATUS.init_done", status & STATUS_INIT_DONE, STATUS_INIT_DONE)
    if waited > WALK_CYCLES + INIT_SLACK + 40:
        env.fail(f"init done took {waited} cycles")

    # Every cluster port hands out its request and write-back credits
    await env.cycles(20)
    for agent in env.clusters:
        expect_equal(env, f"{agent.name} request credits", agent.request_credits, 4)
        expect_equal(env, f"{agent.name} write-back credits", agent.write_credits, 2)

    await env.regs.program_region(RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS,
                                                shareable=True, time_critical=True))

    line = shared_line(3)
    txn, _ = await cluster_step(env, 0, Req.READ_SHARED, line)
    expect_equal(env, "ReadShared state", txn.state, State.UC)
    expect_equal(env, "ReadShared data", txn.data, initial_line(line))

    other = shared_line(9)
    await io_write_step(env, 0, address_of(other) + 16, bytes(range(32)))
    await io_read_step(env, 0, address_of(other), 64)

    await final_image(env)
    env.report_latency()
