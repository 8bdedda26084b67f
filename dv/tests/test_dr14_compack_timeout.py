"""Review finding DR-14: CompAck timeout."""

import cocotb

from lib.cluster_agent import COMPACK_CONTRACT
from lib.registers import IRQ_COMPACK_TIMEOUT, IRQ_STATUS
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, tagged_line

LATE = 40


@cocotb.test()
async def test_dr14_compack_timeout(dut):
    """A cluster holds back its CompAck. The home releases the line
    after the CompAck contract and raises the interrupt, and the next
    request on the line completes."""
    env = await start(dut, seed=69, watchdog=40_000)
    line = shared_line(191)
    env.watch_lines([line])
    slow = env.clusters[0]
    slow.compack_hook = lambda agent, txn: LATE if txn.line == line else None
    first = slow.request(Req.READ_SHARED, line)
    await first.answered.wait()
    slow.compack_hook = None
    outcome = env.model.cluster_request(0, Req.READ_SHARED, line)
    expect_equal(env, "ReadShared", (first.state, first.data == outcome.data), (outcome.state, True))

    # The next request must not wait for the CompAck that comes 40 cycles late
    txn, outcome = await cluster_step(env, 1, Req.READ_UNIQUE, line, store=tagged_line(0x31, 1, line))
    expect_equal(env, "snoops", outcome.snoops, {0: Snp.UNIQUE})
    await first.finished.wait()
    snooped = [snoop.cycle for cluster, snoop in env.snoops_between(first.end_cycle, line=line) if cluster == 0]
    if snooped and snooped[0] <= first.end_cycle + COMPACK_CONTRACT:
        env.fail(f"cluster 0 was snooped {snooped[0] - first.end_cycle} cycles after its response, "
                 f"before the CompAck timeout")
    if snooped and snooped[0] >= first.end_cycle + LATE:
        env.fail(f"cluster 0 was snooped {snooped[0] - first.end_cycle} cycles after its response, "
                 f"so the line waited for the late CompAck")
    expect_equal(env, "CompAck timeout raised", await env.regs.read(IRQ_STATUS) & IRQ_COMPACK_TIMEOUT,
                 IRQ_COMPACK_TIMEOUT)
    await env.regs.write(IRQ_STATUS, IRQ_COMPACK_TIMEOUT)
    expect_equal(env, "interrupt cleared", await env.regs.read(IRQ_STATUS) & IRQ_COMPACK_TIMEOUT, 0)
    await final_image(env)
