"""Tracker review: the CompAck timer at the largest contract the register holds."""

import cocotb

from lib.registers import COMPACK_TIMEOUT, IRQ_COMPACK_TIMEOUT, IRQ_STATUS
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, tagged_line

CONTRACT = 255
LATE = 700


@cocotb.test()
async def test_trk_compack_timeout_max(dut):
    """With COMPACK_TIMEOUT at 255 a cluster holds back its CompAck for
    700 cycles. The home must release the line after the contract, not
    when the CompAck finally comes, and raise the interrupt."""
    env = await start(dut, seed=96, watchdog=40_000)
    await env.regs.write(COMPACK_TIMEOUT, CONTRACT)
    line = shared_line(197)
    env.watch_lines([line])
    slow = env.clusters[0]
    slow.compack_hook = lambda agent, txn: LATE if txn.line == line else None
    first = slow.request(Req.READ_SHARED, line)
    await first.answered.wait()
    slow.compack_hook = None
    outcome = env.model.cluster_request(0, Req.READ_SHARED, line)
    expect_equal(env, "ReadShared", (first.state, first.data == outcome.data), (outcome.state, True))

    txn, outcome = await cluster_step(env, 1, Req.READ_UNIQUE, line, store=tagged_line(0x32, 1, line))
    expect_equal(env, "snoops", outcome.snoops, {0: Snp.UNIQUE})
    snooped = [snoop.cycle for cluster, snoop in env.snoops_between(first.end_cycle, line=line) if cluster == 0]
    waited = snooped[0] - first.end_cycle
    if waited <= CONTRACT:
        env.fail(f"cluster 0 was snooped {waited} cycles after its response, within the CompAck contract")
    if waited >= LATE:
        env.fail(f"the line was held {waited} cycles, until the late CompAck came, although the contract "
                 f"is {CONTRACT} cycles")
    await first.finished.wait()
    expect_equal(env, "CompAck timeout raised", await env.regs.read(IRQ_STATUS) & IRQ_COMPACK_TIMEOUT,
                 IRQ_COMPACK_TIMEOUT)
    await final_image(env)
