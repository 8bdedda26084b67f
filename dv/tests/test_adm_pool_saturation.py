"""OVER_COUNT and the slot counters of the pool build at their top."""

import cocotb

from lib.deposit import EVENT_INDEX, deposit
from lib.maint import Maintenance, by_address
from lib.pool_env import SHARED_BASE, SHARED_LIMIT, PoolEnv, expect_equal
from lib.registers import ALL_REQUESTERS, IDLE_SLOTS, RECLAIMED_SLOTS, RegionSetting
from model.encodings import LINE_BYTES, MAINT_REQUESTER, NUM_SLOTS, SLOT_CYCLES, SLOT_IDLE, address_of, line_of
from model.maint_model import MaintOp
from test_adm_saturation import TOP32, deposit_checked, over_count_at_top


class PoolTransactions:
    """One read of an AXI port or one engine line on an idle pool, each on a new line."""

    def __init__(self, env):
        self.env = env
        self.next_line = 0
        self.maint = Maintenance(env)

    async def run(self, requester):
        env = self.env
        self.next_line += 1
        line = line_of(SHARED_BASE) + 0x200 + self.next_line
        if requester < MAINT_REQUESTER:
            result = await env.ports[requester].read_burst(address_of(line), LINE_BYTES, check=False)
            expect_equal(env, f"response of AXI port {requester}", result.resp, 0)
            return result
        await self.maint.enable_done_irq()
        await self.maint.run_checked(by_address(MaintOp.CLEAN_POC, line, line), check_dram=False)
        return None


@cocotb.test()
async def test_adm_pool_saturation(dut):
    """OVER_COUNT of every requester of the pool build saturates at 0xFFFF,
    and IDLE_SLOTS and RECLAIMED_SLOTS at 0xFFFFFFFF (white-box start of
    each count)."""
    env = PoolEnv(dut, seed=521, watchdog=60_000, slc_kib=32)
    await env.init([RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=False,
                                  time_critical=True)])
    runner = PoolTransactions(env)
    for requester in range(MAINT_REQUESTER + 1):
        await over_count_at_top(env, runner, requester)
        await env.quiesce()

    # An idle pool counts every slot. With every slot idle in the table, each
    # read is admitted in a reclaimed slot.
    await env.regs.set_shadow_table([SLOT_IDLE] * NUM_SLOTS)
    await env.regs.swap()
    await deposit(env, "EVENTS", EVENT_INDEX["IDLE_SLOTS"], TOP32 - 2)
    started = await env.regs.read(IDLE_SLOTS)
    if not TOP32 - 2 <= started <= TOP32 - 1:
        env.fail(f"IDLE_SLOTS reads {started:#x} just after a start at {TOP32 - 2:#x}")
    await env.cycles(4 * SLOT_CYCLES)
    expect_equal(env, "IDLE_SLOTS four slots after a start two below the top", await env.regs.read(IDLE_SLOTS),
                 TOP32)
    await deposit_checked(env, "EVENTS", EVENT_INDEX["RECLAIMED_SLOTS"], TOP32 - 1, RECLAIMED_SLOTS)
    reclaimed = TOP32 - 1
    for _ in range(3):
        await env.quiesce()
        before = await env.regs.read(IDLE_SLOTS)
        await runner.run(1)
        await env.cycles(4)
        reclaimed = min(TOP32, reclaimed + 1)
        expect_equal(env, "RECLAIMED_SLOTS after a read of port 1 with every slot idle",
                     await env.regs.read(RECLAIMED_SLOTS), reclaimed)
        expect_equal(env, "IDLE_SLOTS stays at its top", before, TOP32)
    await env.regs.write(RECLAIMED_SLOTS, 0)
    expect_equal(env, "RECLAIMED_SLOTS cleared at the top", await env.regs.read(RECLAIMED_SLOTS), 0)
    env.finish()
