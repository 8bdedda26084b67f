"""A write-back that crosses the back-invalidation of its own line."""

import cocotb

from lib.chain_cases import admission_cycle, expect_no_timeouts, round_of
from lib.cluster_agent import SnoopPlan
from lib.registers import SNOOP_TIMEOUT
from lib.steps import cluster_step, expect_equal, expect_outcome, final_image, shared_line, start
from model.encodings import FILTER_WAYS, Err, Req, State, tagged_line

FILTER_SETS = 512
WRITER, READER, FILLER, CLEANER = 0, 1, 2, 3
# A longer contract lets the writer hold its answer while the reader, the
# cleaner and the write-back are admitted behind the back-invalidation
CONTRACT = 120
READER_AFTER = 1
CLEANER_AFTER = 10
TRIAL_LIMIT = 3000

# (answer delay, write-back sent this many cycles after the snoop, reader
# and cleaner between)
TRIALS = [
    (30, 0, False), (30, 28, False), (60, 5, False), (60, 58, False),
    (60, 20, True), (80, 24, True), (100, 30, True), (100, 98, True),
    (90, 0, True), (110, 40, True),
]


async def trial(env, number, answer_delay, offset, with_chain):
    """The writer holds L dirty (v1), first in a full filter set. A ninth
    line evicts L, and the writer sends WriteBackFull of L offset cycles
    after the back-invalidation reaches it and answers without data after
    answer_delay cycles, so its port attaches the buffered v1. With a chain,
    the reader's ReadUnique of L (storing v2) and the cleaner's CleanInvalid
    of L queue behind the back-invalidation, ahead of the write-back. The
    write-back, admitted or not, must never put v1 over v2."""
    base = 60 + number
    lines = [shared_line(base + FILTER_SETS * index) for index in range(FILTER_WAYS + 1)]
    line, newcomer = lines[0], lines[-1]
    env.watch_lines([line, newcomer])
    v1, v2 = tagged_line(0xB1, 2 * number + 1, line), tagged_line(0xB1, 2 * number + 2, line)

    env.track_model = True
    await cluster_step(env, WRITER, Req.READ_UNIQUE, line, store=v1)
    for other in lines[1:FILTER_WAYS]:
        await cluster_step(env, FILLER, Req.READ_SHARED, other)
        env.clusters[FILLER].silent_evict(other)
    env.track_model = False

    clusters = env.clusters
    seen = {}

    async def send_later(agent, opcode, cycles, key, store=None):
        await env.cycles(cycles)
        seen[key] = agent.request(opcode, line, store=store)

    def writer_hook(agent, snoop):
        if snoop.line != line or not snoop.snoop_id & 1 or "snoop" in seen:
            return None
        seen["snoop"] = snoop
        if offset == 0:
            # Sent in the snoop's own cycle, so the two cross on the wires
            seen["write_back"] = agent.request(Req.WRITE_BACK_FULL, line)
            if not agent.send_request(snoop.cycle, seen["write_back"]):
                env.fail(f"trial {number}: the write-back could not go out with the snoop")
        else:
            cocotb.start_soon(send_later(agent, Req.WRITE_BACK_FULL, offset, "write_back"))
        if with_chain:
            cocotb.start_soon(send_later(clusters[READER], Req.READ_UNIQUE, READER_AFTER, "reader", store=v2))
            cocotb.start_soon(send_later(clusters[CLEANER], Req.CLEAN_INVALID, CLEANER_AFTER, "cleaner"))
        return SnoopPlan(delay=answer_delay, late=True, hold_state=True)

    clusters[WRITER].snoop_hooks.insert(0, writer_hook)
    allocation = clusters[FILLER].request(Req.READ_SHARED, newcomer)
    keys = ["write_back"] + (["reader", "cleaner"] if with_chain else [])
    await env.wait_until(lambda: all(key in seen for key in keys), TRIAL_LIMIT,
                         f"trial {number}: back-invalidation of L and the requests behind it")
    txns = {key: seen[key] for key in keys}
    await env.wait_until(lambda: allocation.finished.is_set() and all(txn.finished.is_set() for txn in txns.values()),
                         TRIAL_LIMIT, f"trial {number}: every request of the trial")
    clusters[WRITER].snoop_hooks.remove(writer_hook)
    snoop, write_back = seen["snoop"], txns["write_back"]
    await env.wait_until(lambda: snoop.response_cycle is not None, TRIAL_LIMIT, f"trial {number}: crossing answer")

    admitted = admission_cycle(clusters[WRITER], write_back)
    before_crossing = write_back.admitted_before_crossing()
    order = sorted(txns, key=lambda key: admission_cycle(clusters[key_cluster(key)], txns[key]))
    env.log.info(f"trial {number}: back-invalidation {snoop.cycle}, write-back sent {write_back.issue_cycle} "
                 f"admitted {admitted}, answer {snoop.response_cycle}, admitted before the crossing "
                 f"{before_crossing}, admission order {order}")
    if write_back.cancelled or write_back.issue_cycle > snoop.response_cycle:
        env.fail(f"trial {number}: the write-back did not cross the back-invalidation")

    # The model takes the write-back at its issue, the allocation that
    # evicts L, then the chain in admission order
    model = env.model
    model.issue_write(WRITER, Req.WRITE_BACK_FULL, line, v1, admitted=write_back.admitted_before_crossing)
    outcome = model.cluster_request(FILLER, Req.READ_SHARED, newcomer)
    expect_outcome(env, f"trial {number} allocation", allocation, outcome)
    expect_equal(env, f"trial {number} filter victim", (outcome.back_invalidation or (None,))[0], line)
    previous = snoop.cycle
    for key in order:
        txn = txns[key]
        cluster = key_cluster(key)
        outcome = model.cluster_request(cluster, txn.opcode, line)
        what = f"trial {number} {key} {txn.opcode.name}"
        expect_outcome(env, what, txn, outcome)
        if key != "write_back":
            expect_equal(env, f"{what} snoops", round_of(env, line, max(previous, txn.issue_cycle), txn.end_cycle),
                         outcome.snoops)
            previous = txn.end_cycle + 1
        if key == "reader" and txn.state in (State.UC, State.UD):
            model.note_store(READER, line, v2)
    expect_equal(env, f"trial {number} write-back response", (write_back.err, write_back.state, write_back.with_data),
                 (Err.OKAY, State.I, False))
    env.check_copies_against_model([line, newcomer])
    env.track_model = True

    # The next reader sees the newest value: v2 when the reader stored it
    # ahead of the write-back, else v1 from the back-invalidation
    for agent in clusters:
        if agent.state(line) in (State.SC, State.UC):
            agent.silent_evict(line)
    txn, _ = await cluster_step(env, CLEANER, Req.READ_SHARED, line)
    expected = v2 if with_chain else v1
    expect_equal(env, f"trial {number} later read", txn.data == expected, True)
    clusters[CLEANER].silent_evict(line)
    return before_crossing, with_chain and order.index("write_back") == len(order) - 1


def key_cluster(key):
    return {"write_back": WRITER, "reader": READER, "cleaner": CLEANER}[key]


@cocotb.test()
async def test_writeback_behind_back_invalidation(dut):
    """WriteBackFull crossing the back-invalidation of its own line, admitted
    before the crossing answer or still waiting, alone or behind a reader
    that stores a newer value and a cleaner that writes it into the SLC.
    Every grant, data and round is compared with the model, and the
    scoreboard checks the order of every line and the final image."""
    env = await start(dut, seed=301, watchdog=120_000)
    await env.regs.write(SNOOP_TIMEOUT, CONTRACT)
    results = []
    for number, (answer_delay, offset, with_chain) in enumerate(TRIALS):
        results.append(await trial(env, number, answer_delay, offset, with_chain))
    admitted = sum(1 for before, _ in results if before)
    behind_chain = sum(1 for before, last in results if before and last)
    env.log.info(f"{len(results)} trials, write-back admitted before the crossing in {admitted}, of which "
                 f"{behind_chain} behind the reader and the cleaner")
    if not behind_chain or admitted == len(results):
        env.fail(f"cases not reached: {admitted} admitted before the crossing, {behind_chain} of them behind "
                 f"the chain, {len(results) - admitted} still waiting")
    await expect_no_timeouts(env)
    await final_image(env)
