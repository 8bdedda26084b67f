"""A snoop round that meets a quarantined (cluster, identifier) pair is logged as a timeout."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.latency import LatencyChecker
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS, LOG_OVERFLOW, LOG_VALID, SNOOP_LOG
from lib.steps import expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, Snp, State, tagged_line

OWNER = 3
READER = 0
OTHER_READER = 1
# The late answer comes long after the reader's entry has retired, so the
# reader's next request opens its round while the pair is still quarantined
LATE = 800
RETIRE_WAIT = 200
ENTRIES_PER_CLUSTER = 2


def snoop_log_fields(first):
    return first & (LOG_VALID | LOG_OVERFLOW), (first >> 4) & 0xF, (first >> 8) & 0x1F


@cocotb.test()
async def test_quarantine_logged(dut):
    """Cluster 3 owns two lines and misses the contract on a snoop of the
    first, which quarantines the pair (3, identifier of the reader's entry).
    The reader's next request, a ReadShared of the second line, takes the
    same entry, so its round finishes at once as timed out and cluster 3
    never sees it. SNOOP_LOG must hold that round (late cluster 3, the
    identifier, the second line) and IRQ_STATUS[0] must rise again, and the
    reader must get ErrNonData within its bound."""
    env = await start(dut, seed=721, watchdog=30_000)
    env.track_model = False
    first, second = shared_line(2300), shared_line(2301)
    env.watch_lines([first, second])
    owner = env.clusters[OWNER]
    for index, line in enumerate((first, second)):
        txn = await owner.read_unique(line, store=tagged_line(0x50 + OWNER, index + 1, line))
        expect_equal(env, f"owner takes {line:#x}", (txn.err, owner.state(line)), (Err.OKAY, State.UD))

    late = []

    def hook(agent, snoop):
        if snoop.line != first or late:
            return None
        late.append(snoop)
        return SnoopPlan(delay=LATE, late=True, hold_state=True)

    owner.snoop_hooks = [hook]
    checker = LatencyChecker(env)

    # The reader takes the lowest-numbered free entry of its own two
    expected_id = (ENTRIES_PER_CLUSTER * READER) << 1
    reader = env.clusters[READER]
    timed_out = await reader.run_request(Req.READ_SHARED, first)
    expect_equal(env, "ReadShared of the late owner's line", (timed_out.err, timed_out.with_data),
                 (Err.NON_DATA, False))
    expect_equal(env, "late snoop", (len(late), Snp(late[0].opcode), late[0].snoop_id),
                 (1, Snp.SHARED, expected_id))
    expect_equal(env, "SNOOP_LOG after the missed contract",
                 snoop_log_fields(await env.regs.read(SNOOP_LOG)), (LOG_VALID, 1 << OWNER, expected_id))
    await env.regs.write(SNOOP_LOG, LOG_VALID)
    await env.regs.write(IRQ_STATUS, IRQ_SNOOP_TIMEOUT)
    expect_equal(env, "SNOOP_LOG after clearing", await env.regs.read(SNOOP_LOG) & LOG_VALID, 0)
    expect_equal(env, "IRQ_STATUS[0] after clearing", await env.regs.read(IRQ_STATUS) & IRQ_SNOOP_TIMEOUT, 0)

    # Round toward the quarantined pair
    await env.cycles(RETIRE_WAIT)
    if late[0].response_cycle is not None:
        env.fail("the late answer came before the second request, so the pair was no longer quarantined")
    checker.start()
    mark = env.cycle
    quarantined = await reader.run_request(Req.READ_SHARED, second)
    expect_equal(env, "ReadShared whose round meets the quarantine",
                 (quarantined.err, quarantined.state, quarantined.with_data), (Err.NON_DATA, State.I, False))
    expect_equal(env, "snoops of the second line", env.snoops_between(mark, line=second), [])
    if late[0].response_cycle is not None:
        env.fail(f"the late answer came in cycle {late[0].response_cycle}, before the second round ended")
    first_word, logged_line = await env.regs.read_log(SNOOP_LOG)
    env.log.info(f"SNOOP_LOG {first_word:#x}, line {logged_line:#x}")
    expect_equal(env, "SNOOP_LOG valid, overflow, late clusters and identifier", snoop_log_fields(first_word),
                 (LOG_VALID, 1 << OWNER, expected_id))
    expect_equal(env, "SNOOP_LOG line", logged_line, second)
    expect_equal(env, "IRQ_STATUS[0] after the quarantined round",
                 await env.regs.read(IRQ_STATUS) & IRQ_SNOOP_TIMEOUT, IRQ_SNOOP_TIMEOUT)
    summary = checker.check(requesters=(READER,))
    count, worst, bounds = summary[READER]
    if worst is None:
        env.fail("the ReadShared of the quarantined round got no pin latency")
    env.log.info(f"quarantined round answered in {worst} cycles at the pins, bound {bounds}")

    # Once the late answer is in, the owner is snooped again and supplies its line
    await env.wait_until(lambda: late[0].response_cycle is not None, LATE + 100, "late answer")
    owner.snoop_hooks = []
    await env.cycles(20)
    mark = env.cycle
    after = await env.clusters[OTHER_READER].run_request(Req.READ_SHARED, second)
    expect_equal(env, "ReadShared after the late answer", (after.err, after.with_data), (Err.OKAY, True))
    snooped = {cluster: Snp(snoop.opcode) for cluster, snoop in env.snoops_between(mark, line=second)}
    expect_equal(env, "owner snooped again", snooped, {OWNER: Snp.SHARED})
    await env.regs.write(SNOOP_LOG, LOG_VALID)
    await env.regs.write(IRQ_STATUS, IRQ_SNOOP_TIMEOUT)
    await final_image(env)
