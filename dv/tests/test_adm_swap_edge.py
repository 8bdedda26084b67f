"""SWAP writes in the last cycles of a frame."""

import cocotb

from lib.registers import ACTIVE_SLOT, SHADOW_SLOT, STATUS, STATUS_SWAP_PENDING, SWAP
from lib.steps import expect_equal, start
from model.encodings import FRAME_CYCLES, NUM_SLOTS, SLOT_IDLE, reset_slot_owner
from test_adm_edges import host_delay, write_at
from test_counters_update import find_slot_clock
from test_latency_worst_case import at_cycle
from test_monitors import ApbAccesses

# A write with its access phase k cycles before a frame boundary, for each k
LEADS = (1, 2, 3, 4, 8)
ATTEMPTS = 12


@cocotb.test()
async def test_adm_swap_edge(dut):
    """A SWAP write applies from the cycle after its access phase, as a
    TC_ENTRIES write does, so a write in the last cycle of a frame swaps at
    the boundary that follows it. STATUS and SWAP read pending until then,
    and ACTIVE_SLOT shows the new table from then on."""
    env = await start(dut, seed=471, watchdog=40_000)
    regs = env.regs
    accesses = ApbAccesses(env)
    clock = await find_slot_clock(env, accesses)
    delay = await host_delay(env, accesses)
    tables = [[SLOT_IDLE] * NUM_SLOTS, [reset_slot_owner(slot) for slot in range(NUM_SLOTS)]]
    active = tables[1]
    reached = []
    late = []
    for lead in LEADS:
        new = tables[0] if active is tables[1] else tables[1]
        for slot, owner in enumerate(new):
            await regs.write(SHADOW_SLOT + 4 * slot, owner)
        written = None
        for _ in range(ATTEMPTS):
            boundary = clock.frame_start + FRAME_CYCLES * ((env.cycle - clock.frame_start) // FRAME_CYCLES + 1)
            if boundary - env.cycle < 40:
                boundary += FRAME_CYCLES
            written = await write_at(env, accesses, delay, SWAP, 1, boundary - lead)
            if written is not None:
                break
            await env.cycles(FRAME_CYCLES // 2)
        if written is None:
            env.fail(f"no SWAP write landed {lead} cycles before a frame boundary")
        reached.append(lead)

        # Pending until the boundary, swapped from it on
        await at_cycle(env, boundary + 4)
        pending = await regs.read(SWAP) & 1
        if pending:
            late.append(lead)
            await at_cycle(env, boundary + FRAME_CYCLES + 4)
            expect_equal(env, f"SWAP a frame after a write {lead} cycles before the boundary",
                         await regs.read(SWAP) & 1, 0)
        expect_equal(env, "STATUS swap pending after the boundary", await regs.read(STATUS) & STATUS_SWAP_PENDING, 0)
        for slot in (0, 1, NUM_SLOTS - 1):
            expect_equal(env, f"ACTIVE_SLOT[{slot}] after a swap written {lead} cycles before the boundary",
                         await regs.read(ACTIVE_SLOT + 4 * slot), new[slot])
        active = new
    if late:
        env.fail(f"SWAP writes {late} cycles before a frame boundary swapped a frame late")
    env.log.info(f"SWAP writes landed {reached} cycles before a frame boundary")
    accesses.running = False
    env.finish()
