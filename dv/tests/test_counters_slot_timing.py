"""Slot counters at the edge of their fold: reads and clears one and two cycles after a slot start."""

import cocotb

from lib.latency import CLUSTER_ELIGIBLE
from lib.registers import RECLAIMED_SLOTS
from lib.steps import expect_equal, shared_line, start
from model.encodings import SLOT_CYCLES, Req, reset_slot_owner
from test_counters_update import KEPT_BEFORE, SEEN_AFTER, access, find_slot_clock, idle_slot_timing
from test_latency_worst_case import at_cycle
from test_monitors import ApbAccesses


@cocotb.test()
async def test_counters_slot_timing(dut):
    """An idle slot is an event of its first cycle b, so a read in b + 1
    does not see it, a read in b + 2 does, a clear in b + 1 keeps it and a
    clear in b + 2 removes it."""
    env = await start(dut, seed=83, watchdog=20_000)
    accesses = ApbAccesses(env)
    clock = await find_slot_clock(env, accesses)
    await idle_slot_timing(env, accesses, clock, list(range(SLOT_CYCLES)))
    accesses.running = False
    env.finish()


@cocotb.test()
async def test_counters_reclaim_timing(dut):
    """A ReadShared of cluster 0 in a slot it does not own is a
    RECLAIMED_SLOTS event of that slot's first cycle b. Reads and clears
    follow it from b - 1 to b + 4."""
    env = await start(dut, seed=86, watchdog=40_000)
    regs = env.regs
    accesses = ApbAccesses(env)
    clock = await find_slot_clock(env, accesses)
    agent = env.clusters[0]
    line = shared_line(42)
    cases = set()
    for trial in range(4 * SLOT_CYCLES):
        await env.quiesce()
        await regs.write(RECLAIMED_SLOTS, 0)
        issued = env.cycle + 30 + trial % SLOT_CYCLES
        admitted = clock.next_start(issued + CLUSTER_ELIGIBLE)
        if reset_slot_owner(clock.slot_of(admitted)) == 0:
            continue
        clearing = trial % 2 == 1
        await at_cycle(env, issued)
        txn = agent.request(Req.READ_SHARED, line)
        samples = []
        while not samples or samples[-1][0] < admitted + (1 if clearing else 4):
            if clearing:
                _, cycle = await access(env, accesses, regs.write(RECLAIMED_SLOTS, 0))
                samples.append((cycle, None))
            else:
                value, cycle = await access(env, accesses, regs.read(RECLAIMED_SLOTS))
                samples.append((cycle, value))
        await txn.finished.wait()
        agent.silent_evict(line)
        if txn.issue_cycle != issued:
            env.fail(f"probe went out in cycle {txn.issue_cycle}, not {issued}")
        if clearing:
            last = samples[-1][0]
            expect_equal(env, f"RECLAIMED_SLOTS after a clear {last - admitted} cycles after the slot start",
                         await regs.read(RECLAIMED_SLOTS), int(last - KEPT_BEFORE <= admitted))
            cases.add(("write", last - admitted))
        else:
            for cycle, value in samples:
                expect_equal(env, f"RECLAIMED_SLOTS read {cycle - admitted} cycles after the slot start", value,
                             int(cycle - SEEN_AFTER >= admitted))
                cases.add(("read", cycle - admitted))
    wanted = {("write", 1), ("write", 2), ("read", 1), ("read", 2)}
    if not wanted <= cases:
        env.fail(f"the RECLAIMED_SLOTS cases {sorted(wanted - cases)} were never reached")
    accesses.running = False
    env.finish()
