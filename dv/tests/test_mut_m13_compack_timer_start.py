"""Mutant m13: the CompAck timer starts at the last response beat."""

import cocotb

from lib.cluster_agent import COMPACK_CONTRACT
from lib.registers import IRQ_COMPACK_TIMEOUT, IRQ_STATUS
from lib.steps import expect_equal, final_image, shared_line, start
from model.encodings import Req, tagged_line


@cocotb.test()
async def test_mut_m13_compack_timer_start(dut):
    """Cluster 0 reads a line from DRAM and sends its CompAck at the end of
    its contract, while a ReadUnique of cluster 1 waits behind it on the
    line. The snoop of cluster 0 must follow the CompAck, and no CompAck
    timeout is raised, however long the read took before its response."""
    env = await start(dut, seed=113, watchdog=40_000)
    line = shared_line(213)
    env.watch_lines([line])
    slow = env.clusters[0]
    slow.compack_hook = lambda agent, txn: COMPACK_CONTRACT if txn.line == line else None

    # The ReadUnique queues behind the read before the read is answered
    first = slow.request(Req.READ_SHARED, line)
    await env.cycles(2)
    second = env.clusters[1].request(Req.READ_UNIQUE, line)
    await first.finished.wait()
    await second.finished.wait()

    # Both against the model, in admission order
    outcome = env.model.cluster_request(0, Req.READ_SHARED, line)
    expect_equal(env, "ReadShared", (first.state, first.data == outcome.data), (outcome.state, True))
    outcome = env.model.cluster_request(1, Req.READ_UNIQUE, line)
    expect_equal(env, "ReadUnique", (second.state, second.data == outcome.data), (outcome.state, True))
    env.clusters[1].store(line, tagged_line(0x13, 1, line))

    expect_equal(env, "CompAck timeout", await env.regs.read(IRQ_STATUS) & IRQ_COMPACK_TIMEOUT, 0)
    await final_image(env)
