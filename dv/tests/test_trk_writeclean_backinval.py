"""Tracker review: a back-invalidation that meets a WriteCleanFull whose line the home has already read."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.steps import expect_equal, final_image, shared_line, start
from model.encodings import Req, State, tagged_line

FILTER_SETS = 512
FILTER_WAYS = 8
TRIALS = 24
WRITER, HOLDER, ALLOCATOR, FILLER = 0, 3, 1, 2


def set_lines(base):
    return [shared_line(base + FILTER_SETS * index) for index in range(FILTER_WAYS + 1)]


async def trial(env, number, results):
    """Fill one filter set so that the writer's line is the next victim, then
    let the writer's WriteCleanFull wait behind a reader of its line while
    a ninth line of the set allocates. The snoop delay moves the end of the
    reader, and with it the write-clean, across the allocation."""
    lines = set_lines(1 + number)
    target, newcomer = lines[0], lines[-1]
    writer, holder = env.clusters[WRITER], env.clusters[HOLDER]
    env.watch_lines([target])

    await writer.read_unique(target, store=tagged_line(WRITER, number, target))
    for line in lines[1:FILTER_WAYS]:
        await env.clusters[FILLER].read_shared(line)
        env.clusters[FILLER].silent_evict(line)

    delay = 4 + 4 * (number % 3)
    gap = delay + 2 + 2 * (number // 3)
    write_clean = {}

    def snoop_hook(agent, snoop):
        if snoop.line != target or snoop.snoop_id & 1:
            return None
        if "txn" not in write_clean:
            # The reader's SnpShared: the writer sends its WriteCleanFull now
            write_clean["txn"] = agent.request(Req.WRITE_CLEAN_FULL, target)
            write_clean["snoop"] = snoop.cycle
        return SnoopPlan(delay=delay)

    writer.snoop_hooks.insert(0, snoop_hook)
    reader = holder.request(Req.READ_SHARED, target)
    await env.wait_until(lambda: "txn" in write_clean, 400, "the reader's snoop")
    await env.cycles(max(0, write_clean["snoop"] + gap - env.cycle))
    allocation = env.clusters[ALLOCATOR].request(Req.READ_SHARED, newcomer)
    await reader.finished.wait()
    txn = write_clean["txn"]
    await txn.finished.wait()
    await allocation.finished.wait()
    writer.snoop_hooks.remove(snoop_hook)

    back = [snoop for snoop in writer.snoop_log
            if snoop.line == target and snoop.snoop_id & 1 and snoop.cycle >= txn.issue_cycle and
            snoop.cycle <= txn.end_cycle]
    results.append((number, delay, gap, bool(back), txn.state))
    if back and txn.state != State.I:
        env.fail(f"trial {number}: WriteCleanFull of {target:#x} granted {txn.state.name} after a "
                 f"back-invalidation took the writer's copy at cycle {back[0].cycle}, so the filter no "
                 f"longer lists cluster {WRITER}; expected I")

    # Leave nothing behind in the clusters for the next trial
    await env.quiesce()
    for agent in env.clusters:
        for line in lines:
            if agent.state(line) in (State.SC, State.UC):
                agent.silent_evict(line)
    await env.flush_clusters()


@cocotb.test()
async def test_trk_writeclean_backinval(dut):
    env = await start(dut, seed=93, watchdog=200_000)
    env.track_model = False
    for agent in env.clusters:
        agent.compack_delay = (1, 1)
    results = []
    for number in range(TRIALS):
        await trial(env, number, results)
    crossed = [item for item in results if item[3]]
    env.log.info(f"{len(crossed)} of {len(results)} trials met a back-invalidation during the write-clean: "
                 f"{[(number, delay, gap, state.name) for number, delay, gap, _, state in crossed]}")
    expect_equal(env, "trials whose write-clean met the back-invalidation", bool(crossed), True)
    await final_image(env)
