"""TC_ENTRIES and the schedule table, seen through admission at the cluster pins."""

import cocotb

from lib.admission import TC_ENTRIES
from lib.apb_access import ApbPins
from lib.env import Env
from lib.registers import ACTIVE_SLOT, RECLAIMED_SLOTS, RegionSetting, SHADOW_SLOT, SWAP
from lib.steps import cluster_step
from model.encodings import NUM_SLOTS, Err, Req, line_of

TC_BASE = 0x0010_0000
TC_LIMIT = 0x0010_FFFF
BE_BASE = 0x0020_0000
BE_LIMIT = 0x0020_FFFF
TRANSACTIONS = 3


def tc_line(index):
    return line_of(TC_BASE) + index


def be_line(index):
    return line_of(BE_BASE) + index


async def slc_resident(env, line):
    """Bring a line into the SLC and drop every cluster copy, so that a
    later read of it is short."""
    await cluster_step(env, 3, Req.READ_SHARED, line)
    await cluster_step(env, 3, Req.EVICT, line)


async def long_and_short(env, long_line, short_line):
    """Cluster 0 sends a read whose DRAM read takes the whole limit, then a
    read that hits the SLC. Returns both finished transactions."""
    env.dram.exact_lines.add(long_line)
    agent = env.clusters[0]
    first = agent.request(Req.READ_SHARED, long_line)
    await env.cycles(1)
    second = agent.request(Req.READ_SHARED, short_line)
    await first.wait()
    await second.wait()
    env.dram.exact_lines.discard(long_line)
    for txn in (first, second):
        if txn.err != Err.OKAY:
            env.fail(f"{txn.opcode.name} of {txn.line:#x} answered {txn.err.name}")
        env.model.cluster_request(0, txn.opcode, txn.line)
    return first, second


async def swap_to(env, apb, owners):
    for slot, owner in enumerate(owners):
        await apb.write(SHADOW_SLOT + 4 * slot, owner)
    await apb.write(SWAP, 1)
    for _ in range(200):
        if not (await apb.read(SWAP)).data & 1:
            break
    else:
        env.fail("table swap still pending after a frame")
    active = [(await apb.read(ACTIVE_SLOT + 4 * slot)).data for slot in range(NUM_SLOTS)]
    if active != owners:
        env.fail(f"active table after the swap: {active}")


async def reclaimed_for(env, apb, first_index):
    """RECLAIMED_SLOTS after TRANSACTIONS reads of cluster 0, one at a time,
    on a home with no other traffic."""
    await apb.write(RECLAIMED_SLOTS, 0)
    for index in range(TRANSACTIONS):
        await cluster_step(env, 0, Req.READ_SHARED, tc_line(first_index + index))
    await env.cycles(4)
    return (await apb.read(RECLAIMED_SLOTS)).data


@cocotb.test()
async def test_reg_admission(dut):
    env = Env(dut, seed=971, watchdog=60_000)
    await env.init([RegionSetting(0, TC_BASE, TC_LIMIT),
                    RegionSetting(1, BE_BASE, BE_LIMIT, time_critical=False)])
    apb = ApbPins(env, env.seed)
    for index in range(4):
        await slc_resident(env, tc_line(100 + index))
    await slc_resident(env, be_line(100))

    # Reset limit 1: the second time-critical read waits for the first to retire
    first, second = await long_and_short(env, tc_line(1), tc_line(100))
    env.log.info(f"limit 1: first ends {first.end_cycle}, CompAck {first.compack_cycle}, second ends "
                 f"{second.end_cycle}")
    if second.end_cycle <= first.compack_cycle:
        env.fail(f"with TC_ENTRIES 1 the second time-critical read ended in {second.end_cycle}, before the "
                 f"first one's CompAck in {first.compack_cycle}")

    # A best-effort read still gets the other reserved entry and overtakes
    first, second = await long_and_short(env, tc_line(2), be_line(100))
    if second.end_cycle >= first.end_cycle:
        env.fail(f"best-effort read behind a time-critical one at limit 1 ended in {second.end_cycle}, "
                 f"not before {first.end_cycle}")

    # Limit 2: both reserved entries take time-critical reads, so the short one overtakes
    await apb.write(TC_ENTRIES, 0x56)
    if (await apb.read(TC_ENTRIES)).data != 0x56:
        env.fail("TC_ENTRIES did not take 0x56")
    first, second = await long_and_short(env, tc_line(3), tc_line(101))
    if second.end_cycle >= first.end_cycle:
        env.fail(f"with TC_ENTRIES 2 the second time-critical read ended in {second.end_cycle}, not before "
                 f"{first.end_cycle}")

    # Writes of 0 and 3 leave cluster 0's field at 2, so it still overtakes
    await apb.write(TC_ENTRIES, 0xFC)
    if (await apb.read(TC_ENTRIES)).data != 0x56:
        env.fail("a TC_ENTRIES write of 0 and 3 changed the fields")
    first, second = await long_and_short(env, tc_line(4), tc_line(102))
    if second.end_cycle >= first.end_cycle:
        env.fail("cluster 0's limit fell back after a write of 0 to its field")

    # Back to 1, and the wait is back too
    await apb.write(TC_ENTRIES, 0x55)
    first, second = await long_and_short(env, tc_line(5), tc_line(103))
    if second.end_cycle <= first.compack_cycle:
        env.fail("after TC_ENTRIES went back to 1 the second read did not wait")

    # The schedule: with every slot idle, or naming no requester, each
    # admission is in a reclaimed slot. With cluster 0 owning every slot, none is.
    counts = {}
    for name, owners in (("idle", [15] * NUM_SLOTS), ("no requester", [9 + slot % 6 for slot in range(NUM_SLOTS)]),
                         ("cluster 0", [0] * NUM_SLOTS)):
        await swap_to(env, apb, owners)
        counts[name] = await reclaimed_for(env, apb, 20 + 10 * len(counts))
    env.log.info(f"RECLAIMED_SLOTS after {TRANSACTIONS} reads of cluster 0, by table: {counts}")
    if counts != {"idle": TRANSACTIONS, "no requester": TRANSACTIONS, "cluster 0": 0}:
        env.fail(f"RECLAIMED_SLOTS by table {counts}, expected {TRANSACTIONS}, {TRANSACTIONS} and 0")
    env.finish()
