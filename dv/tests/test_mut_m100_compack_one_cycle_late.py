"""Mutant m100: a CompAck one cycle after its contract is a timeout."""

import cocotb

from lib.cluster_agent import COMPACK_CONTRACT
from lib.registers import IRQ_COMPACK_TIMEOUT, IRQ_STATUS
from lib.steps import expect_equal, final_image, shared_line, start
from model.encodings import Req, tagged_line


@cocotb.test()
async def test_mut_m100_compack_one_cycle_late(dut):
    """Cluster 0 sends the CompAck of a read one cycle after the end of its
    contract, and cluster 1 then reads the line unique. The home must log
    the CompAck timeout, and the same pair with the CompAck on the contract's
    last cycle must log nothing."""
    env = await start(dut, seed=100, watchdog=40_000)
    slow = env.clusters[0]

    for delay, expected in ((COMPACK_CONTRACT + 1, IRQ_COMPACK_TIMEOUT), (COMPACK_CONTRACT, 0)):
        line = shared_line(300 + delay)
        env.watch_lines([line])
        slow.compack_hook = lambda agent, txn, line=line, delay=delay: delay if txn.line == line else None
        first = slow.request(Req.READ_SHARED, line)
        await first.answered.wait()
        second = env.clusters[1].request(Req.READ_UNIQUE, line)
        await first.finished.wait()
        await second.finished.wait()
        slow.compack_hook = None

        outcome = env.model.cluster_request(0, Req.READ_SHARED, line)
        expect_equal(env, "ReadShared", (first.state, first.data == outcome.data), (outcome.state, True))
        outcome = env.model.cluster_request(1, Req.READ_UNIQUE, line)
        expect_equal(env, "ReadUnique", (second.state, second.data == outcome.data), (outcome.state, True))
        env.clusters[1].store(line, tagged_line(0x64, delay, line))

        expect_equal(env, f"CompAck timeout after a CompAck {delay} cycles after the last beat",
                     await env.regs.read(IRQ_STATUS) & IRQ_COMPACK_TIMEOUT, expected)
        await env.regs.write(IRQ_STATUS, IRQ_COMPACK_TIMEOUT)
    await final_image(env)
