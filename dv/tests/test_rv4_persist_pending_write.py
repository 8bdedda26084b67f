"""Review finding RV-4 and DR-13: clean to physical storage."""

import cocotb

from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, tagged_line


@cocotb.test()
async def test_rv4_persist_pending_write(dut):
    """A line dirty in the SLC and in a cluster is cleaned to physical
    storage. The cluster data is merged first, exactly one DRAM write
    follows, and the response waits for its write response. A read of the
    line right behind it does not wait for that response."""
    env = await start(dut, seed=84, watchdog=30_000)
    for round_index in range(3):
        line = shared_line(220 + round_index)
        env.watch_lines([line])
        v1, v2 = tagged_line(0x20, 1, line), tagged_line(0x20, 2, line)
        await cluster_step(env, 0, Req.READ_UNIQUE, line, store=v1)
        await cluster_step(env, 0, Req.WRITE_BACK_FULL, line)
        await cluster_step(env, 0, Req.READ_UNIQUE, line, store=v2)

        writes = len([item for item in env.dram.write_log if item[1] == line])
        persist = env.clusters[1].request(Req.CLEAN_PHYSICAL, line)
        reader = None
        if round_index:
            await env.wait_until(lambda: persist.issue_cycle is not None, 200, "clean sent")
            reader = env.clusters[2].request(Req.READ_SHARED, line)
        await persist.finished.wait()
        outcome = env.model.cluster_request(1, Req.CLEAN_PHYSICAL, line)
        expect_equal(env, "snoop of the owner", {cluster: Snp(snoop.opcode) for cluster, snoop in
                                                 env.snoops_between(persist.issue_cycle, persist.end_cycle, line)},
                     outcome.snoops)
        logged = [item for item in env.dram.write_log if item[1] == line][writes:]
        expect_equal(env, "DRAM writes of the line", [item[2] == v2 for item in logged], [True])
        answered = [cycle for cycle, written in env.dram.response_log if written == line and cycle >= logged[0][0]]
        if not answered or persist.end_cycle <= answered[0]:
            env.fail("clean to physical storage answered before its DRAM write response")
        if reader is not None:
            await reader.finished.wait()
            env.model.cluster_request(2, Req.READ_SHARED, line)
            expect_equal(env, "read behind the clean", reader.data == v2, True)
    await final_image(env)
