"""Protocol model case PM-6: a CleanUnique queued behind a CleanShared that takes the requester's copy."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.steps import cluster_step, expect_equal, expect_outcome, final_image, shared_line, start
from model.encodings import Req, Snp, State, tagged_line

CLEANER, OWNER, SHARER = 0, 1, 2

# owner dirty, how the CleanUnique starts, cycles
ROUNDS = [
    (False, "snoop", 2),
    (True, "snoop", 10),
    (False, "snoop", 20),
    (True, "snoop", 1),
    (False, "request", 0),
    (True, "request", 0),
    (False, "request", 3),
    (True, "request", 9),
]


async def run_round(env, number, dirty, mode, cycles):
    """The owner is recorded as owner and holds SC (UC, then another
    cluster's ReadShared) or SD. With mode snoop it sends CleanUnique in the
    cycle the CleanShared's snoop reaches it and answers that snoop after the
    given cycles. With mode request it sends CleanUnique the given cycles
    after the CleanShared, and the two may be admitted in either order."""
    line = shared_line(600 + number)
    env.watch_lines([line])
    owner = env.clusters[OWNER]
    if dirty:
        await cluster_step(env, OWNER, Req.READ_UNIQUE, line, store=tagged_line(0x90, number, line))
    else:
        await cluster_step(env, OWNER, Req.READ_SHARED, line)
    await cluster_step(env, SHARER, Req.READ_SHARED, line)
    expect_equal(env, f"round {number} owner before the race", owner.state(line), State.SD if dirty else State.SC)

    started = {}

    def hook(agent, snoop):
        if snoop.line != line or snoop.snoop_id & 1 or "clean_unique" in started:
            return None
        started["clean_unique"] = agent.request(Req.CLEAN_UNIQUE, line)
        return SnoopPlan(delay=cycles, hold_state=True)

    begin = env.cycle
    if mode == "snoop":
        owner.snoop_hooks.insert(0, hook)
    clean_shared = env.clusters[CLEANER].request(Req.CLEAN_SHARED, line)
    if mode == "request":
        await env.cycles(cycles)
        started["clean_unique"] = owner.request(Req.CLEAN_UNIQUE, line)
    await env.wait_until(lambda: "clean_unique" in started, 600, "the CleanUnique")
    clean_unique = started["clean_unique"]
    await clean_shared.finished.wait()
    await clean_unique.finished.wait()
    if mode == "snoop":
        owner.snoop_hooks.remove(hook)

    # The owner's snoop from the CleanShared comes before the CleanUnique's
    # response exactly when the CleanShared was serialized first.
    snoops = [(cluster, snoop) for cluster, snoop in env.snoops_between(begin, env.cycle, line)
              if not snoop.snoop_id & 1]
    owner_snoops = [snoop for cluster, snoop in snoops if cluster == OWNER]
    clean_shared_first = bool(owner_snoops) and owner_snoops[0].cycle < clean_unique.end_cycle
    order = [(CLEANER, Req.CLEAN_SHARED, clean_shared), (OWNER, Req.CLEAN_UNIQUE, clean_unique)]
    if not clean_shared_first:
        order.reverse()
    expected_snoops = []
    for cluster, request, txn in order:
        outcome = env.model.cluster_request(cluster, request, line)
        expect_outcome(env, f"round {number} cluster {cluster} {request.name} of {line:#x}", txn, outcome)
        expected_snoops += sorted(outcome.snoops.items())
        if request == Req.CLEAN_UNIQUE:
            clean_unique_outcome = outcome
    seen_snoops = [(cluster, Snp(snoop.opcode)) for cluster, snoop in snoops]
    expect_equal(env, f"round {number} snoops", sorted(seen_snoops), sorted(expected_snoops))
    env.check_copies_against_model([line])

    if clean_shared_first:
        # The case itself: the copy went with the snoop, so the CleanUnique
        # is served as a ReadUnique with data and UC
        expect_equal(env, f"round {number} CleanUnique after losing the copy",
                     (clean_unique_outcome.lost_copy, clean_unique.with_data, clean_unique.state),
                     (True, True, State.UC))
    env.log.info(f"round {number}: {'SD' if dirty else 'SC'} {mode} {cycles}, CleanShared "
                 f"{'first' if clean_shared_first else 'second'}, CleanUnique {clean_unique.state.name} "
                 f"with data {clean_unique.with_data}")

    # Presence is right: a store by the new owner is seen by a later reader
    if owner.state(line) in (State.UC, State.UD):
        value = tagged_line(0x91, number, line)
        owner.store(line, value)
        txn, outcome = await cluster_step(env, 3, Req.READ_SHARED, line)
        expect_equal(env, f"round {number} later read", (txn.data == value, outcome.snoops),
                     (True, {OWNER: Snp.SHARED}))
    else:
        await cluster_step(env, 3, Req.READ_SHARED, line)
    return clean_shared_first


@cocotb.test()
async def test_pm6_cleanshared_before_cleanunique(dut):
    """The recorded owner in SC or SD sends CleanUnique while cluster 0's
    CleanShared of the line is on its way. When the CleanShared is
    serialized first, the owner gets SnpCleanInvalid and loses its presence
    bit, and its CleanUnique is answered as a ReadUnique with four data
    beats and UC. A dataless grant to the owner, now in I, fails the test."""
    env = await start(dut, seed=106, watchdog=40_000)
    reached = 0
    for number, round_setting in enumerate(ROUNDS):
        reached += await run_round(env, number, *round_setting)
    if reached == 0:
        env.fail("no round served the CleanShared first")
    await final_image(env)
