"""A read of a filter victim line that meets the lookup which evicts it."""

from model.encodings import Req, Snp, tagged_line

from .cluster_agent import SnoopPlan
from .steps import cluster_step, expect_equal, expect_outcome, own_snoops, shared_line

FILTER_SETS = 512
FILTER_WAYS = 8
OWNER, WAITER, FILLER, HOLDER = 0, 1, 2, 3
TRIAL_LIMIT = 800


def back_invalidations(env, line, since):
    return [(cluster, snoop) for cluster, snoop in env.snoops
            if snoop.line == line and snoop.snoop_id & 1 and snoop.cycle >= since]


async def eviction_race(env, number, answer_delay, send_offset):
    """Ways 0 and 1 of a full filter set hold L0, held by one cluster, and L1,
    dirty in the owner. A ninth line evicts L0, and the holder answers that
    back-invalidation after answer_delay cycles. The waiting read X of L0 is
    sent as the back-invalidation reaches the holder, so it waits behind it,
    and its lookup then evicts L1. The read R of L1 goes out send_offset
    cycles after the end of the holder's answer delay, which puts its
    admission and its issue into the lookup pipeline near X's eviction.
    Returns whether R was served before the eviction, and the cycles from
    R's request to the back-invalidation of L1."""
    lines = [shared_line(1 + number + FILTER_SETS * index) for index in range(FILTER_WAYS + 1)]
    first, second, newcomer = lines[0], lines[1], lines[-1]
    env.watch_lines([first, second, newcomer])
    value = tagged_line(0xC0, number, second)
    await cluster_step(env, HOLDER, Req.READ_SHARED, first)
    await cluster_step(env, OWNER, Req.READ_UNIQUE, second, store=value)
    for line in lines[2:FILTER_WAYS]:
        await cluster_step(env, FILLER, Req.READ_SHARED, line)
        env.clusters[FILLER].silent_evict(line)

    started = {}

    def holder_hook(agent, snoop):
        if snoop.line != first or not snoop.snoop_id & 1 or "waiter" in started:
            return None
        started["snoop"] = snoop.cycle
        started["waiter"] = env.clusters[WAITER].request(Req.READ_SHARED, first)
        return SnoopPlan(delay=answer_delay)

    holder = env.clusters[HOLDER]
    holder.snoop_hooks.insert(0, holder_hook)
    since = env.cycle
    allocation = env.clusters[FILLER].request(Req.READ_SHARED, newcomer)
    await env.wait_until(lambda: "snoop" in started, TRIAL_LIMIT, f"trial {number}: back-invalidation of L0")
    await env.cycles(max(0, started["snoop"] + answer_delay + send_offset - env.cycle))
    racer = env.clusters[FILLER].request(Req.READ_SHARED, second)
    waiter = started["waiter"]
    await env.wait_until(lambda: all(txn.finished.is_set() for txn in (allocation, waiter, racer)), TRIAL_LIMIT,
                         f"trial {number}: the three reads, answer delay {answer_delay}, offset {send_offset}")
    holder.snoop_hooks.remove(holder_hook)
    await env.wait_until(lambda: any(cluster == OWNER and snoop.response_cycle is not None
                                     for cluster, snoop in back_invalidations(env, second, since)),
                         TRIAL_LIMIT, f"trial {number}: back-invalidation of L1")

    # R either looked up L1 before the eviction and snooped the owner, or
    # waited for the back-invalidation and found the owner's data at home
    racer_snoops = own_snoops(env, racer.issue_cycle, racer.end_cycle, second)
    racer_first = OWNER in racer_snoops
    order = [(FILLER, newcomer, allocation), (WAITER, first, waiter), (FILLER, second, racer)]
    if racer_first:
        order[1], order[2] = order[2], order[1]
    for cluster, line, txn in order:
        outcome = env.model.cluster_request(cluster, Req.READ_SHARED, line)
        what = f"trial {number} cluster {cluster} ReadShared of {line:#x}"
        expect_outcome(env, what, txn, outcome)
        expect_equal(env, f"{what} snoops", own_snoops(env, txn.issue_cycle, txn.end_cycle, line), outcome.snoops)
        if txn is waiter:
            expect_equal(env, f"trial {number} eviction by X", (outcome.back_invalidation or (None,))[0], second)
    expect_equal(env, f"trial {number} R gets the owner's data", racer.data == value, True)

    owner_back = [snoop for cluster, snoop in back_invalidations(env, second, since) if cluster == OWNER][0]
    expect_equal(env, f"trial {number} owner back-invalidated", Snp(owner_back.opcode), Snp.CLEAN_INVALID)
    if not racer_first and owner_back.response_cycle >= racer.end_cycle:
        env.fail(f"trial {number}: R ended at {racer.end_cycle} without snooping the owner, before the owner "
                 f"answered the back-invalidation of L1 at {owner_back.response_cycle}")
    env.check_copies_against_model([first, second, newcomer])
    return racer_first, owner_back.cycle - racer.issue_cycle


async def sweep(env, delays, offsets):
    results = []
    number = 0
    for send_offset in offsets:
        for answer_delay in delays:
            results.append(await eviction_race(env, number, answer_delay, send_offset))
            number += 1
    served_first = sum(1 for racer_first, _ in results if racer_first)
    gaps = [gap for _, gap in results]
    env.log.info(f"{number} trials, R before the eviction in {served_first}, back-invalidation of L1 "
                 f"{min(gaps)} to {max(gaps)} cycles after R's request")
    return results
