"""A reader behind a timed-out ReadUnique never sees the line's value go back."""

import cocotb

from lib.chain_cases import admission_cycle, at_cycle, pin_log, round_of
from lib.cluster_agent import SnoopPlan
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS, SNOOP_LOG
from lib.steps import cluster_step, expect_equal, expect_outcome, final_image, shared_line, start
from model.encodings import BEATS_PER_LINE, Err, Req, Snp, State, tagged_line

READER, WRITER, HOLDER, REQUESTER = 0, 1, 2, 3
LOG_VALID = 1

# Cycles from the SnpUnique to cluster 2 to its response and last data beat
LATE_ANSWERS = range(31, 52)
GAPS = range(1, 5)

# The clusters' slots repeat every 64 cycles. Cluster 2's request sent in
# this phase is eligible when a slot starts and the two followers are not,
# and cluster 3 is eligible by the start of its own slot, so the three are
# admitted in request order whatever the gaps.
SLOT_PERIOD = 64
REQUEST_PHASE = 45


def named(data, values):
    for name, value in values.items():
        if data == value:
            return name
    return data[:16].hex() + ".." if data is not None else "no data"


async def run_trial(env, number, late, first_gap, second_gap):
    what = f"trial {number} (answer in t+{late}, gaps {first_gap} and {second_gap})"
    line = shared_line(700 + number)
    env.watch_lines([line])
    v1 = tagged_line(0x29, 2 * number, line)
    v2 = tagged_line(0x29, 2 * number + 1, line)
    values = {"v1": v1, "v2": v2}
    model = env.model

    # Cluster 1 writes v1 into the SLC and keeps v2 dirty
    await cluster_step(env, WRITER, Req.READ_UNIQUE, line, store=v1)
    await cluster_step(env, WRITER, Req.WRITE_CLEAN_FULL, line)
    env.clusters[WRITER].store(line, v2)

    # Cluster 2 answers cluster 3's SnpUnique late, with v2 as dirty data
    placed = []

    def hook(agent, snoop):
        if snoop.line != line or snoop.opcode != Snp.UNIQUE or placed:
            return None
        placed.append(snoop)
        return SnoopPlan(delay=late, late=True, data_delay=late - (BEATS_PER_LINE - 1))

    env.clusters[HOLDER].snoop_hooks = [hook]

    # The line leaves the scoreboard until the model's value is known again
    env.unchecked.add(line)
    begin = env.cycle - env.cycle % SLOT_PERIOD + SLOT_PERIOD + REQUEST_PHASE
    plan = ((HOLDER, Req.READ_UNIQUE, begin), (REQUESTER, Req.READ_UNIQUE, begin + first_gap),
            (READER, Req.READ_SHARED, begin + first_gap + second_gap))
    txns = {}
    for cluster, opcode, cycle in plan:
        await at_cycle(env, cycle)
        txns[cluster] = env.clusters[cluster].request(opcode, line)
    for txn in txns.values():
        await txn.finished.wait()
    env.clusters[HOLDER].snoop_hooks = []
    for cluster, txn in txns.items():
        pin_log(env, f"cluster {cluster}", txn)

    # The case was built at the pins
    expect_equal(env, f"{what}: request cycles", [txns[cluster].issue_cycle for cluster, _, _ in plan],
                 [cycle for _, _, cycle in plan])
    admitted = [admission_cycle(env.clusters[cluster], txns[cluster]) for cluster, _, _ in plan]
    ends = [txns[cluster].end_cycle for cluster, _, _ in plan]
    env.log.info(f"  admitted in cycles {admitted}")
    if None in admitted or not (admitted[0] < admitted[1] < ends[0] and admitted[1] < admitted[2] < ends[1]):
        env.fail(f"{what}: clusters 2, 3 and 0 were admitted in cycles {admitted} and answered in {ends}, "
                 f"not each behind the one before")
    if not placed:
        env.fail(f"{what}: cluster {HOLDER} got no SnpUnique")
    snoop = placed[0]
    expect_equal(env, f"{what}: late response and last beat, cycles after the snoop",
                 (snoop.response_cycle - snoop.cycle, snoop.last_beat_cycle - snoop.cycle), (late, late))

    # Steps 2 to 4 in admission order
    expect_outcome(env, f"{what}: cluster {HOLDER}", txns[HOLDER], model.cluster_request(HOLDER, Req.READ_UNIQUE, line))
    outcome = model.cluster_request(REQUESTER, Req.READ_UNIQUE, line, late={HOLDER})
    expect_equal(env, f"{what}: cluster {REQUESTER}", (txns[REQUESTER].err, txns[REQUESTER].with_data),
                 (Err.NON_DATA, False))
    expect_outcome(env, f"{what}: cluster {REQUESTER}", txns[REQUESTER], outcome)
    status = await env.regs.read(IRQ_STATUS)
    snoop_log = await env.regs.read(SNOOP_LOG)
    expect_equal(env, f"{what}: snoop timeout raised", status & IRQ_SNOOP_TIMEOUT, IRQ_SNOOP_TIMEOUT)
    expect_equal(env, f"{what}: SNOOP_LOG valid, late clusters", (snoop_log & LOG_VALID, (snoop_log >> 4) & 0xF),
                 (LOG_VALID, 1 << HOLDER))
    await env.regs.write(SNOOP_LOG, LOG_VALID)
    await env.regs.write(IRQ_STATUS, IRQ_SNOOP_TIMEOUT)
    first_read = txns[READER]
    expected_first = model.cluster_request(READER, Req.READ_SHARED, line)
    expect_equal(env, f"{what}: cluster {READER} error and state in step 4", (first_read.err, first_read.state),
                 (expected_first.err, expected_first.state))
    expect_equal(env, f"{what}: snoops of step 4", round_of(env, line, snoop.cycle + 1, first_read.end_cycle),
                 expected_first.snoops)

    # Step 5: the reader drops its copy and reads again
    await env.wait_until(lambda: snoop.last_beat_cycle is not None, 100, "late answer")
    await cluster_step(env, READER, Req.EVICT, line)
    again = env.cycle
    second_read = await env.clusters[READER].run_request(Req.READ_SHARED, line)
    expected_second = model.cluster_request(READER, Req.READ_SHARED, line)
    expect_equal(env, f"{what}: snoops of step 5", round_of(env, line, again, second_read.end_cycle),
                 expected_second.snoops)
    expect_equal(env, f"{what}: cluster {READER} error and state in step 5", (second_read.err, second_read.state),
                 (expected_second.err, expected_second.state))

    seen = (named(first_read.data, values), named(second_read.data, values))
    expected = (named(expected_first.data, values), named(expected_second.data, values))
    message = f"cluster {READER} read {seen[0]} in step 4 and {seen[1]} in step 5, the model gives " \
              f"{expected[0]} and {expected[1]}"
    env.log.info(f"  {message}")
    same = first_read.data == second_read.data
    if not same or (first_read.data, second_read.data) != (expected_first.data, expected_second.data):
        env.log.error(f"{what}: {message}")
        return what, message

    # The dropped answer leaves the model's value as the line's newest one
    env.check_copies_against_model([line])
    env.track_again(line)
    return None


@cocotb.test()
async def test_timeout_value_back(dut):
    """Cluster 1 writes v1 into the SLC with WriteCleanFull and keeps v2
    dirty. Cluster 2 reads L unique and gets v2, cluster 3 then reads L
    unique and cluster 2 answers its SnpUnique 31 to 51 cycles late, and
    cluster 0 reads L shared behind it, each 1 to 4 cycles after the one
    before. Cluster 0 then evicts L and reads it again. Both reads must give
    the model's value, which is the same both times."""
    env = await start(dut, seed=2803, watchdog=400_000)
    failures = []
    number = 0
    for late in LATE_ANSWERS:
        for first_gap in GAPS:
            for second_gap in GAPS:
                failure = await run_trial(env, number, late, first_gap, second_gap)
                if failure is not None:
                    failures.append(failure)
                number += 1
    await final_image(env)
    if failures:
        what, message = failures[0]
        env.fail(f"{len(failures)} of {number} trials saw the line's value go back, first {what}: {message}")
