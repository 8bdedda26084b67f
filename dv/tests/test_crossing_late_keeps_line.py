"""Write-back crossings answered after the snoop contract."""

import cocotb

from lib.cluster_agent import SNOOP_CONTRACT, SnoopPlan
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, State, tagged_line


async def run_late_crossings(dut, seed, cases):
    """Each case is (writer, reader, opcode, delay). The writer holds a dirty
    line, sends WriteBackFull of it in the cycle the reader's snoop reaches
    it, and answers the snoop without data at t + delay."""
    env = await start(dut, seed=seed, watchdog=60_000)
    for index, (writer, reader, opcode, delay) in enumerate(cases):
        line = shared_line(1950 + 8 * seed + index)
        env.watch_lines([line])
        value = tagged_line(0x40 + writer, 1, line)
        await cluster_step(env, writer, Req.READ_UNIQUE, line, store=value)
        crossed = []

        def hook(agent, snoop, line=line, delay=delay):
            if snoop.line != line or crossed:
                return None
            crossed.append(snoop)
            return SnoopPlan(delay=delay, late=True, exact=True, write_back_first=True)

        env.clusters[writer].snoop_hooks = [hook]
        txn = await env.clusters[reader].run_request(opcode, line)
        outcome = env.model.cluster_request(reader, opcode, line, late={writer})
        what = f"{opcode.name} by cluster {reader} across a write-back answered at t + {delay}"
        expect_equal(env, f"{what}: crossing", len(crossed), 1)
        expect_equal(env, f"{what}: error", (txn.err, txn.state, txn.with_data),
                     (outcome.err, State.I, False))
        expect_equal(env, f"{what}: error by the specification", txn.err, Err.NON_DATA)
        expect_equal(env, f"{what}: snoop timeout", await env.regs.read(IRQ_STATUS) & IRQ_SNOOP_TIMEOUT,
                     IRQ_SNOOP_TIMEOUT)

        write_back = env.clusters[writer].history[-1]
        await write_back.finished.wait()
        expect_equal(env, f"{what}: write-back", (write_back.opcode, write_back.issue_cycle, write_back.err),
                     (Req.WRITE_BACK_FULL, crossed[0].cycle, Err.OKAY))
        wb_outcome = env.model.cluster_request(writer, Req.WRITE_BACK_FULL, line)
        expect_equal(env, f"{what}: write-back superseded in the model", wb_outcome.superseded, False)
        await env.wait_until(lambda agent=env.clusters[writer]: not agent.snoops_open, 200, "late answer")
        env.clusters[writer].snoop_hooks = []
        await env.cycles(8)
        await env.regs.write(IRQ_STATUS, IRQ_SNOOP_TIMEOUT)

        # The written-back line is what every later reader sees
        later, _ = await cluster_step(env, (reader + 2) % 4, Req.READ_SHARED, line)
        expect_equal(env, f"{what}: later read", later.data == value, True)
    await final_image(env)


@cocotb.test()
async def test_crossing_late_keeps_line(dut):
    """Reads and MakeUnique whose crossing is answered one or more cycles
    after the contract. The round times out, and the written-back line must
    still reach memory, so a later reader gets it."""
    await run_late_crossings(dut, 73, [
        (0, 1, Req.READ_UNIQUE, SNOOP_CONTRACT + 1),
        (2, 3, Req.MAKE_UNIQUE, SNOOP_CONTRACT + 1),
        (1, 2, Req.READ_UNIQUE, SNOOP_CONTRACT + 4),
        (3, 0, Req.READ_UNIQUE, SNOOP_CONTRACT + 8),
    ])
