"""Pipeline model case LP-3: a filter victim chosen in the cycle its line is freed."""

import cocotb

from lib.cluster_agent import COMPACK_CONTRACT, SnoopPlan
from lib.steps import cluster_step, expect_equal, expect_outcome, final_image, own_snoops, shared_line, start
from model.encodings import Req, Snp, tagged_line

FILTER_SETS = 512
FILTER_WAYS = 8
OWNER, READER, FILLER, ALLOCATOR = 0, 1, 2, 3
ANSWER_DELAY = 4
COMPACK_DELAYS = (1, COMPACK_CONTRACT)
SEND_OFFSETS = range(0, 16, 2)
TRIAL_LIMIT = 800


def back_invalidations(env, line, since):
    return {cluster: snoop for cluster, snoop in env.snoops
            if snoop.line == line and snoop.snoop_id & 1 and snoop.cycle >= since}


async def trial(env, number, compack_delay, send_offset):
    """L1 is the next filter victim of a full set and is dirty in the owner.
    The reader's ReadShared of L1 snoops the owner, and the allocating read
    of L0 goes out the given cycles after that snoop, while the reader's
    CompAck delay moves the cycle L1 is freed."""
    lines = [shared_line(1 + number + FILTER_SETS * index) for index in range(FILTER_WAYS + 1)]
    victim, newcomer = lines[0], lines[-1]
    env.watch_lines([victim, newcomer])
    value = tagged_line(0xB0, number, victim)
    await cluster_step(env, OWNER, Req.READ_UNIQUE, victim, store=value)
    for line in lines[1:FILTER_WAYS]:
        await cluster_step(env, FILLER, Req.READ_SHARED, line)
        env.clusters[FILLER].silent_evict(line)

    started = {}

    def snoop_hook(agent, snoop):
        if snoop.line == victim and not snoop.snoop_id & 1 and "snoop" not in started:
            started["snoop"] = snoop.cycle
        return SnoopPlan(delay=ANSWER_DELAY) if snoop.line == victim and not snoop.snoop_id & 1 else None

    owner, reader = env.clusters[OWNER], env.clusters[READER]
    owner.snoop_hooks.insert(0, snoop_hook)
    reader.compack_hook = lambda agent, txn: compack_delay if txn.line == victim else None
    since = env.cycle
    held = reader.request(Req.READ_SHARED, victim)
    await env.wait_until(lambda: "snoop" in started, TRIAL_LIMIT, "the reader's snoop")
    await env.cycles(max(0, started["snoop"] + send_offset - env.cycle))
    allocation = env.clusters[ALLOCATOR].request(Req.READ_SHARED, newcomer)
    await env.wait_until(lambda: held.finished.is_set() and allocation.finished.is_set(), TRIAL_LIMIT,
                         f"trial {number}: both reads, CompAck delay {compack_delay}, offset {send_offset}")
    owner.snoop_hooks.remove(snoop_hook)
    reader.compack_hook = None

    for cluster, txn in ((READER, held), (ALLOCATOR, allocation)):
        outcome = env.model.cluster_request(cluster, Req.READ_SHARED, txn.line)
        what = f"trial {number} cluster {cluster} ReadShared of {txn.line:#x}"
        expect_outcome(env, what, txn, outcome)
        expect_equal(env, f"{what} snoops", own_snoops(env, txn.issue_cycle, txn.end_cycle, txn.line),
                     outcome.snoops)
    expect_equal(env, f"trial {number} filter victim", outcome.back_invalidation, (victim, {OWNER, READER}))

    # The back-invalidation runs to the end in both holders
    await env.wait_until(lambda: set(back_invalidations(env, victim, since)) == {OWNER, READER} and all(
        snoop.response_cycle is not None for snoop in back_invalidations(env, victim, since).values()),
        TRIAL_LIMIT, f"trial {number}: back-invalidation of {victim:#x}")
    for cluster, snoop in back_invalidations(env, victim, since).items():
        expect_equal(env, f"trial {number} back-invalidation of cluster {cluster}", Snp(snoop.opcode),
                     Snp.CLEAN_INVALID)
        if snoop.cycle < held.compack_cycle and cluster == READER:
            env.fail(f"trial {number}: back-invalidation reached the reader at {snoop.cycle}, before its "
                     f"CompAck at {held.compack_cycle}")
    env.check_copies_against_model([victim, newcomer])

    # A later read of the victim line completes with the owner's data
    txn, _ = await cluster_step(env, FILLER, Req.READ_SHARED, victim)
    expect_equal(env, f"trial {number} later read of the victim line", txn.data == value, True)
    first_back = min(snoop.cycle for snoop in back_invalidations(env, victim, since).values())
    return first_back - held.compack_cycle


@cocotb.test()
async def test_lp3_backinval_as_line_frees(dut):
    """A read of L0 allocates in a full filter set and evicts L1 around the
    cycle the read ahead on L1 is freed by its CompAck. The CompAck delay and
    the send offset of the L0 read move the eviction over the freeing cycle
    in steps of one and two cycles. The pins show neither cycle, so the
    test cannot tell which trial met it exactly. Every trial must run the
    back-invalidation, complete both reads with the model's results and
    leave L1 readable with the owner's data."""
    env = await start(dut, seed=113, watchdog=200_000)
    gaps = []
    number = 0
    for compack_delay in COMPACK_DELAYS:
        for send_offset in SEND_OFFSETS:
            gaps.append(await trial(env, number, compack_delay, send_offset))
            number += 1
    env.log.info(f"{number} trials, back-invalidation {min(gaps)} to {max(gaps)} cycles after the CompAck")
    await final_image(env)
