"""Write-back crossings answered in the last cycle of the snoop contract."""

import cocotb

from lib.cluster_agent import SNOOP_CONTRACT, SnoopPlan
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS, SNOOP_LOG
from lib.steps import expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, tagged_line


@cocotb.test()
async def test_latency_edge_crossing(dut):
    """A cluster sends WriteBackFull of a dirty line in the cycle a snoop of
    that line reaches it, and answers the snoop without data in cycle
    t + 24. The contract is kept, so no round may time out and the reader
    gets the written-back data. Found by the stress test, where dirty lines
    were lost this way."""
    env = await start(dut, seed=59, watchdog=40_000)
    env.track_model = False
    cases = [(0, 1, Req.READ_UNIQUE), (2, 3, Req.READ_SHARED), (1, 2, Req.READ_UNIQUE), (3, 0, Req.MAKE_UNIQUE)]
    for index, (writer, reader, opcode) in enumerate(cases):
        line = shared_line(1900 + index)
        env.watch_lines([line])
        value = tagged_line(0x20 + writer, 1, line)
        await env.clusters[writer].read_unique(line, store=value)
        crossed = []

        def hook(agent, snoop, line=line):
            if snoop.line != line or crossed:
                return None
            crossed.append(snoop)
            return SnoopPlan(delay=SNOOP_CONTRACT, exact=True, write_back_first=True)

        env.clusters[writer].snoop_hooks = [hook]
        txn = await env.clusters[reader].run_request(opcode, line)
        env.clusters[writer].snoop_hooks = []
        write_back = env.clusters[writer].history[-1]
        await write_back.finished.wait()
        what = f"{opcode.name} by cluster {reader} across a write-back answered at t + {SNOOP_CONTRACT}"
        expect_equal(env, f"{what}: crossing", (len(crossed), write_back.opcode, write_back.issue_cycle),
                     (1, Req.WRITE_BACK_FULL, crossed[0].cycle))
        expect_equal(env, f"{what}: snoop answered on the edge",
                     max(crossed[0].response_cycle, crossed[0].last_beat_cycle or 0) - crossed[0].cycle,
                     SNOOP_CONTRACT)
        expect_equal(env, f"{what}: error", txn.err, Err.OKAY)
        expect_equal(env, f"{what}: snoop timeout", await env.regs.read(IRQ_STATUS) & IRQ_SNOOP_TIMEOUT, 0)
        if opcode == Req.MAKE_UNIQUE:
            env.clusters[reader].silent_evict(line)
        else:
            expect_equal(env, f"{what}: data", txn.data, value)
        if opcode != Req.READ_UNIQUE:
            later = await env.clusters[writer].run_request(Req.READ_SHARED, line)
            expect_equal(env, f"{what}: later read", (later.err, later.data), (Err.OKAY, value))
    expect_equal(env, "SNOOP_LOG", await env.regs.read(SNOOP_LOG), 0)
    await final_image(env)
