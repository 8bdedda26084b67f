"""Review finding DR-3: WriteCleanFull keeps the owner."""

import cocotb

from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, State, tagged_line


@cocotb.test()
async def test_dr03_writeclean_keeps_owner(dut):
    """WriteCleanFull leaves the writer as owner, so its later silent
    store is still snooped."""
    env = await start(dut, seed=63, watchdog=30_000)
    for round_index in range(3):
        line = shared_line(120 + round_index)
        env.watch_lines([line])
        writer, reader = env.clusters[round_index], env.clusters[round_index + 1]
        await cluster_step(env, writer.index, Req.READ_UNIQUE, line, store=tagged_line(0x10, 1, line))
        await cluster_step(env, writer.index, Req.WRITE_CLEAN_FULL, line)
        expect_equal(env, "writer after WriteCleanFull", writer.state(line), State.UC)
        v2 = tagged_line(0x10, 2, line)
        writer.store(line, v2)
        txn, outcome = await cluster_step(env, reader.index, Req.READ_SHARED, line)
        expect_equal(env, "owner snooped", outcome.snoops, {writer.index: Snp.SHARED})
        expect_equal(env, "reader gets the silent store", txn.data == v2, True)
    await final_image(env)
