"""A write-back admitted behind a back-invalidation that took its buffered line."""

import cocotb

from lib.back_inval_pass import (EVICTOR, OWNER, PHASES, READER, Counts, back_snoops, fill_set, fill_value,
                                 set_lines, start_no_fill)
from lib.chain_cases import at_cycle
from lib.cluster_agent import SnoopPlan
from lib.steps import expect_equal, final_image
from model.encodings import Err, Req, tagged_line

ANSWER_DELAYS = (6, 21)
LATER_READER = 1


@cocotb.test()
async def test_back_inval_pass_writeback(dut):
    """Cluster 0 holds the eight lines of a filter set dirty. Cluster 2
    evicts V, and cluster 0 sends WriteBackFull of V just as the back-
    invalidation snoops it and answers without data, so its port hands the
    buffered line to the back-invalidation as dirty data. Cluster 3 reads V
    at the same time, with ReadUnique and a store of v2 in every other
    trial. The write-back, admitted or not before the answer, must never
    write its buffered copy over what the chain did since. Every read gets
    the newest line, V is read from DRAM only by a reader that the chain
    cannot serve, and the memory image ends with the newest line."""
    env, reads = await start_no_fill(dut, seed=603)
    admitted_behind = 0
    number = 0
    for phase in PHASES:
        for delay in ANSWER_DELAYS:
            for unique in (False, True):
                admitted_behind += await one_trial(env, reads, number, phase, delay, unique)
                number += 1
    if admitted_behind == 0:
        env.fail("no write-back was admitted before the crossing with a reader behind the back-invalidation")
    env.log.info(f"{admitted_behind} trials admitted the write-back before the crossing")
    await final_image(env)


async def one_trial(env, reads, number, phase, delay, unique):
    base = 500 + number
    lines = set_lines(base)
    victim = lines[0]
    v0 = fill_value(base, victim)
    v2 = tagged_line(0x62, number, victim)
    what = f"trial {number} (phase {phase}, answer after {delay}, {'ReadUnique' if unique else 'ReadShared'})"
    await fill_set(env, base, lines, dirty=True)
    counts = Counts(env, reads, victim)

    def crossing(agent, snoop):
        if snoop.line != victim or not snoop.snoop_id & 1:
            return None
        return SnoopPlan(delay=delay, write_back_first=True, exact=delay == 21)

    sent = {}

    def note_write_back(cluster, txn):
        if cluster == OWNER and txn.line == victim and txn.opcode == Req.WRITE_BACK_FULL:
            sent["write_back"] = txn

    env.clusters[OWNER].snoop_hooks = [crossing]
    env.request_listeners.append(note_write_back)
    await at_cycle(env, env.cycle - env.cycle % 64 + 64 + phase)
    start = env.cycle
    evictor = env.clusters[EVICTOR].request(Req.READ_SHARED, lines[8])
    reader = env.clusters[READER].request(Req.READ_UNIQUE if unique else Req.READ_SHARED, victim,
                                          store=v2 if unique else None)
    await evictor.finished.wait()
    await reader.finished.wait()
    env.clusters[OWNER].snoop_hooks = []
    write_back = sent.get("write_back")
    if write_back is not None:
        await write_back.finished.wait()
    env.request_listeners.remove(note_write_back)

    back = back_snoops(env, victim, start)
    for txn in (evictor, reader, write_back):
        if txn is not None:
            expect_equal(env, f"{what}: {txn.opcode.name} error", txn.err, Err.OKAY)
    expect_equal(env, f"{what}: reader gets cluster 0's line", reader.data == v0, True)
    behind = bool(back) and back[0].response_cycle is not None and reader.end_cycle > back[0].response_cycle
    counts.check(what, 0 if behind else 1)

    # The next reader gets the newest line
    newest = v2 if unique else v0
    later = await env.clusters[LATER_READER].run_request(Req.READ_SHARED, victim)
    expect_equal(env, f"{what}: later read error", later.err, Err.OKAY)
    expect_equal(env, f"{what}: later read gets the newest line", later.data == newest, True)
    for agent in env.clusters:
        if agent.state(victim).name in ("SC", "UC"):
            agent.silent_evict(victim)

    admitted = write_back is not None and write_back.admitted_before_crossing()
    env.log.info(f"{what}: back-invalidation {back[0].cycle if back else None}, write-back "
                 f"{'admitted' if admitted else 'waiting'}, reader end {reader.end_cycle}, behind {behind}")
    return int(admitted and behind)
