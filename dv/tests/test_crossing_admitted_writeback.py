"""An invalidating snoop that crosses a write-back already admitted behind it."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.crossing import crossed_request
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, Snp, State, tagged_line

# owner, reader, request, cycles from the snoop to the write-back and to
# the answer. An answer on the contract's last cycle leaves the write-back
# time to be admitted first, and one a few cycles after the write-back
# finds it still waiting for a slot.
ROUNDS = [
    (1, 2, Req.READ_UNIQUE, 1, 23),
    (2, 0, Req.READ_UNIQUE, 2, 4),
    (0, 3, Req.READ_UNIQUE, 1, 23),
    (3, 1, Req.READ_UNIQUE, 3, 5),
    (1, 0, Req.READ_UNIQUE, 2, 20),
    (2, 3, Req.READ_UNIQUE, 1, 3),
    (0, 1, Req.READ_UNIQUE, 2, 23),
    (3, 2, Req.READ_UNIQUE, 1, 12),
    (1, 3, Req.READ_UNIQUE, 3, 16),
    (2, 1, Req.READ_UNIQUE, 2, 23),
]


async def run_round(env, number, owner_index, reader_index, opcode, write_back_after, answer_after):
    line = shared_line(700 + number)
    env.watch_lines([line])
    v1 = tagged_line(0x90 + owner_index, number, line)
    await cluster_step(env, owner_index, Req.READ_UNIQUE, line, store=v1)

    txn, outcome, snoop, write_back = await crossed_request(env, owner_index, reader_index, opcode, line,
                                                            write_back_after, answer_after)
    expect_equal(env, f"round {number} owner answers without data", snoop.answer.data, None)
    expect_equal(env, f"round {number} reader gets v1 dirty", (txn.err, txn.data == v1, txn.state),
                 (Err.OKAY, True, State.UD))

    await write_back.finished.wait()
    admitted = write_back.admitted_before_crossing()
    back = env.model.cluster_request(owner_index, Req.WRITE_BACK_FULL, line)
    expect_equal(env, f"round {number} write-back superseded", back.superseded, not admitted)
    expect_equal(env, f"round {number} write-back response", (write_back.err, write_back.state),
                 (back.err, State.I))
    env.check_copies_against_model([line])

    # The new owner's store must survive the write-back that came after it
    v2 = tagged_line(0xa0 + reader_index, number, line)
    env.clusters[reader_index].store(line, v2)
    later = next(index for index in range(4) if index not in (owner_index, reader_index))
    txn, outcome = await cluster_step(env, later, Req.READ_SHARED, line)
    expect_equal(env, f"round {number} later read", (txn.data == v2, outcome.snoops),
                 (True, {reader_index: Snp.SHARED}))
    return admitted


# owner, reader, cleaner
STALE_ROUNDS = [(1, 2, 3), (3, 0, 2), (0, 1, 2), (2, 3, 1)]


async def run_stale_round(env, number, owner_index, reader_index, cleaner_index):
    """A CleanInvalid admitted between the ReadUnique and the write-back
    writes the reader's newer line v2 first, so the write-back's v1 is
    stale when its turn comes and must not reach the SLC or memory."""
    line = shared_line(740 + number)
    env.watch_lines([line])
    owner = env.clusters[owner_index]
    reader = env.clusters[reader_index]
    cleaner = env.clusters[cleaner_index]
    v1 = tagged_line(0xb0 + owner_index, number, line)
    v2 = tagged_line(0xc0 + reader_index, number, line)
    await cluster_step(env, owner_index, Req.READ_UNIQUE, line, store=v1)

    crossing = {}

    async def send_write_back():
        await env.cycles(1)
        crossing["write_back"] = owner.request(Req.WRITE_BACK_FULL, line)

    def hook(agent, snoop):
        if snoop.line != line or snoop.snoop_id & 1:
            return None
        crossing["snoop"] = snoop
        cocotb.start_soon(send_write_back())
        return SnoopPlan(delay=23, hold_state=True)

    # The three requests overlap, so the model follows them in chain order
    # once they are done
    env.track_model = False
    owner.snoop_hooks.insert(0, hook)
    read = reader.request(Req.READ_UNIQUE, line, store=v2)
    await env.wait_until(lambda: read.admit_credit_cycle is not None, 500, "ReadUnique admitted")
    clean = cleaner.request(Req.CLEAN_INVALID, line)
    await read.finished.wait()
    await clean.finished.wait()
    owner.snoop_hooks.remove(hook)
    write_back = crossing["write_back"]
    await write_back.finished.wait()

    what = f"stale round {number}"
    expect_equal(env, f"{what}: CleanInvalid admitted before the write-back",
                 clean.admit_credit_cycle < write_back.admit_credit_cycle, True)
    expect_equal(env, f"{what}: write-back admitted before the crossing",
                 write_back.admitted_before_crossing(), True)
    expect_equal(env, f"{what}: reader gets v1 dirty", (read.err, read.data == v1, read.state),
                 (Err.OKAY, True, State.UD))

    env.track_model = True
    model = env.model
    model.issue_write(owner_index, Req.WRITE_BACK_FULL, line, v1, admitted=write_back.admitted_before_crossing)
    for index, txn in ((reader_index, read), (cleaner_index, clean), (owner_index, write_back)):
        outcome = model.cluster_request(index, txn.opcode, line)
        expect_equal(env, f"{what}: {txn.opcode.name} response", (txn.err, txn.state),
                     (outcome.err, outcome.state if outcome.err == Err.OKAY else State.I))
        if txn is read:
            expect_equal(env, f"{what}: model gives the reader v1", outcome.data == v1, True)
            model.note_store(reader_index, line, v2)
    env.check_copies_against_model([line])

    txn, _ = await cluster_step(env, owner_index, Req.READ_SHARED, line)
    expect_equal(env, f"{what}: later read gets the cleaned v2", txn.data == v2, True)


@cocotb.test()
async def test_crossing_admitted_writeback(dut):
    """The owner gets a SnpUnique, sends WriteBackFull a cycle or two later
    and answers without data later still. A write-back admitted by then is
    not superseded: the reader still gets v1 as UD, and the write-back
    completes normally. One still waiting is superseded. In the last rounds
    a CleanInvalid admitted between the two writes the reader's newer line,
    and the admitted write-back must not write its stale v1 after it. The
    later reads and the final image show that no write was lost or
    reordered."""
    env = await start(dut, seed=131, watchdog=60_000)
    admitted = []
    for number, round_setting in enumerate(ROUNDS):
        admitted.append(await run_round(env, number, *round_setting))
    env.log.info(f"admitted before the crossing: {admitted}")
    expect_equal(env, "some crossed write-backs were admitted", any(admitted), True)
    expect_equal(env, "some crossed write-backs were still waiting", all(admitted), False)
    for number, round_setting in enumerate(STALE_ROUNDS):
        await run_stale_round(env, number, *round_setting)
    await final_image(env)
