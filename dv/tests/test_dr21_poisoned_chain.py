"""Review finding DR-21: a DRAM read error on a same-line chain."""

import cocotb

from lib.chain_cases import at_cycle, expect_no_timeouts, normal_timing, pin_log, round_of, slow_chain
from lib.registers import CLUSTERS, DRAM_READ_LOG, IRQ_STATUS, RegionSetting
from lib.steps import SHARED_BASE, SHARED_LIMIT, cluster_step, expect_equal, expect_outcome, final_image, \
    shared_line, start
from model.encodings import MAINT_REQUESTER, Err, Req

SPACING = 9
IRQ_DRAM_READ_ERROR = 1 << 3
CHAIN = ((0, Req.READ_SHARED), (1, Req.READ_UNIQUE), (2, Req.READ_SHARED), (3, Req.READ_UNIQUE))


def regions():
    return [RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | 1 << MAINT_REQUESTER, shareable=True,
                          time_critical=True)]


@cocotb.test()
async def test_dr21_poisoned_chain(dut):
    """L is in no cache and its DRAM read fails. Four reads of L, one per
    cluster, are admitted one slot apart, so the last three wait on the
    chain behind the first. Every one must answer ErrData with no data and
    no grant, L must be read from DRAM exactly once, and once DRAM reads
    L again without error a read gets its value."""
    env = await start(dut, regions=regions(), seed=221, watchdog=40_000)
    line = shared_line(600)
    env.watch_lines([line])
    env.dram.read_errors.add(line)
    reads_before = env.dram.reads_by_line.get(line, 0)

    env.track_model = False
    slow_chain(env, [line])
    begin = env.cycle + 4
    txns = []
    for index, (cluster, opcode) in enumerate(CHAIN):
        await at_cycle(env, begin + SPACING * index)
        txns.append(env.clusters[cluster].request(opcode, line))
    for txn in txns:
        await txn.finished.wait()
    normal_timing(env)
    chain_reads = env.dram.reads_by_line.get(line, 0) - reads_before
    for (cluster, _), txn in zip(CHAIN, txns):
        pin_log(env, f"cluster {cluster}", txn)
    ends = [txn.end_cycle for txn in txns]
    if ends != sorted(ends):
        env.fail(f"the reads of L did not finish in admission order: {ends}")
    if txns[1].issue_cycle + 3 >= txns[0].end_cycle:
        env.fail("the second read went out too late to wait behind the first")

    # Errors against the model, in chain order
    start_cycle = begin
    for (cluster, opcode), txn in zip(CHAIN, txns):
        outcome = env.model.cluster_request(cluster, opcode, line, dram_error=True)
        expect_equal(env, f"cluster {cluster} {opcode.name} error", txn.err, Err.DATA)
        expect_outcome(env, f"cluster {cluster} {opcode.name}", txn, outcome)
        expect_equal(env, f"cluster {cluster} {opcode.name} snoops", round_of(env, line, start_cycle, txn.end_cycle),
                     outcome.snoops)
        start_cycle = txn.compack_cycle or txn.end_cycle
    env.check_copies_against_model([line])
    env.track_model = True

    status = await expect_no_timeouts(env, dram_read_error=True)
    log, logged_line = await env.regs.read_log(DRAM_READ_LOG)
    expect_equal(env, "DRAM read log", (log & 1, logged_line), (1, line))
    await env.regs.write(IRQ_STATUS, status & IRQ_DRAM_READ_ERROR)
    await env.regs.write(DRAM_READ_LOG, 1)

    # The line is readable once DRAM is
    env.dram.read_errors.discard(line)
    txn, _ = await cluster_step(env, 1, Req.READ_SHARED, line)
    expect_equal(env, "read after the errors", (txn.err, txn.data == env.dram.line(line)), (Err.OKAY, True))
    await final_image(env)

    env.log.info(f"DRAM reads of L on the chain: {chain_reads}")
    if chain_reads != 1:
        env.fail(f"{chain_reads} DRAM reads of L for a chain of {len(CHAIN)}, expected one: the entries behind "
                 f"the failed read must answer from the poisoned line")
