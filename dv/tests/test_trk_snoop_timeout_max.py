"""Tracker review: the snoop contract timer at the largest contract the register holds."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS, SNOOP_TIMEOUT
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, State, tagged_line

CONTRACT = 255
LATE = 700
# Snoop path into the cluster, crossing replay and response path back
ALLOWANCE = 40


@cocotb.test()
async def test_trk_snoop_timeout_max(dut):
    """With SNOOP_TIMEOUT at 255 an owner stalls its snoop answer for 700
    cycles. The round must end as timed out after the contract, so the
    requester gets an error long before the late answer."""
    env = await start(dut, seed=97, watchdog=40_000)
    await env.regs.write(SNOOP_TIMEOUT, CONTRACT)
    line = shared_line(198)
    env.watch_lines([line])
    owner = env.clusters[1]
    await cluster_step(env, 1, Req.READ_UNIQUE, line, store=tagged_line(0x33, 1, line))

    stalled = []

    def hook(agent, snoop):
        if snoop.line != line or stalled:
            return None
        stalled.append(snoop)
        return SnoopPlan(delay=LATE, late=True, hold_state=True)

    owner.snoop_hooks = [hook]
    txn = await env.clusters[0].run_request(Req.READ_SHARED, line)
    waited = txn.end_cycle - stalled[0].cycle
    if waited > CONTRACT + ALLOWANCE:
        env.fail(f"the requester waited {waited} cycles for the stalled owner, over the contract of "
                 f"{CONTRACT} cycles")
    expect_equal(env, "timed-out ReadShared", (txn.err, txn.state, txn.with_data),
                 (Err.NON_DATA, State.I, False))
    expect_equal(env, "snoop timeout raised", await env.regs.read(IRQ_STATUS) & IRQ_SNOOP_TIMEOUT,
                 IRQ_SNOOP_TIMEOUT)
    await env.wait_until(lambda: stalled[0].response_cycle is not None, LATE + 100, "late answer")
    owner.snoop_hooks = []
    await final_image(env)
