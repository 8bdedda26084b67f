"""Review finding DR-21: a cluster CMO at the end of a same-line chain, against its bound."""

import cocotb

from lib.bounds import line_bound, reset_table
from lib.chain_cases import admission_cycle, at_cycle, expect_no_timeouts, normal_timing, pin_log, round_of, \
    slow_chain, snoops_to
from lib.maint import CMD_START, MAINT_CMD, Maintenance, by_address
from lib.registers import CLUSTERS, MAX_LATENCY, RegionSetting
from lib.steps import SHARED_BASE, SHARED_LIMIT, expect_equal, expect_outcome, final_image, shared_line, start
from model.encodings import MAINT_REQUESTER, Req, Snp, tagged_line
from model.maint_model import MaintOp

MEASURED = 0
ENGINE_GAP = 24
SPACING = 9
CMOS = (Req.CLEAN_SHARED, Req.CLEAN_PHYSICAL)


def regions():
    return [RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | 1 << MAINT_REQUESTER, shareable=True,
                          time_critical=True)]


@cocotb.test()
async def test_dr21_cmo_chain_latency(dut):
    """Behind cluster 1's ReadUnique of L wait the engine's clean of L, a
    ReadUnique from clusters 2 and 3, and cluster 0's CleanShared (then,
    in a second round, clean to physical storage) of L. Each ReadUnique
    stores, so the CMO's own round takes cluster 3's dirty line into the
    SLC before it answers. Every snoop of L is answered on the contract's
    edge and CompAck in its last cycle. The CMO's latency must stay within
    cluster 0's bound, with the persist wait for clean to physical storage."""
    env = await start(dut, regions=regions(), seed=222, watchdog=60_000)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    for number, opcode in enumerate(CMOS):
        await one_round(env, maint, number, opcode)
    await expect_no_timeouts(env)
    await final_image(env)


async def one_round(env, maint, number, opcode):
    line = shared_line(640 + number)
    env.watch_lines([line])
    clusters = env.clusters
    values = {cluster: tagged_line(0x21, 4 * number + cluster, line) for cluster in (1, 2, 3)}
    await maint.program(by_address(MaintOp.CLEAN_POC, line, line))
    await env.regs.write(MAX_LATENCY, 0)

    env.track_model = False
    slow_chain(env, [line])
    begin = env.cycle + 4
    await at_cycle(env, begin)
    first = clusters[1].request(Req.READ_UNIQUE, line, store=values[1])
    await env.wait_until(lambda: admission_cycle(clusters[1], first) is not None, 200, "admission of the first read")
    maint.watch.arm()
    maint.start_cycle = env.cycle
    await env.regs.write(MAINT_CMD, CMD_START)
    engine_start = env.cycle
    await at_cycle(env, engine_start + ENGINE_GAP)
    second = clusters[2].request(Req.READ_UNIQUE, line, store=values[2])
    await at_cycle(env, engine_start + ENGINE_GAP + SPACING)
    third = clusters[3].request(Req.READ_UNIQUE, line, store=values[3])
    await at_cycle(env, engine_start + ENGINE_GAP + 2 * SPACING)
    cmo = clusters[MEASURED].request(opcode, line)
    for txn in (first, second, third, cmo):
        await txn.finished.wait()
    await maint.wait_done(limit=4000)
    normal_timing(env)
    for name, txn in (("cluster 1", first), ("cluster 2", second), ("cluster 3", third), ("cluster 0", cmo)):
        pin_log(env, name, txn)

    # The order we built: the engine snoops cluster 1 before cluster 2's
    # ReadUnique runs, and the CMO snoops cluster 3 last
    engine = snoops_to(env, 1, line, first.compack_cycle, second.end_cycle)
    if not engine or Snp(engine[0].opcode) != Snp.CLEAN_INVALID:
        env.fail(f"round {number}: the engine's clean did not snoop cluster 1 ahead of cluster 2: {engine}")
    ends = [first.end_cycle, second.end_cycle, third.end_cycle, cmo.end_cycle]
    if ends != sorted(ends):
        env.fail(f"round {number}: the chain did not finish in order: {ends}")
    own = snoops_to(env, 3, line, third.compack_cycle, cmo.end_cycle)
    if not own or Snp(own[0].opcode) != Snp.CLEAN_INVALID:
        env.fail(f"round {number}: the {opcode.name} did not snoop cluster 3: {own}")

    # Model in chain order
    model = env.model
    outcome = model.cluster_request(1, Req.READ_UNIQUE, line)
    expect_outcome(env, f"round {number} cluster 1", first, outcome)
    model.note_store(1, line, values[1])
    result = maint.model.line_operation(MaintOp.CLEAN_POC, line)
    expect_equal(env, f"round {number} engine snoops", round_of(env, line, first.compack_cycle, engine[0].cycle),
                 result.outcome.snoops)
    since = engine[0].response_cycle + 1
    for cluster, txn in ((2, second), (3, third)):
        outcome = model.cluster_request(cluster, Req.READ_UNIQUE, line)
        expect_outcome(env, f"round {number} cluster {cluster}", txn, outcome)
        expect_equal(env, f"round {number} cluster {cluster} snoops", round_of(env, line, since, txn.end_cycle),
                     outcome.snoops)
        model.note_store(cluster, line, values[cluster])
        since = txn.compack_cycle
    outcome = model.cluster_request(MEASURED, opcode, line)
    expect_outcome(env, f"round {number} {opcode.name}", cmo, outcome)
    expect_equal(env, f"round {number} {opcode.name} snoops", round_of(env, line, since, cmo.end_cycle),
                 outcome.snoops)
    env.check_copies_against_model([line])
    env.track_model = True
    if opcode == Req.CLEAN_PHYSICAL and env.dram.line(line) != values[3]:
        env.fail(f"round {number}: DRAM does not hold cluster 3's value after clean to physical storage")

    # Latency of the CMO against cluster 0's bound
    persist = opcode == Req.CLEAN_PHYSICAL
    bound = line_bound(MEASURED, regions()[0], reset_table(), regions(), write_data=False, write_queue=persist)
    monitored = await env.regs.read(MAX_LATENCY)
    env.log.info(f"round {number}: {opcode.name} pin latency {cmo.pin_latency}, MAX_LATENCY {monitored}, "
                 f"request to last beat {cmo.end_cycle - cmo.issue_cycle}, bound {bound}")
    if cmo.pin_latency is None or cmo.pin_latency > bound or monitored > bound:
        env.fail(f"round {number}: {opcode.name} took {cmo.pin_latency} at the pins and {monitored} by the "
                 f"monitor, bound {bound}")
