"""Accesses in the first cycle after reset: APB, home credits and an AXI read."""

import cocotb

from lib.env import Env
from lib.registers import ID, ID_VALUE, STATUS, STATUS_INIT_DONE
from lib.steps import cluster_step, expect_equal, final_image, shared_line, standard_regions
from model.encodings import LINE_BYTES, Req, State, address_of

WALK_CYCLES = 512


@cocotb.test()
async def test_reset_first_cycle(dut):
    env = Env(dut, seed=95, watchdog=8000)
    env.grant_delay = 0
    env.clusters[1].set_manual_credits(1, 1)
    await env.start()

    # The APB setup phase and the cluster's credits fall in the first cycle
    first = env.cycle
    expect_equal(env, "ID in the first cycle", await env.regs.read(ID), ID_VALUE)
    line = shared_line(12)
    axi_read = cocotb.start_soon(env.ports[0].read(address_of(shared_line(13)), LINE_BYTES))
    for region in standard_regions():
        await env.regs.program_region(region)
    await env.regs.wait_init()
    expect_equal(env, "init done", await env.regs.read(STATUS) & STATUS_INIT_DONE, STATUS_INIT_DONE)

    txn = env.clusters[1].request(Req.READ_SHARED, line)
    await env.wait_until(lambda: txn.finished.is_set(), 2000,
                         "ReadShared with the credits granted in the first cycle after reset")
    outcome = env.model.cluster_request(1, Req.READ_SHARED, line)
    expect_equal(env, "ReadShared", (txn.state, txn.data == outcome.data), (State.UC, True))
    result = await axi_read
    expect_equal(env, "AXI read from the first cycles", int(result.resp), 0)
    if txn.issue_cycle - first < WALK_CYCLES:
        env.fail("request credit before the walk ended")
    await cluster_step(env, 0, Req.READ_SHARED, line)
    await final_image(env)
