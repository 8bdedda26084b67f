"""Review finding RV-5: a timed-out round keeps dirty data."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, Snp, State, tagged_line

LATE = 48


@cocotb.test()
async def test_rv5_timeout_keeps_dirty(dut):
    """In a round with two targets one cluster breaks the snoop contract
    while the other returns dirty data in time. The requester gets an error
    and the dirty data survives in the SLC."""
    env = await start(dut, seed=85, watchdog=40_000)
    line = shared_line(180)
    env.watch_lines([line])
    v1 = tagged_line(0x21, 1, line)

    # Cluster 1 owns v1 as SD, cluster 2 shares it
    await cluster_step(env, 1, Req.READ_UNIQUE, line, store=v1)
    await cluster_step(env, 2, Req.READ_SHARED, line)

    late = []

    def hook(agent, snoop):
        if snoop.line != line:
            return None
        late.append(snoop)
        return SnoopPlan(delay=LATE, late=True)

    env.clusters[2].snoop_hooks = [hook]
    requester = env.clusters[3]
    start_cycle = env.cycle
    txn = await requester.run_request(Req.READ_UNIQUE, line)
    outcome = env.model.cluster_request(3, Req.READ_UNIQUE, line, late={2})
    expect_equal(env, "timed-out ReadUnique", (txn.err, txn.state, txn.with_data),
                 (Err.NON_DATA, State.I, False))
    expect_equal(env, "model agrees", txn.err, outcome.err)
    expect_equal(env, "snoops", {cluster: Snp(snoop.opcode) for cluster, snoop in
                                 env.snoops_between(start_cycle, line=line)},
                 {1: Snp.UNIQUE, 2: Snp.UNIQUE})
    if txn.end_cycle - late[0].cycle > LATE:
        env.fail("the requester waited for the late cluster")
    expect_equal(env, "snoop timeout raised", await env.regs.read(IRQ_STATUS) & IRQ_SNOOP_TIMEOUT,
                 IRQ_SNOOP_TIMEOUT)

    # Once the late answer is in, the line serves v1 from the SLC
    await env.wait_until(lambda: not env.clusters[2].snoops_open, 200, "late answer sent")
    env.clusters[2].snoop_hooks = []
    await env.cycles(8)
    txn, outcome = await cluster_step(env, 0, Req.READ_SHARED, line)
    expect_equal(env, "dirty data kept", txn.data == v1, True)
    txn, _ = await cluster_step(env, 3, Req.READ_UNIQUE, line, store=tagged_line(0x23, 2, line))
    await env.regs.write(IRQ_STATUS, IRQ_SNOOP_TIMEOUT)
    expect_equal(env, "interrupt cleared", await env.regs.read(IRQ_STATUS) & IRQ_SNOOP_TIMEOUT, 0)
    await final_image(env)
