"""Protocol model case PM-1: a WriteCleanFull that meets a back-invalidation."""

import cocotb

from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, State, tagged_line

FILTER_SETS = 512
FILTER_WAYS = 8
WRITER, ALLOCATOR, FILLER, LATER = 0, 1, 2, 3


def set_lines(base):
    return [shared_line(base + FILTER_SETS * index) for index in range(FILTER_WAYS + 1)]


async def back_invalidation_answered(env, cluster, line, since):
    def answered():
        return [snoop for index, snoop in env.snoops
                if index == cluster and snoop.line == line and snoop.snoop_id & 1 and snoop.cycle >= since
                and snoop.response_cycle is not None]
    await env.wait_until(lambda: answered(), 600, f"back-invalidation of {line:#x} in cluster {cluster}")
    return answered()[0]


async def run_round(env, number, pause_beats, shared):
    """The writer's WriteCleanFull waits in its port behind a read that has
    no data credit, while a ninth line of the set evicts its line. With
    pause_beats the write data also stops after two beats until the
    back-invalidation has reached the writer. With shared the writer holds
    SD beside a sharer."""
    lines = set_lines(20 + number)
    line, newcomer = lines[0], lines[-1]
    blocker_line = shared_line(40 + number)
    env.watch_lines([line, blocker_line])
    writer = env.clusters[WRITER]
    v1, v2 = tagged_line(0x40, number, line), tagged_line(0x43, number, line)

    if number:
        writer.give_credits(data=1)
    await cluster_step(env, WRITER, Req.READ_UNIQUE, line, store=v1)
    if shared:
        await cluster_step(env, LATER, Req.READ_SHARED, line)
    for filler in lines[1:FILTER_WAYS]:
        await cluster_step(env, FILLER, Req.READ_SHARED, filler)
        env.clusters[FILLER].silent_evict(filler)

    blocker = writer.request(Req.READ_SHARED, blocker_line)
    write_clean = writer.request(Req.WRITE_CLEAN_FULL, line)
    if pause_beats:
        write_clean.pause_after_beat = 1
    await env.wait_until(lambda: write_clean.issue_cycle is not None, 200, "WriteCleanFull sent")
    if not pause_beats:
        await env.wait_until(lambda: write_clean.data_done_cycle is not None, 200, "write-clean data sent")
    await env.cycles(40)

    # The paused beats resume right after the answer, while the newcomer's
    # read may still wait for DRAM, so that they arrive within the contract
    since = env.cycle

    async def resume_after_answer():
        answer = await back_invalidation_answered(env, WRITER, line, since)
        writer.resume_write_data(write_clean, answer.response_cycle + 3)

    if pause_beats:
        resumer = cocotb.start_soon(resume_after_answer())
    await cluster_step(env, ALLOCATOR, Req.READ_SHARED, newcomer)
    snoop = await back_invalidation_answered(env, WRITER, line, since)
    expect_equal(env, "writer answers the back-invalidation", (snoop.answer.state, snoop.answer.data),
                 (State.I, None))
    if pause_beats:
        await resumer
        await env.wait_until(lambda: write_clean.data_done_cycle is not None, 100, "write-clean data sent")
    if blocker.answered.is_set() or write_clean.answered.is_set():
        env.fail("held requests were answered without credits")

    # v1 came from the port buffer and is now the home's copy
    txn, _ = await cluster_step(env, LATER, Req.READ_UNIQUE, line, store=v2)
    expect_equal(env, "next owner reads the write-clean data", txn.data == v1, True)
    await cluster_step(env, LATER, Req.WRITE_BACK_FULL, line)

    writer.give_credits(response=1, data=1)
    await blocker.finished.wait()
    await write_clean.finished.wait()
    env.model.cluster_request(WRITER, Req.READ_SHARED, blocker_line)
    outcome = env.model.cluster_request(WRITER, Req.WRITE_CLEAN_FULL, line)
    expect_equal(env, "write-clean superseded in the model", outcome.superseded, True)
    expect_equal(env, "write-clean response", (write_clean.err, write_clean.state), (outcome.err, State.I))
    env.check_copies_against_model([line, blocker_line])

    # The superseded write-clean must not have put v1 back over v2
    txn, outcome = await cluster_step(env, FILLER, Req.READ_SHARED, line)
    expect_equal(env, "read after the write-clean", (txn.data == v2, outcome.snoops), (True, {}))
    env.clusters[FILLER].silent_evict(line)


@cocotb.test()
async def test_pm1_writeclean_meets_backinval(dut):
    """A WriteCleanFull waits in its port while a back-invalidation takes the
    line. The writer answers without data, the port hands on the buffered
    line as dirty data, and the write-clean completes with I and writes
    nothing. The pins cannot show where the port's buffer check falls
    against the tracker's read of the line, so the write-clean is held
    before admission, the case the model found."""
    env = await start(dut, seed=101, watchdog=40_000, before=lambda env: env.clusters[WRITER].set_manual_credits(1, 1))
    for number, (pause_beats, shared) in enumerate(((False, False), (True, False), (False, True), (True, True))):
        await run_round(env, number, pause_beats, shared)
    await final_image(env)
