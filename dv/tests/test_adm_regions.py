"""A region rewritten with the REGION_BUSY procedure while requests wait and entries are live."""

import cocotb
from cocotb.triggers import RisingEdge

from lib.cluster_agent import HOME_CREDIT_LIMIT
from lib.registers import REGION, REGION_STRIDE, RegionSetting
from lib.steps import cluster_step, expect_equal, expect_outcome, final_image, start
from model.encodings import Err, Req, line_of, tagged_line
from test_adm_entries import REGION_BUSY, TC_HOSTS, Admission, admission_regions, reserved_entries

MOVING = 5
MOVING_BASE = 0x0070_0000
MOVING_LIMIT = 0x0070_FFFF
CLUSTER = 2
BUSY_POLL_LIMIT = 400


def moving_region(time_critical):
    return RegionSetting(MOVING, MOVING_BASE, MOVING_LIMIT, TC_HOSTS, shareable=True, time_critical=time_critical)


class Moving:
    def __init__(self, env, adm):
        self.env = env
        self.adm = adm
        self.agent = env.clusters[CLUSTER]
        self.next_line = line_of(MOVING_BASE)

    def line(self):
        self.next_line += 1
        return self.next_line

    def request(self, opcode, line, credits=True):
        """With credits off the request stays incomplete at the port until
        release, so it waits for admission as long as the test likes. Note
        that a ReadShared answered with data hands its response credit back
        unused, and an error hands back its data credit, so only a run of
        reads with data keeps the data credits exact."""
        if credits:
            self.agent.give_credits(response=1, data=1)
        return self.agent.request(opcode, line)

    def release(self):
        self.agent.give_credits(response=1, data=1)

    async def wait_admitted(self, txns):
        await self.env.wait_until(lambda: all(txn.line in self.adm.log.reads for txn in txns), 2000,
                                  "DRAM reads of the live requests")

    async def disable(self):
        """Step 1"""
        await self.env.regs.write(REGION + REGION_STRIDE * MOVING, 0)
        self.env.model.regions[MOVING].enable = False

    async def wait_not_busy(self, live):
        """Step 2. Bit MOVING must read 1 while a live transaction of the
        region has not yet sent its CompAck, and 0 only after every one has."""
        env = self.env
        reads = 0
        while True:
            begin = env.cycle
            value = await env.regs.read(REGION_BUSY)
            reads += 1
            if not (value >> MOVING) & 1:
                late = [txn for txn in live if txn.compack_cycle is None or txn.compack_cycle >= begin]
                if late:
                    env.fail(f"REGION_BUSY bit {MOVING} read 0 in cycle {begin} while the read of "
                             f"{late[0].line:#x} was live (CompAck {late[0].compack_cycle})")
                return reads
            if reads > BUSY_POLL_LIMIT:
                env.fail(f"REGION_BUSY still {value:#x} after {reads} reads")
            await RisingEdge(env.clock)

    async def rewrite(self, time_critical):
        """Steps 3 and 4"""
        setting = moving_region(time_critical)
        offset = REGION + REGION_STRIDE * MOVING
        regs = self.env.regs
        await regs.write(offset + 0x04, setting.base & 0xFFFFF000)
        await regs.write(offset + 0x08, (setting.base >> 32) & 0xFF)
        await regs.write(offset + 0x0C, setting.limit & 0xFFFFF000)
        await regs.write(offset + 0x10, (setting.limit >> 32) & 0xFF)
        control = 1 | (1 << 1) | (int(time_critical) << 2) | (0xFF << 8) | (TC_HOSTS << 16)
        await regs.write(offset, control)
        self.env.model.set_region(MOVING, setting.model())

    def check(self, txn, opcode=Req.READ_SHARED):
        outcome = self.env.model.cluster_request(CLUSTER, opcode, txn.line)
        expect_outcome(self.env, f"cluster {CLUSTER} {opcode.name} of {txn.line:#x}", txn, outcome)

    def expect_decode_error(self, txn):
        expect_equal(self.env, f"read of {txn.line:#x} while its region was off", txn.err, Err.DECODE)
        if txn.line in self.adm.log.reads:
            self.env.fail(f"read of {txn.line:#x} answered ErrDecode still went to DRAM")

    async def pair_at_limit_one(self):
        """Two reads of the region at TC_ENTRIES 1: side by side when the
        region is best-effort, one after the other when it is time-critical."""
        first = self.request(Req.READ_SHARED, self.line())
        second = self.request(Req.READ_SHARED, self.line())
        await first.finished.wait()
        await second.finished.wait()
        self.check(first)
        self.check(second)
        for txn in (first, second):
            entry = self.adm.ar(txn)[1]
            if self.env.model.regions[MOVING].time_critical and entry not in reserved_entries(CLUSTER):
                self.env.fail(f"time-critical read of {txn.line:#x} in entry {entry}")
        return self.adm.ar(second)[0] < first.compack_cycle


@cocotb.test()
async def test_adm_region_rewrite(dut):
    regions = admission_regions() + [moving_region(False)]

    def manual(env):
        env.clusters[CLUSTER].set_manual_credits(0, 0)
        env.clusters[CLUSTER].grant_from = 0

    env = await start(dut, regions=regions, seed=411, before=manual, watchdog=60_000)
    env.dram.slowest = True
    adm = Admission(env)
    moving = Moving(env, adm)
    await adm.set_limit(CLUSTER, 1)
    expect_equal(env, "REGION_BUSY when idle", await env.regs.read(REGION_BUSY), 0)

    # Best-effort at limit 1 runs side by side
    if not await moving.pair_at_limit_one():
        env.fail("two best-effort reads at TC_ENTRIES 1 ran one after the other")

    # Best-effort to time-critical, with two reads live and one waiting
    stored = moving.line()
    live = [moving.request(Req.READ_UNIQUE, stored),
            moving.request(Req.READ_SHARED, moving.line())]
    waiting = moving.request(Req.READ_SHARED, moving.line(), credits=False)
    await moving.wait_admitted(live)
    live_outcomes = [env.model.cluster_request(CLUSTER, Req.READ_UNIQUE, live[0].line),
                     env.model.cluster_request(CLUSTER, Req.READ_SHARED, live[1].line)]
    await moving.disable()
    reads = await moving.wait_not_busy(live)
    await moving.rewrite(time_critical=True)
    if waiting.reserve_cycle is not None:
        env.fail("the waiting read was complete before its data credit was given")
    moving.release()
    await waiting.finished.wait()
    for txn, outcome in zip(live, live_outcomes):
        expect_outcome(env, f"read of {txn.line:#x} live through the change", txn, outcome)
    moving.agent.store(stored, tagged_line(0x52, 1, stored))
    moving.check(waiting)
    entry = adm.ar(waiting)[1]
    if entry not in reserved_entries(CLUSTER):
        env.fail(f"read that waited through the change to time-critical ran in entry {entry}")
    env.log.info(f"region became time-critical after {reads} REGION_BUSY reads")

    if await moving.pair_at_limit_one():
        env.fail("two time-critical reads at TC_ENTRIES 1 ran side by side")

    # Time-critical to best-effort, one read live and one held back by the limit
    first = moving.request(Req.READ_SHARED, moving.line())
    held = moving.request(Req.READ_SHARED, moving.line())
    await moving.wait_admitted([first])
    first_outcome = env.model.cluster_request(CLUSTER, Req.READ_SHARED, first.line)
    await moving.disable()
    if not (await env.regs.read(REGION_BUSY) >> MOVING) & 1 and first.compack_cycle is None:
        env.fail("REGION_BUSY clear right after the disable write with a read of the region live")
    await moving.wait_not_busy([first])
    await held.finished.wait()
    moving.expect_decode_error(held)
    env.model.cluster_request(CLUSTER, Req.READ_SHARED, held.line)
    await first.finished.wait()
    expect_outcome(env, f"time-critical read of {first.line:#x} live through the change", first, first_outcome)
    await moving.rewrite(time_critical=False)
    if not await moving.pair_at_limit_one():
        env.fail("two reads ran one after the other after the region went back to best-effort")

    # Region left disabled
    await moving.disable()
    orphan = moving.request(Req.READ_SHARED, moving.line())
    await orphan.finished.wait()
    moving.expect_decode_error(orphan)
    expect_equal(env, "REGION_BUSY with the region off", await env.regs.read(REGION_BUSY), 0)

    # The line written under the old attributes is read back by another cluster
    await moving.rewrite(time_critical=True)
    await cluster_step(env, 0, Req.READ_SHARED, stored)
    agent = env.clusters[CLUSTER]
    agent.give_credits(response=HOME_CREDIT_LIMIT - agent.home_response_held,
                       data=HOME_CREDIT_LIMIT - agent.home_data_held)
    await final_image(env)
