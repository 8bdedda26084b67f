"""Review finding DR-21: a DRAM read error passed along a chain."""

import cocotb

from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, State


@cocotb.test()
async def test_dr21_poisoned_pass(dut):
    """Clusters 0, 1 and 2 read line L together while DRAM fails every read
    of L, so the three reads queue on one chain. The first reads DRAM and
    gets the error, and the two behind it answer ErrData from the passed
    error without reading DRAM again. Once DRAM is healthy, the next read of
    L goes to DRAM and gets good data."""
    env = await start(dut, seed=89, watchdog=30_000)
    line = shared_line(211)
    env.watch_lines([line])

    env.dram.read_errors.add(line)
    reads = env.dram.reads_by_line.get(line, 0)
    txns = [env.clusters[cluster].request(Req.READ_SHARED if cluster != 1 else Req.READ_UNIQUE, line)
            for cluster in range(3)]
    for txn in txns:
        await txn.finished.wait()
    for cluster, txn in enumerate(txns):
        opcode = Req.READ_SHARED if cluster != 1 else Req.READ_UNIQUE
        outcome = env.model.cluster_request(cluster, opcode, line, dram_error=True)
        expect_equal(env, f"cluster {cluster} error", (txn.err, txn.state, txn.with_data),
                     (outcome.err, State.I, False))
        expect_equal(env, f"cluster {cluster} answered ErrData", txn.err, Err.DATA)
    ends = sorted(txn.end_cycle for txn in txns)
    starts = sorted(txn.issue_cycle for txn in txns)
    if starts[-1] >= ends[0]:
        env.fail(f"the reads did not overlap, so they formed no chain: issued {starts}, ended {ends}")
    expect_equal(env, "DRAM reads of L for the chain", env.dram.reads_by_line.get(line, 0) - reads, 1)

    env.dram.read_errors.clear()
    reads = env.dram.reads_by_line.get(line, 0)
    await cluster_step(env, 3, Req.READ_SHARED, line)
    if env.dram.reads_by_line.get(line, 0) == reads:
        env.fail("the read after the chain did not go to DRAM")
    await final_image(env)
