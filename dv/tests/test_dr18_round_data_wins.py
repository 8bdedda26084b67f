"""Review finding DR-18: data of a successor's own round against the passed line."""

import cocotb

from lib.chain_cases import at_cycle, expect_no_timeouts, normal_timing, pin_log, round_of, slow_chain, snoops_to
from lib.steps import cluster_step, expect_equal, expect_outcome, final_image, shared_line, start
from model.encodings import Req, Snp, State, tagged_line

HOLDER, READER = 1, 2
OFFSETS = (9, 17, 25)


@cocotb.test()
async def test_dr18_round_data_wins(dut):
    """Cluster 1's ReadUnique of L reads v0, and cluster 2's ReadShared of L
    is admitted behind it and looks up with cluster 1 as owner. Cluster 1
    stores v1 when its grant arrives. Its answer to the SnpShared carries v1
    without passing dirtiness, or, when cluster 1 writes L back right after
    its CompAck, the port answers with the buffered v1 as clean data.
    Either way the reader must get v1 and not the v0 that its predecessor
    held."""
    env = await start(dut, seed=218, watchdog=60_000)
    number = 0
    for write_back in (False, True):
        for offset in OFFSETS:
            await one_trial(env, number, offset, write_back)
            number += 1
    normal_timing(env)
    await expect_no_timeouts(env)
    await final_image(env)


async def one_trial(env, number, offset, write_back):
    line = shared_line(400 + number)
    env.watch_lines([line])
    v1 = tagged_line(0x18, number, line)
    what = f"trial {number} ({'write-back' if write_back else 'store'}, reader {offset} cycles later)"
    holder, reader = env.clusters[HOLDER], env.clusters[READER]

    env.track_model = False
    slow_chain(env, [line])
    begin = env.cycle + 4
    await at_cycle(env, begin)
    first = holder.request(Req.READ_UNIQUE, line, store=v1)
    await at_cycle(env, begin + offset)
    second = reader.request(Req.READ_SHARED, line)
    await first.finished.wait()
    evicting = holder.request(Req.WRITE_BACK_FULL, line) if write_back else None
    await second.finished.wait()
    if evicting is not None:
        await evicting.finished.wait()
    normal_timing(env)
    pin_log(env, "holder", first)
    pin_log(env, "reader", second)

    # The reader was admitted before the holder finished with L, and its
    # SnpShared went to the holder after the holder's CompAck
    if second.issue_cycle + 3 >= first.compack_cycle:
        env.fail(f"{what}: the reader went out too late to wait on the chain")
    snoops = snoops_to(env, HOLDER, line, first.compack_cycle, second.end_cycle)
    if not snoops or Snp(snoops[0].opcode) != Snp.SHARED:
        env.fail(f"{what}: no SnpShared to the holder after its CompAck: {snoops}")
    if write_back:
        if evicting.cancelled:
            env.fail(f"{what}: the SnpShared reached the holder before its write-back went out")
        env.log.info(f"{what}: write-back sent {evicting.issue_cycle}, SnpShared {snoops[0].cycle}")

    # Model in chain order
    model = env.model
    outcome = model.cluster_request(HOLDER, Req.READ_UNIQUE, line)
    expect_outcome(env, f"{what} holder", first, outcome)
    if first.state in (State.UC, State.UD):
        model.note_store(HOLDER, line, v1)
    if write_back:
        model.issue_write(HOLDER, Req.WRITE_BACK_FULL, line, v1)
    outcome = model.cluster_request(READER, Req.READ_SHARED, line)
    expect_outcome(env, f"{what} reader", second, outcome)
    expect_equal(env, f"{what} reader gets v1", second.data == v1, True)
    expect_equal(env, f"{what} reader snoops", round_of(env, line, first.compack_cycle, second.end_cycle),
                 outcome.snoops)
    if write_back:
        model.admit_write(HOLDER, line)
        outcome = model.cluster_request(HOLDER, Req.WRITE_BACK_FULL, line)
        expect_outcome(env, f"{what} write-back", evicting, outcome)
    env.check_copies_against_model([line])
    env.track_model = True

    # Whoever answers next must give v1
    for agent in env.clusters:
        if agent.state(line) in (State.SC, State.UC):
            agent.silent_evict(line)
    txn, _ = await cluster_step(env, 0, Req.READ_SHARED, line)
    expect_equal(env, f"{what} later reader gets v1", txn.data == v1, True)
