"""Review finding DR-5: SLC way pinning."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.steps import cluster_step, expect_equal, final_image, io_read_step, shared_line, start
from model.encodings import LINE_BYTES, Req, State, address_of, tagged_line

SLC_SETS = 256
FILLS = 12


@cocotb.test()
async def test_dr05_pinned_way(dut):
    """A CleanUnique owes its SLC way the dirty data of a slow snoop
    while AXI reads fill the same SLC set. The way must not be reused
    meanwhile."""
    env = await start(dut, seed=65, watchdog=60_000)
    for round_index in range(4):
        line = shared_line(140 + round_index)
        same_set = [line + SLC_SETS * (1 + index) for index in range(FILLS)]
        env.watch_lines([line])
        v1 = tagged_line(0x11, round_index, line)

        # Cluster 1 owns the line dirty and cluster 2 shares it
        await cluster_step(env, 1, Req.READ_UNIQUE, line, store=v1)
        await cluster_step(env, 2, Req.READ_SHARED, line)
        expect_equal(env, "dirty owner", env.clusters[1].state(line), State.SD)

        # Cluster 1 answers the CleanUnique's snoop late in the contract while
        # every AXI port fills lines of the same set
        delay = 12 + 2 * round_index
        env.clusters[1].snoop_hooks = [lambda agent, snoop, line=line, delay=delay:
                                       SnoopPlan(delay) if snoop.line == line else None]
        clean = env.clusters[2].request(Req.CLEAN_UNIQUE, line)
        fills = [cocotb.start_soon(io_fill(env, port, same_set[port::4])) for port in range(4)]
        await clean.finished.wait()
        for task in fills:
            await task
        env.clusters[1].snoop_hooks = []
        outcome = env.model.cluster_request(2, Req.CLEAN_UNIQUE, line)
        expect_equal(env, "CleanUnique grant", clean.state, outcome.state)

        # The clean copy goes away silently, so only the SLC holds v1
        env.clusters[2].silent_evict(line)
        txn, _ = await cluster_step(env, 3, Req.READ_SHARED, line)
        expect_equal(env, "dirty data kept in the SLC", txn.data == v1, True)
        for other in same_set:
            await io_read_step(env, 0, address_of(other), LINE_BYTES)
    await final_image(env)


async def io_fill(env, port, lines):
    for line in lines:
        result = await env.ports[port].read(address_of(line), LINE_BYTES)
        if result.resp != 0:
            env.fail(f"fill read of {line:#x} answered {int(result.resp)}")
