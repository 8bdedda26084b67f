"""Review finding DR-17: a snoop that crosses an admitted write-back."""

import cocotb

from lib.chain_cases import admission_cycle, at_cycle, expect_no_timeouts, normal_timing, pin_log, round_of, \
    slow_chain, snoops_to
from lib.maint import CMD_START, MAINT_CMD, Maintenance, by_address
from lib.registers import CLUSTERS, RegionSetting
from lib.steps import SHARED_BASE, SHARED_LIMIT, cluster_step, expect_equal, expect_outcome, final_image, \
    shared_line, start
from model.encodings import MAINT_REQUESTER, Req, Snp, State, tagged_line
from model.maint_model import MaintOp

FIRST, SECOND, WRITER = 0, 2, 1
SPACING = 9
ROUNDS = 3


def region(way_mask):
    return RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | 1 << MAINT_REQUESTER, shareable=True,
                         time_critical=True, way_mask=way_mask)


@cocotb.test()
async def test_dr17_admitted_writeback(dut):
    """L is in no SLC way and dirty in cluster 1. Behind cluster 0's
    ReadShared of L wait cluster 2's ReadUnique, cluster 1's WriteBackFull
    of L and an engine clean of L to the PoC, admitted in that order while
    the ReadShared holds L. The ReadUnique's SnpUnique reaches cluster 1
    after the write-back was admitted, so the port must hand it the
    buffered line as dirty data and the write-back must not be lost or
    overwrite newer data. The round is repeated with the write-back
    admitted at other points of the chain."""
    env = await start(dut, regions=[region(0)], seed=217, watchdog=80_000)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    for number in range(ROUNDS):
        await one_round(env, maint, number)
    normal_timing(env)
    await expect_no_timeouts(env)
    await final_image(env)


async def one_round(env, maint, number):
    line = shared_line(300 + number)
    env.watch_lines([line])
    v1, v2 = tagged_line(0x17, 2 * number + 1, line), tagged_line(0x17, 2 * number + 2, line)

    # L dirty in the writer and in no SLC way, then every way open to fills
    env.track_model = True
    await env.regs.program_region(region(0))
    await cluster_step(env, WRITER, Req.READ_UNIQUE, line, store=v1)
    await env.quiesce()
    await env.regs.program_region(region(0xFF))
    await maint.program(by_address(MaintOp.CLEAN_POC, line, line))

    # The chain, one admission per slot in this order
    env.track_model = False
    slow_chain(env, [line])
    clusters = env.clusters
    begin = env.cycle + 4
    await at_cycle(env, begin)
    first = clusters[FIRST].request(Req.READ_SHARED, line)
    await at_cycle(env, begin + SPACING)
    second = clusters[SECOND].request(Req.READ_UNIQUE, line, store=v2)
    await at_cycle(env, begin + (2 + number) * SPACING)
    write_back = clusters[WRITER].request(Req.WRITE_BACK_FULL, line)
    await env.wait_until(lambda: admission_cycle(clusters[WRITER], write_back) is not None, 400,
                         "admission of the write-back")
    maint.watch.arm()
    maint.start_cycle = env.cycle
    await env.regs.write(MAINT_CMD, CMD_START)
    for txn in (first, second, write_back):
        await txn.finished.wait()
    await maint.wait_done(limit=4000)
    normal_timing(env)

    # The case must be the one we built
    admitted = admission_cycle(clusters[WRITER], write_back)
    crossing = snoops_to(env, WRITER, line, second.issue_cycle, second.end_cycle)
    crossing = [snoop for snoop in crossing if snoop.cycle > first.end_cycle]
    if not crossing or Snp(crossing[0].opcode) != Snp.UNIQUE:
        env.fail(f"round {number}: the ReadUnique did not snoop cluster {WRITER}: {crossing}")
    if admitted >= crossing[0].cycle:
        env.fail(f"round {number}: the write-back was admitted in cycle {admitted}, not before the SnpUnique "
                 f"of cycle {crossing[0].cycle}")
    freed = [cycle for cycle in clusters[WRITER].write_credit_cycles if cycle > write_back.issue_cycle]
    buffered = not freed or freed[0] > crossing[0].cycle
    env.log.info(f"round {number}: write-back sent {write_back.issue_cycle}, admitted {admitted}, line buffer "
                 f"freed {freed[0] if freed else None}, SnpUnique {crossing[0].cycle}, so the snoop "
                 f"{'met' if buffered else 'did not meet'} the buffered line")
    for name, txn in (("reader", first), ("ReadUnique", second), ("write-back", write_back)):
        pin_log(env, name, txn)

    # The model takes the requests in chain order. The reader's SnpShared
    # either found cluster 1 still dirty or met the write-back.
    model = env.model
    reader_snoops = snoops_to(env, WRITER, line, first.issue_cycle, first.end_cycle)
    write_first = not reader_snoops or write_back.issue_cycle < reader_snoops[0].cycle
    if write_first:
        model.issue_write(WRITER, Req.WRITE_BACK_FULL, line, v1)
    outcome = model.cluster_request(FIRST, Req.READ_SHARED, line)
    expect_outcome(env, f"round {number} reader", first, outcome)
    expect_equal(env, f"round {number} reader snoops", round_of(env, line, first.issue_cycle, first.end_cycle),
                 outcome.snoops)
    if not write_first:
        model.issue_write(WRITER, Req.WRITE_BACK_FULL, line, v1)
    model.admit_write(WRITER, line)
    outcome = model.cluster_request(SECOND, Req.READ_UNIQUE, line)
    expect_outcome(env, f"round {number} ReadUnique", second, outcome)
    expect_equal(env, f"round {number} ReadUnique gets v1", second.data == v1, True)
    expect_equal(env, f"round {number} ReadUnique snoops", round_of(env, line, first.end_cycle + 1, second.end_cycle),
                 outcome.snoops)
    if second.state in (State.UC, State.UD):
        model.note_store(SECOND, line, v2)
    outcome = model.cluster_request(WRITER, Req.WRITE_BACK_FULL, line)
    expect_outcome(env, f"round {number} write-back", write_back, outcome)
    result = maint.model.line_operation(MaintOp.CLEAN_POC, line)
    expect_equal(env, f"round {number} engine clean snoops",
                 round_of(env, line, second.end_cycle + 1, maint.watch.cycle), result.outcome.snoops)
    env.check_copies_against_model([line])
    env.track_model = True

    # The next reader gets v2 whatever the write-back did to the SLC
    txn, _ = await cluster_step(env, 3, Req.READ_SHARED, line)
    expect_equal(env, f"round {number} later reader gets v2", txn.data == v2, True)
    env.clusters[3].silent_evict(line)
