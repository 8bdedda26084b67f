"""Review finding DR-4: snoop data needs no credit."""

import cocotb

from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Req, Snp, State, tagged_line


@cocotb.test()
async def test_dr04_snoop_data_no_credit(dut):
    """With both write-back credits held by buffered write-backs, a
    snooped cluster still returns its snoop data and the home takes it."""
    env = await start(dut, seed=64, watchdog=30_000, before=lambda env: env.clusters[0].set_manual_credits(1, 1))
    agent = env.clusters[0]
    first, second, snooped, blocker_line = (shared_line(130 + index) for index in range(4))
    env.watch_lines([first, second, snooped, blocker_line])

    # Cluster 0 makes three dirty lines. The data credit goes to the first read
    # and the home hands back the response credit with each dataless reply.
    await cluster_step(env, 0, Req.READ_UNIQUE, first, store=tagged_line(0x10, 1, first))
    agent.give_credits(data=2)
    await cluster_step(env, 0, Req.READ_UNIQUE, second, store=tagged_line(0x10, 1, second))
    await cluster_step(env, 0, Req.READ_UNIQUE, snooped, store=tagged_line(0x10, 1, snooped))

    # A stuck read at the head, then two write-backs that take both line credits
    blocker = agent.request(Req.READ_SHARED, blocker_line)
    held = [agent.request(Req.WRITE_BACK_FULL, line) for line in (first, second)]
    await env.wait_until(lambda: all(txn.data_done_cycle is not None for txn in held), 300,
                         "write-back data sent")
    expect_equal(env, "write-back credits left", agent.write_credits, 0)

    txn, outcome = await cluster_step(env, 1, Req.READ_UNIQUE, snooped, store=tagged_line(0x11, 1, snooped))
    expect_equal(env, "snoop", outcome.snoops, {0: Snp.UNIQUE})
    expect_equal(env, "dirty data passed", (txn.state, txn.data == tagged_line(0x10, 1, snooped)),
                 (State.UD, True))
    expect_equal(env, "no snoop timeout", await env.regs.read(IRQ_STATUS) & IRQ_SNOOP_TIMEOUT, 0)

    agent.give_credits(response=2, data=1)
    for txn in [blocker] + held:
        await txn.finished.wait()
    env.model.cluster_request(0, Req.READ_SHARED, blocker_line)
    for line in (first, second):
        env.model.cluster_request(0, Req.WRITE_BACK_FULL, line)
    env.check_copies_against_model([first, second, snooped, blocker_line])
    await final_image(env)
