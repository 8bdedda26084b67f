"""Mutant m106: snoop data that the class drops is not passed down the chain."""

import cocotb

from lib.chain_cases import at_cycle, expect_no_timeouts, normal_timing, pin_log, slow_chain
from lib.steps import cluster_step, expect_outcome, final_image, shared_line, start
from model.encodings import Req, tagged_line

OWNER, FIRST, DROPPER, LAST = 3, 0, 1, 2
OFFSETS = ((10, 20), (12, 30), (16, 40))


@cocotb.test()
async def test_mut_m106_dropped_data_not_passed(dut):
    """Cluster 3 holds L dirty. Cluster 0 reads L shared, cluster 1 sends
    MakeInvalid for L, and cluster 2 reads L shared, each admitted while the
    one ahead still holds L. The MakeInvalid takes the line that the first
    read passes on, and its round brings cluster 3's dirty data, which it
    drops. It must then pass nothing, so the last read gets the line that
    the SLC or DRAM holds. Every answer must match the model taken in
    admission order."""
    env = await start(dut, seed=106, watchdog=60_000)
    for number, (dropper_offset, last_offset) in enumerate(OFFSETS):
        line = shared_line(500 + number)
        env.watch_lines([line])
        dirty = tagged_line(0x16, number, line)
        await cluster_step(env, OWNER, Req.READ_UNIQUE, line, store=dirty)

        env.track_model = False
        slow_chain(env, [line])
        begin = env.cycle + 4
        await at_cycle(env, begin)
        first = env.clusters[FIRST].request(Req.READ_SHARED, line)
        await at_cycle(env, begin + dropper_offset)
        dropper = env.clusters[DROPPER].request(Req.MAKE_INVALID, line)
        await at_cycle(env, begin + last_offset)
        last = env.clusters[LAST].request(Req.READ_SHARED, line)

        # The dropped data leaves the line at the value of the SLC or DRAM,
        # which the scoreboard takes as a new version once MakeInvalid is answered
        await dropper.answered.wait()
        env.scoreboard.write(f"cluster{DROPPER}", line, env.model.poc_line(line))
        for txn in (first, dropper, last):
            await txn.finished.wait()
        normal_timing(env)
        for name, txn in (("first", first), ("dropper", dropper), ("last", last)):
            pin_log(env, name, txn)
        if not first.end_cycle < dropper.end_cycle < last.end_cycle:
            env.fail(f"trial {number}: the three requests did not finish in issue order")

        model = env.model
        for name, cluster, opcode, txn in (("first", FIRST, Req.READ_SHARED, first),
                                           ("dropper", DROPPER, Req.MAKE_INVALID, dropper),
                                           ("last", LAST, Req.READ_SHARED, last)):
            outcome = model.cluster_request(cluster, opcode, line)
            expect_outcome(env, f"trial {number} {name}", txn, outcome)
        env.check_copies_against_model([line])
        env.track_model = True
    await expect_no_timeouts(env)
    await final_image(env)
