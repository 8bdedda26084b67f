"""Review finding DR-6: CleanUnique reserves data room."""

import cocotb

from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, State, tagged_line


@cocotb.test()
async def test_dr06_cleanunique_reserve(dut):
    """A CleanUnique waits for a data credit before admission, because it
    may turn into a ReadUnique that returns data."""
    env = await start(dut, seed=66, watchdog=30_000, before=lambda env: env.clusters[1].set_manual_credits(4, 1))
    requester = env.clusters[1]
    for round_index in range(2):
        line = shared_line(150 + round_index)
        env.watch_lines([line])
        await cluster_step(env, 0, Req.READ_SHARED, line)
        await cluster_step(env, 1, Req.READ_SHARED, line)

        # Without a data credit at the home the CleanUnique is not complete
        clean = requester.request(Req.CLEAN_UNIQUE, line)
        await env.cycles(300)
        if clean.answered.is_set():
            env.fail("CleanUnique answered while the home had no data credit for it")

        if round_index == 0:
            # Nobody takes the copy: the answer is dataless once the credit comes
            given = env.cycle
            requester.give_credits(data=1)
            await clean.finished.wait()
            outcome = env.model.cluster_request(1, Req.CLEAN_UNIQUE, line)
            expect_equal(env, "dataless grant", (clean.with_data, clean.state), (False, outcome.state))
        else:
            await cluster_step(env, 3, Req.READ_UNIQUE, line, store=tagged_line(0x13, 1, line))
            given = env.cycle
            requester.give_credits(data=1)
            await clean.finished.wait()
            outcome = env.model.cluster_request(1, Req.CLEAN_UNIQUE, line)
            expect_equal(env, "lost copy answered with data", (clean.with_data, clean.state),
                         (True, outcome.state))
            expect_equal(env, "data of the last writer", clean.data, tagged_line(0x13, 1, line))
        if clean.end_cycle <= given:
            env.fail("CleanUnique answered before its data credit was granted")
        requester.store(line, tagged_line(0x12, round_index, line))
        expect_equal(env, "requester after the store", requester.state(line), State.UD)
    await final_image(env)
