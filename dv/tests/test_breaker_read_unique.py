"""A ReadUnique that fills an SLC way over a dirty line and sees a late snoop answer."""

import random

import cocotb

from lib.steps import expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, State, address_of, tagged_line
from test_breaker_write_queue import BREAKER, BUDGET_LINES, OWNER, SLC_SETS, Round, late_plan, prepare, regions

READER = 0
ROUNDS = 3


async def read_round(env, state):
    """Cluster 0 reads L unique. The owner answers in time with its dirty
    line and the breaker late. The read fills SLC way 0 over the dirty D,
    so D goes to the write queue, and the owner's line must stay in way 0
    as a dirty line. A full-line write of a third line of the SLC set then
    takes way 0, and L must reach DRAM with the owner's value."""
    owner_value = tagged_line(0x90, state.number, state.line)
    mark = len(env.dram.write_log)
    txn = await env.clusters[READER].run_request(Req.READ_UNIQUE, state.line)
    await env.quiesce(limit=5000)
    await env.cycles(200)
    after_read = [line for _, line, _ in env.dram.write_log[mark:] if line in state.lines()]
    expect_equal(env, f"round {state.number}: read that saw the late answer",
                 (txn.err, env.clusters[OWNER].state(state.line)), (Err.NON_DATA, State.I))
    if state.dirty_slc not in after_read:
        env.fail(f"round {state.number}: the SLC victim did not reach DRAM: {[hex(line) for line in after_read]}")
    if state.line in after_read:
        env.fail(f"round {state.number}: the owner's in-time line went to the write queue instead of the SLC way")
    if len(set(after_read)) > BUDGET_LINES:
        env.fail(f"round {state.number}: {len(set(after_read))} lines in the write queue, over the slot budget")

    evictor = shared_line(state.line - shared_line(0) + 2 * SLC_SETS)
    result = await env.ports[0].write(address_of(evictor), tagged_line(0x97, state.number, evictor), snoop=False)
    expect_equal(env, f"round {state.number}: evicting write", int(result.resp), 0)
    await env.quiesce(limit=5000)
    await env.cycles(200)
    written = [data for _, line, data in env.dram.write_log[mark:] if line == state.line]
    if written != [owner_value]:
        env.fail(f"round {state.number}: eviction of way 0 wrote L {len(written)} times, expected once with the "
                 f"owner's line")


@cocotb.test()
async def test_breaker_read_unique(dut):
    """Cluster 3 answers every snoop late. In each round a ReadUnique of a
    line that the dirty owner answers in time must leave the owner's line
    dirty in the SLC way it filled, with its dirty victim the only line in
    the write queue, and the line must reach DRAM when that way is evicted."""
    env = await start(dut, regions=regions(), seed=671, watchdog=80_000)
    env.track_model = False
    rng = random.Random(env.seed)
    late = []
    env.clusters[BREAKER].snoop_hooks = [late_plan(rng, late)]
    for number in range(ROUNDS):
        state = Round(number)
        env.watch_lines(state.lines() + [shared_line(state.line - shared_line(0) + 2 * SLC_SETS)])
        await prepare(env, state)
        await read_round(env, state)
    if not late:
        env.fail("the breaker answered no snoop")
    env.clusters[BREAKER].snoop_hooks = []
    await env.cycles(200)
    await final_image(env, sample=64, rng=random.Random(env.seed))
