"""The SLC way of a filter victim line stays pinned until its back-invalidation ends."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.registers import ALL_REQUESTERS, RegionSetting
from lib.steps import SHARED_BASE, SHARED_LIMIT, cluster_step, expect_equal, final_image, io_read_step, \
    shared_line, standard_regions, start
from model.encodings import Req, Snp, State, address_of, initial_line, line_of, tagged_line

FILTER_SETS = 512
SLC_SETS = 256
FILTER_WAYS = 8
NARROW_BASE = 0x0060_0000
NARROW_LIMIT = 0x0060_FFFF
NARROW_WAYS = 0x03
OWNER, FILLER, ALLOCATOR, READER = 0, 2, 1, 3
IO_PORT = 0
ANSWER_DELAY = 21


def regions():
    """Lines of the narrow region fill SLC ways 0 and 1 only, and the shared
    region's lines the other six."""
    settings = [setting for setting in standard_regions() if setting.index != 0]
    settings.append(RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                                  way_mask=0xFF & ~NARROW_WAYS))
    settings.append(RegionSetting(5, NARROW_BASE, NARROW_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                                  way_mask=NARROW_WAYS))
    return settings


def back_invalidation_of(env, line, since):
    return [snoop for cluster, snoop in env.snoops
            if cluster == OWNER and snoop.line == line and snoop.snoop_id & 1 and snoop.cycle >= since
            and snoop.opcode == Snp.CLEAN_INVALID]


async def run_round(env, number, dirty):
    base = 1 + 2 * number
    victim = line_of(NARROW_BASE) + base
    newcomer = victim + FILTER_SETS
    other = victim + SLC_SETS
    fillers = [shared_line(base + FILTER_SETS * index) for index in range(1, FILTER_WAYS)]
    env.watch_lines([victim, newcomer, other])
    value = tagged_line(0xB0, number, victim)

    # The victim line is clean in SLC way 0, as a second read without a DRAM
    # read shows, and held by the owner, dirty or clean
    await cluster_step(env, OWNER, Req.READ_SHARED, victim)
    env.clusters[OWNER].silent_evict(victim)
    await cluster_step(env, OWNER, Req.READ_SHARED, victim)
    expect_equal(env, f"round {number} victim line read from the SLC", env.dram.reads_by_line.get(victim, 0), 1)
    if dirty:
        env.clusters[OWNER].store(victim, value)
    for line in fillers:
        await cluster_step(env, FILLER, Req.READ_SHARED, line)
        env.clusters[FILLER].silent_evict(line)

    # The owner answers the back-invalidation late, and a non-snoopable AXI
    # read of another line of the same SLC set is issued as the snoop arrives
    def slow_answer(agent, snoop):
        if snoop.line == victim and snoop.snoop_id & 1:
            return SnoopPlan(delay=ANSWER_DELAY, exact=True)
        return None

    env.clusters[OWNER].snoop_hooks.insert(0, slow_answer)
    since = env.cycle

    async def read_other():
        await env.wait_until(lambda: back_invalidation_of(env, victim, since), 2000,
                             f"back-invalidation of {victim:#x}")
        await io_read_step(env, IO_PORT, address_of(other), 64, snoop=False)

    reader = cocotb.start_soon(read_other())
    txn, outcome = await cluster_step(env, ALLOCATOR, Req.READ_SHARED, newcomer)
    expect_equal(env, f"round {number} filter victim", outcome.back_invalidation, (victim, {OWNER}))
    expect_equal(env, f"round {number} newcomer data", txn.data == initial_line(newcomer), True)
    await reader
    snoop = back_invalidation_of(env, victim, since)[0]
    await env.wait_until(lambda: snoop.response_cycle is not None, 600, f"answer to the snoop of {victim:#x}")
    env.clusters[OWNER].snoop_hooks.remove(slow_answer)
    expect_equal(env, f"round {number} owner after the back-invalidation", env.clusters[OWNER].state(victim),
                 State.I)
    await env.quiesce()

    # The victim line is still in its way, so the next read of it is an SLC hit
    reads = env.dram.reads_by_line.get(victim, 0)
    txn, _ = await cluster_step(env, READER, Req.READ_SHARED, victim)
    expected = value if dirty else initial_line(victim)
    expect_equal(env, f"round {number} victim line keeps its value", txn.data == expected, True)
    if env.dram.reads_by_line.get(victim, 0) != reads:
        env.deviation(f"round {number}: the victim line {victim:#x} was read from DRAM again, so a fill took its "
                      f"SLC way during the back-invalidation ({env.dram.writes_by_line.get(victim, 0)} DRAM "
                      f"writes of it)")


@cocotb.test()
async def test_back_invalidation_pin(dut):
    """A cluster read evicts a filter line held in SLC way 0 and fills way 1.
    While the owner takes 21 cycles to answer the back-invalidation, an AXI
    read of another line of that SLC set may fill ways 0 and 1 only. Way 0
    is pinned for the back-invalidation, so the victim line must still be an
    SLC hit afterwards, whether the owner held it dirty or clean."""
    env = await start(dut, regions=regions(), seed=112, watchdog=40_000)
    for number, dirty in enumerate((True, False, True, False)):
        await run_round(env, number, dirty)
    await final_image(env)
