"""Review finding RV-1: write-back crossing a snoop on the wires."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, State, tagged_line


@cocotb.test()
async def test_rv1_wire_crossing(dut):
    """A cluster sends WriteBackFull of X in the cycle a SnpUnique of X
    reaches it and answers without data. The requester still gets the data."""
    env = await start(dut, seed=81, watchdog=30_000)
    for round_index, (writer, reader, opcode) in enumerate(
            [(0, 1, Req.READ_UNIQUE), (2, 3, Req.READ_UNIQUE), (1, 0, Req.CLEAN_UNIQUE),
             (3, 2, Req.MAKE_UNIQUE)]):
        line = shared_line(160 + round_index)
        env.watch_lines([line])
        v1 = tagged_line(0x20 + writer, 1, line)
        await cluster_step(env, writer, Req.READ_UNIQUE, line, store=v1)
        if opcode == Req.CLEAN_UNIQUE:
            # the reader holds SC, so the writer is SD and passes dirty data
            await cluster_step(env, reader, Req.READ_SHARED, line)

        crossed = []

        def hook(agent, snoop, line=line):
            if snoop.line != line:
                return None
            crossed.append(snoop)
            return SnoopPlan(delay=agent.rng.randint(1, 6), write_back_first=True)

        env.clusters[writer].snoop_hooks = [hook]
        txn, outcome = await cluster_step(env, reader, opcode, line)
        env.clusters[writer].snoop_hooks = []
        expect_equal(env, "crossing happened", len(crossed), 1)
        write_back = env.clusters[writer].history[-1]
        expect_equal(env, "write-back sent in the snoop's cycle",
                     (write_back.opcode, write_back.issue_cycle), (Req.WRITE_BACK_FULL, crossed[0].cycle))
        await write_back.finished.wait()
        back = env.model.cluster_request(writer, Req.WRITE_BACK_FULL, line)
        expect_equal(env, "write-back superseded in the model", back.superseded, True)

        if opcode == Req.MAKE_UNIQUE:
            expect_equal(env, "MakeUnique grant", txn.state, State.UCE)
            env.clusters[reader].silent_evict(line)
            later, _ = await cluster_step(env, writer, Req.READ_SHARED, line)
            expect_equal(env, "dirty data kept through MakeUnique", later.data, v1)
        elif opcode == Req.CLEAN_UNIQUE:
            expect_equal(env, "CleanUnique grant", txn.state, outcome.state)
            env.clusters[reader].store(line, tagged_line(0x30 + reader, 1, line))
        else:
            expect_equal(env, "reader gets the write-back data", (txn.data, txn.state), (v1, State.UD))
            env.clusters[reader].store(line, tagged_line(0x30 + reader, 1, line))
            later, snoop_map = await cluster_step(env, writer, Req.READ_SHARED, line)
            expect_equal(env, "new owner snooped", snoop_map.snoops, {reader: Snp.SHARED})
    await final_image(env)
