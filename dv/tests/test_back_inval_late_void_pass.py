"""An entry sent back behind a back-invalidation that times out drops the line it took and reads for itself."""

import cocotb
from cocotb.triggers import RisingEdge

from lib.back_inval_pass import no_fill_regions
from lib.chain_cases import admission_cycle, at_cycle, pin_log
from lib.cluster_agent import SnoopPlan
from lib.setstress import FILTER_SETS
from lib.steps import cluster_step, expect_equal, expect_outcome, final_image, shared_line, start
from model.encodings import Req, tagged_line

OWNER, AHEAD, EVICTOR, READER = 0, 1, 2, 3
ENTRIES = 16
PHASE_QUEUED = 2
PHASE_LOOKUP = 3
FILTER_WAYS = 8

# The clusters' slots repeat every 64 cycles. Requests sent in these cycles
# of a period are admitted in the order cluster 1, cluster 3, cluster 2, and
# cluster 2 is admitted 35 or 43 cycles after the period starts.
SLOT_PERIOD = 64
AHEAD_AT = 0
READER_AT = 2
EVICTOR_AT = (24, 32)
# Cluster 0 answers cluster 1's SnpUnique in time, this many cycles after
# the snoop, which moves cluster 1's response and hand-over and so the
# lookup of cluster 3 across the lookup of cluster 2
OWNER_ANSWERS = range(2, 22)
# Cluster 1 answers the back-invalidation late
LATE_ANSWER = 40


class EntryWatch:
    """Follows the tracker entries on the trial lines through the hierarchy.
    It notes every entry sent back from the lookup with a line it took from
    the entry ahead, and every empty pass an entry captures while it holds
    such a line."""

    def __init__(self, dut, env):
        self.env = env
        tracker = dut.u_dut.u_core.u_tracker
        self.entries = [tracker.gen_entry[index].u_entry for index in range(ENTRIES)]
        self.phase = [0] * ENTRIES
        self.lines = set()
        self.sent_back = []
        self.voided = []

    async def run(self):
        while True:
            await RisingEdge(self.env.clock)
            for index, entry in enumerate(self.entries):
                phase = int(entry.phase_q.value)
                if self.lines and int(entry.line_q.value) in self.lines:
                    taken = int(entry.pass_have_q.value)
                    if phase == PHASE_QUEUED and self.phase[index] == PHASE_LOOKUP and taken:
                        self.sent_back.append((self.env.cycle, index))
                    if int(entry.pass_capture_q.value) and int(entry.pass_void_i.value) and taken:
                        self.voided.append((self.env.cycle, index))
                self.phase[index] = phase


def set_lines(base):
    return [shared_line(base + FILTER_SETS * way) for way in range(FILTER_WAYS + 1)]


def back_invalidated(env, start):
    """Back-invalidation snoops since start, as {line: set of clusters}."""
    found = {}
    for cluster, snoop in env.snoops_between(start):
        if snoop.snoop_id & 1:
            found.setdefault(snoop.line, set()).add(cluster)
    return found


async def run_trial(env, watch, number, owner_answer, evictor_at):
    what = f"trial {number} (answer in t+{owner_answer}, cluster 2 in cycle {evictor_at})"
    lines = set_lines(600 + number)
    victim, newcomer = lines[0], lines[FILTER_WAYS]
    model = env.model

    # Cluster 0 holds the eight lines of one filter set dirty
    for way, line in enumerate(lines[:FILTER_WAYS]):
        await cluster_step(env, OWNER, Req.READ_UNIQUE, line, store=tagged_line(0x70, way, line))
    env.watch_lines(lines)

    late = []

    def owner_plan(agent, snoop):
        if snoop.line != victim or snoop.snoop_id & 1:
            return None
        return SnoopPlan(delay=owner_answer, exact=True)

    def ahead_plan(agent, snoop):
        if snoop.line != victim or not snoop.snoop_id & 1:
            return None
        late.append(snoop)
        return SnoopPlan(delay=LATE_ANSWER, late=True)

    env.clusters[OWNER].snoop_hooks = [owner_plan]
    env.clusters[AHEAD].snoop_hooks = [ahead_plan]
    env.clusters[AHEAD].compack_hook = lambda agent, txn: 1

    # The line leaves the scoreboard until the model's value is known again
    env.unchecked.add(victim)
    watch.lines = {victim}
    watch.sent_back.clear()
    watch.voided.clear()
    begin = env.cycle - env.cycle % SLOT_PERIOD + 2 * SLOT_PERIOD
    plan = ((AHEAD_AT, AHEAD, Req.READ_UNIQUE, victim), (READER_AT, READER, Req.READ_SHARED, victim),
            (evictor_at, EVICTOR, Req.READ_SHARED, newcomer))
    txns = {}
    for offset, cluster, opcode, line in plan:
        await at_cycle(env, begin + offset)
        txns[cluster] = env.clusters[cluster].request(opcode, line)
    for txn in txns.values():
        await txn.finished.wait()
    await env.wait_until(lambda: all(snoop.response_cycle is not None for snoop in late), 200, "late answer")
    env.clusters[OWNER].snoop_hooks = []
    env.clusters[AHEAD].snoop_hooks = []
    env.clusters[AHEAD].compack_hook = None
    watch.lines = set()
    for cluster, txn in sorted(txns.items()):
        pin_log(env, f"cluster {cluster}", txn)

    # Admission order at the pins
    admitted = [admission_cycle(env.clusters[cluster], txns[cluster]) for _, cluster, _, _ in plan]
    if None in admitted or sorted(admitted) != admitted:
        env.fail(f"{what}: clusters 1, 3 and 2 admitted in cycles {admitted}")

    # Where cluster 2's lookup landed, as the pins show it: behind a waiting
    # cluster 3 the filter evicts another line, else it evicts V, after
    # cluster 3's lookup when cluster 3 holds V too
    back = back_invalidated(env, begin)
    if victim not in back:
        order, case = (AHEAD, EVICTOR, READER), "V kept for the waiting reader"
    elif back[victim] == {AHEAD}:
        order, case = (AHEAD, EVICTOR, READER), "V back-invalidated ahead of the reader"
    else:
        order, case = (AHEAD, READER, EVICTOR), "V back-invalidated behind the reader"
    outcomes = {}
    for cluster in order:
        opcode, line = txns[cluster].opcode, txns[cluster].line
        if cluster == EVICTOR:
            outcomes[cluster] = model.cluster_request(cluster, opcode, line, late={AHEAD},
                                                      waiting={victim} if victim not in back else ())
        else:
            outcomes[cluster] = model.cluster_request(cluster, opcode, line)
    for cluster, outcome in outcomes.items():
        expect_outcome(env, f"{what}: cluster {cluster}", txns[cluster], outcome)
    expected_back = dict(outcome.back_invalidation for outcome in outcomes.values() if outcome.back_invalidation)
    expect_equal(env, f"{what}: back-invalidation snoops", back, expected_back)
    if victim in back and [snoop.response_cycle - snoop.cycle for snoop in late] != [LATE_ANSWER]:
        env.fail(f"{what}: cluster 1 answered the back-invalidation of V {late} cycles after it")
    built = bool(watch.sent_back) and bool(watch.voided)
    env.log.info(f"  {what}: {case}, reader sent back with a taken line in cycles {watch.sent_back}, "
                 f"empty pass to it in cycles {watch.voided}")
    if built:
        # The reader held cluster 1's line, which the late answer dropped
        if case != "V back-invalidated ahead of the reader":
            env.fail(f"{what}: the reader took an empty pass, but the pins show {case}")
        if outcomes[READER].data == txns[AHEAD].data:
            env.fail(f"{what}: the model gives the reader the line it took, so the trial checks nothing")

    # V is checked again with the model's value as its newest one
    env.unchecked.discard(victim)
    if victim in back:
        env.scoreboard.write("home", victim, model.poc_line(victim))
    env.check_copies_against_model(lines)

    # A reader that read after the late answer keeps seeing that value
    if order[-1] == READER:
        await cluster_step(env, READER, Req.EVICT, victim)
        again, _ = await cluster_step(env, READER, Req.READ_SHARED, victim)
        expect_equal(env, f"{what}: cluster 3 reads V again", again.data == txns[READER].data, True)
        await cluster_step(env, READER, Req.EVICT, victim)
    return built


@cocotb.test()
async def test_back_inval_late_void_pass(dut):
    """Cluster 0 holds the eight lines of a filter set dirty. Cluster 1
    reads V unique and gets cluster 0's dirty line, cluster 3 reads V shared
    right behind it and takes that line from cluster 1's entry, and cluster 2
    reads a ninth line of the set, which evicts V. Cluster 1 answers the
    back-invalidation of V late, so its dirty line is lost and V's value is
    the DRAM line again. The trials move cluster 1's hand-over across
    cluster 2's lookup, so that in some of them cluster 3's lookup is sent
    back behind the back-invalidation while it holds the taken line. Then the
    empty pass of the timed-out back-invalidation must make it read DRAM.
    Every request is compared with the model, and cluster 3 must read the
    same value again after it evicts V."""
    env = await start(dut, regions=no_fill_regions(), seed=2811, watchdog=600_000)
    env.dram.slowest = True
    watch = EntryWatch(dut, env)
    cocotb.start_soon(watch.run())
    built = []
    number = 0
    for evictor_at in EVICTOR_AT:
        for owner_answer in OWNER_ANSWERS:
            if await run_trial(env, watch, number, owner_answer, evictor_at):
                built.append(number)
            number += 1
    env.log.info(f"trials {built} of {number} sent the reader back with a taken line and gave it an empty pass")
    if not built:
        env.fail("no trial sent the reader back behind the back-invalidation with the line it took")
    await final_image(env)
