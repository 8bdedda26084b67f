"""Protocol model case PM-2: a write-back sent after the snoop reached the cluster."""

import cocotb

from lib.crossing import crossed_request
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, State, tagged_line

# owner, reader, request, cycles from the snoop to the write-back, to the answer
ROUNDS = [
    (1, 2, Req.READ_SHARED, 1, 3),
    (1, 2, Req.READ_SHARED, 2, 8),
    (3, 0, Req.READ_SHARED, 5, 12),
    (0, 1, Req.READ_SHARED, 11, 20),
    (2, 3, Req.READ_SHARED, 1, 22),
    (1, 2, Req.READ_UNIQUE, 1, 4),
    (2, 0, Req.READ_UNIQUE, 6, 14),
    (0, 3, Req.READ_UNIQUE, 15, 21),
]


async def run_round(env, number, owner_index, reader_index, opcode, write_back_after, answer_after):
    """The owner keeps its state when the snoop arrives, sends WriteBackFull
    some cycles later and answers later still, so its answer carries no data."""
    line = shared_line(400 + number)
    env.watch_lines([line])
    v1 = tagged_line(0x50 + owner_index, number, line)
    await cluster_step(env, owner_index, Req.READ_UNIQUE, line, store=v1)

    txn, outcome, snoop, write_back = await crossed_request(env, owner_index, reader_index, opcode, line,
                                                            write_back_after, answer_after)
    expect_equal(env, f"round {number} write-back sent after the snoop, before the answer",
                 snoop.cycle < write_back.issue_cycle <= snoop.response_cycle, True)
    expect_equal(env, f"round {number} owner answers without data", snoop.answer.data, None)
    expect_equal(env, f"round {number} snoops", outcome.snoops,
                 {owner_index: Snp.SHARED if opcode == Req.READ_SHARED else Snp.UNIQUE})
    expected_state = State.SC if opcode == Req.READ_SHARED else State.UD
    expect_equal(env, f"round {number} reader gets v1", (txn.data == v1, txn.state), (True, expected_state))

    await write_back.finished.wait()
    back = env.model.cluster_request(owner_index, Req.WRITE_BACK_FULL, line)
    expect_equal(env, f"round {number} write-back superseded", back.superseded, opcode == Req.READ_UNIQUE)
    expect_equal(env, f"round {number} write-back response", (write_back.err, write_back.state),
                 (back.err, State.I))
    env.check_copies_against_model([line])

    # The write-back wrote v1 (ReadShared) or nothing (ReadUnique)
    later = (reader_index + 1) % 4
    if later == owner_index:
        later = (later + 1) % 4
    if opcode == Req.READ_UNIQUE:
        v2 = tagged_line(0x60 + reader_index, number, line)
        env.clusters[reader_index].store(line, v2)
        txn, outcome = await cluster_step(env, later, Req.READ_SHARED, line)
        expect_equal(env, f"round {number} later read", (txn.data == v2, outcome.snoops),
                     (True, {reader_index: Snp.SHARED}))
    else:
        env.clusters[reader_index].silent_evict(line)
        txn, outcome = await cluster_step(env, later, Req.READ_SHARED, line)
        expect_equal(env, f"round {number} later read", txn.data == v1, True)


@cocotb.test()
async def test_pm2_snpshared_meets_late_writeback(dut):
    """The snoop passes the port while no write-back is buffered. The owner
    then sends WriteBackFull and answers without data. The port must check
    the answer against the write-back when the answer arrives, so the reader
    still gets v1. The rounds move the write-back and the answer over the
    snoop contract, and the last three use SnpUnique, which supersedes the
    write-back."""
    env = await start(dut, seed=102, watchdog=40_000)
    for number, round_setting in enumerate(ROUNDS):
        await run_round(env, number, *round_setting)
    await final_image(env)
