"""Time-critical admission into reserved entries, TC_ENTRIES and REGION_BUSY."""

import cocotb

from lib.bounds import retire_allowance
from lib.registers import COMPACK_TIMEOUT, REGION, REGION_STRIDE
from lib.steps import UNMAPPED_BASE, best_effort_line, expect_equal, shared_line, standard_regions, start
from model.encodings import Err, Req, line_of

TC_ENTRIES = 0x030
REGION_BUSY = 0x034
TC_ENTRIES_RESET = 0x55
TWO_FOR_EVERY_CLUSTER = 0xAA
CLUSTER = 0

# Region 0 of the standard map is time-critical
TC_REGION = 0

# CompAck is held back for HOLD cycles under a CompAck timeout of 255, which
# keeps a tracker entry busy that long after its response
HOLD = 200
LONGEST_TIMEOUT = 255
STRAY_REQUESTS = 32


def hold_compack(lines):
    return lambda agent, txn: HOLD if txn.line in lines else None


async def held_reads(env, lines):
    """ReadShared of each line from the cluster, answered with its CompAck
    held back. Returns the transactions once all are answered."""
    agent = env.clusters[CLUSTER]
    agent.compack_hook = hold_compack(set(lines))
    txns = [agent.request(Req.READ_SHARED, line) for line in lines]
    for txn in txns:
        await txn.answered.wait()
    return txns


def still_held(env, held, txn, what):
    """Fail unless txn was answered while every held CompAck was still
    outstanding."""
    if any(other.compack_cycle is not None and other.compack_cycle <= txn.end_cycle for other in held):
        env.fail(f"{what} was answered in cycle {txn.end_cycle}, after a held CompAck")


def after_release(env, held, txn, what):
    """Fail unless txn was answered after the first held CompAck."""
    sent = [other.compack_cycle for other in held if other.compack_cycle is not None]
    if not sent or txn.end_cycle <= min(sent):
        env.fail(f"{what} was answered in cycle {txn.end_cycle}, before a held CompAck gave a "
                 f"reserved entry back")
    return txn.end_cycle - min(sent)


async def settle(env, txns):
    for txn in txns:
        await txn.finished.wait()
    env.clusters[CLUSTER].compack_hook = None
    await env.quiesce()


async def region_busy_clears(env, txns):
    """REGION_BUSY reads 0 once the entries have retired, which is within
    the retire allowance of the last response and CompAck."""
    last = max(max(txn.end_cycle, txn.compack_cycle or 0) for txn in txns)
    retire = retire_allowance(CLUSTER, env.model.regions)
    while True:
        busy = await env.regs.read(REGION_BUSY)
        if busy == 0:
            env.log.info(f"REGION_BUSY cleared {env.cycle - last} cycles after the last CompAck")
            return
        if env.cycle > last + retire + 2:
            env.fail(f"REGION_BUSY still {busy:#x} {env.cycle - last} cycles after the last CompAck")


@cocotb.test()
async def test_tc_admission(dut):
    """A time-critical request of a cluster whose reserved entries are busy
    is not admitted into a free pool entry in a reclaimed slot, while a
    best-effort one is. With TC_ENTRIES at 1 the second time-critical
    request waits for the first to retire, and a best-effort one does not."""
    env = await start(dut, regions=standard_regions(), seed=311, watchdog=60_000)
    regs = env.regs
    await regs.write(COMPACK_TIMEOUT, LONGEST_TIMEOUT)

    # Register reset value and the values a field refuses
    expect_equal(env, "TC_ENTRIES after reset", await regs.read(TC_ENTRIES), TC_ENTRIES_RESET)
    await regs.write(TC_ENTRIES, 0xFF)
    expect_equal(env, "TC_ENTRIES after writing 3 to every field", await regs.read(TC_ENTRIES),
                 TC_ENTRIES_RESET)
    await regs.write(TC_ENTRIES, 0x00)
    expect_equal(env, "TC_ENTRIES after writing 0 to every field", await regs.read(TC_ENTRIES),
                 TC_ENTRIES_RESET)
    await regs.write(TC_ENTRIES, 0x5B)
    expect_equal(env, "TC_ENTRIES after a mixed write", await regs.read(TC_ENTRIES),
                 0x58 | (TC_ENTRIES_RESET & 0x3))
    await regs.write(TC_ENTRIES, TWO_FOR_EVERY_CLUSTER)
    expect_equal(env, "REGION_BUSY while idle", await regs.read(REGION_BUSY), 0)

    # Both reserved entries hold time-critical reads. Every other requester
    # is idle, so slots are reclaimed and the pool is free, but a third
    # time-critical read must wait for a reserved entry.
    agent = env.clusters[CLUSTER]
    held = await held_reads(env, [shared_line(1), shared_line(2)])
    busy = await regs.read(REGION_BUSY)
    expect_equal(env, "REGION_BUSY with two time-critical reads live", busy, 1 << TC_REGION)
    third = agent.request(Req.READ_SHARED, shared_line(3))
    await third.answered.wait()
    gap = after_release(env, held, third, "the third time-critical read")
    env.log.info(f"third time-critical read answered {gap} cycles after the first held CompAck")
    await settle(env, held + [third])

    # The same with a best-effort read: it takes the pool in a reclaimed slot
    held = await held_reads(env, [shared_line(4), shared_line(5)])
    other = agent.request(Req.READ_SHARED, best_effort_line(6))
    await other.answered.wait()
    still_held(env, held, other, "the best-effort read")
    busy = await regs.read(REGION_BUSY)
    if not busy & (1 << TC_REGION):
        env.fail(f"REGION_BUSY {busy:#x} lost the time-critical region while its reads were live")
    await settle(env, held + [other])
    await region_busy_clears(env, held + [other])

    # At 2, two time-critical reads of the cluster run at once
    held = await held_reads(env, [shared_line(7)])
    second = agent.request(Req.READ_SHARED, shared_line(8))
    await second.answered.wait()
    still_held(env, held, second, "with TC_ENTRIES at 2, the second time-critical read")
    await settle(env, held + [second])

    # At 1, the second time-critical read waits for the first to retire
    await regs.write(TC_ENTRIES, TWO_FOR_EVERY_CLUSTER & ~0x3 | 0x1)
    held = await held_reads(env, [shared_line(9)])
    second = agent.request(Req.READ_SHARED, shared_line(10))
    await second.answered.wait()
    after_release(env, held, second, "with TC_ENTRIES at 1, the second time-critical read")
    await settle(env, held + [second])

    # A best-effort read is still admitted into the other reserved entry
    held = await held_reads(env, [shared_line(11)])
    other = agent.request(Req.READ_SHARED, best_effort_line(12))
    await other.answered.wait()
    still_held(env, held, other, "with TC_ENTRIES at 1, the best-effort read")
    await settle(env, held + [other])

    # Rewriting a region: REGION_BUSY stays set after the disable until the
    # live read under the old attributes retires
    held = await held_reads(env, [shared_line(13)])
    await regs.write(REGION + REGION_STRIDE * TC_REGION, 0)
    busy = await regs.read(REGION_BUSY)
    if held[0].compack_cycle is not None:
        env.fail("the held CompAck was sent before REGION_BUSY was read")
    if not busy & (1 << TC_REGION):
        env.fail(f"REGION_BUSY {busy:#x} cleared while a read admitted under region {TC_REGION} was live")
    await settle(env, held)
    await region_busy_clears(env, held)
    await regs.program_region(standard_regions()[TC_REGION])
    await regs.write(TC_ENTRIES, TC_ENTRIES_RESET)
    await env.quiesce()

    # A request in no region hits none, so REGION_BUSY stays 0 while a
    # stream of them is admitted. Back-to-back reads would sample only every
    # other cycle, so the gap between reads varies to reach every cycle of a
    # slot.
    stray = [agent.request(Req.READ_SHARED, line_of(UNMAPPED_BASE) + index) for index in range(STRAY_REQUESTS)]
    reads = 0
    while not all(txn.answered.is_set() for txn in stray):
        busy = await regs.read(REGION_BUSY)
        reads += 1
        if reads % 3:
            await env.cycles(reads % 3)
        if busy:
            env.fail(f"REGION_BUSY read {busy:#x} while only requests outside every region were live")
    for txn in stray:
        expect_equal(env, f"error of the read of unmapped line {txn.line:#x}", txn.err, Err.DECODE)
    env.log.info(f"REGION_BUSY read 0 in all {reads} reads during {STRAY_REQUESTS} unmapped reads")
    await env.quiesce()
    env.finish()
