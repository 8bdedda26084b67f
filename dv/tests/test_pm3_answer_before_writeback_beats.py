"""Protocol model case PM-3: a snoop answer that arrives before the write-back's last beat."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, State, tagged_line

# owner, reader, request, beats sent before the pause, answer and resume
# cycles after the snoop
ROUNDS = [
    (1, 2, Req.READ_SHARED, 1, 2, 12),
    (1, 2, Req.READ_SHARED, 0, 1, 20),
    (3, 0, Req.READ_SHARED, 2, 4, 6),
    (0, 3, Req.READ_SHARED, 1, 9, 18),
    (2, 1, Req.READ_UNIQUE, 1, 2, 12),
    (0, 2, Req.READ_UNIQUE, 0, 3, 20),
    (3, 1, Req.READ_UNIQUE, 2, 1, 8),
]


async def run_round(env, number, owner_index, reader_index, opcode, pause_after, answer_after, resume_after):
    line = shared_line(500 + number)
    env.watch_lines([line])
    owner = env.clusters[owner_index]
    v1 = tagged_line(0x70 + owner_index, number, line)
    await cluster_step(env, owner_index, Req.READ_UNIQUE, line, store=v1)

    crossing = {}

    def hook(agent, snoop):
        if snoop.line != line or snoop.snoop_id & 1:
            return None
        crossing["snoop"] = snoop
        agent.resume_write_data(write_back, snoop.cycle + resume_after)
        return SnoopPlan(delay=answer_after)

    write_back = owner.request(Req.WRITE_BACK_FULL, line)
    write_back.pause_after_beat = pause_after
    await env.wait_until(lambda: write_back.issue_cycle is not None, 200, "WriteBackFull sent")
    owner.snoop_hooks.insert(0, hook)
    txn, outcome = await cluster_step(env, reader_index, opcode, line)
    owner.snoop_hooks.remove(hook)

    snoop = crossing["snoop"]
    expect_equal(env, f"round {number} answer without data before the last write-back beat",
                 (snoop.answer.data, snoop.response_cycle < write_back.data_done_cycle), (None, True))
    expect_equal(env, f"round {number} snoops", outcome.snoops,
                 {owner_index: Snp.SHARED if opcode == Req.READ_SHARED else Snp.UNIQUE})
    expected_state = State.SC if opcode == Req.READ_SHARED else State.UD
    expect_equal(env, f"round {number} reader gets v1", (txn.data == v1, txn.state), (True, expected_state))
    if txn.end_cycle <= write_back.data_done_cycle:
        env.fail(f"round {number}: reader answered at {txn.end_cycle}, before the last write-back beat "
                 f"at {write_back.data_done_cycle}")

    await write_back.finished.wait()
    back = env.model.cluster_request(owner_index, Req.WRITE_BACK_FULL, line)
    expect_equal(env, f"round {number} write-back superseded", back.superseded, opcode == Req.READ_UNIQUE)
    expect_equal(env, f"round {number} write-back response", write_back.state, State.I)
    env.check_copies_against_model([line])

    later = next(index for index in range(4) if index not in (owner_index, reader_index))
    if opcode == Req.READ_SHARED:
        env.clusters[reader_index].silent_evict(line)
    txn, _ = await cluster_step(env, later, Req.READ_SHARED, line)
    expect_equal(env, f"round {number} later read", txn.data == v1, True)


@cocotb.test()
async def test_pm3_answer_before_writeback_beats(dut):
    """The owner sends WriteBackFull before the snoop arrives and stops its
    data after one to three beats. It answers the snoop without data before
    the last beat, which still comes within the snoop contract. The port
    must hold the answer until the line is whole and then pass the data on,
    clean for SnpShared and dirty for SnpUnique."""
    env = await start(dut, seed=103, watchdog=40_000)
    for number, round_setting in enumerate(ROUNDS):
        await run_round(env, number, *round_setting)
    await final_image(env)
