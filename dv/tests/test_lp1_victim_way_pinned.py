"""Pipeline model case LP-1: the SLC way of a filter victim is pinned for its back-invalidation."""

import cocotb

from lib.registers import ALL_REQUESTERS, RegionSetting
from lib.steps import SHARED_BASE, SHARED_LIMIT, cluster_step, expect_equal, final_image, shared_line, \
    standard_regions, start
from model.encodings import Req, Snp, State, initial_line, line_of, tagged_line

FILTER_SETS = 512
FILTER_WAYS = 8
NARROW_BASE = 0x0060_0000
NARROW_LIMIT = 0x0060_FFFF
NARROW_WAY = 0x01
OWNER, SHARER, FILLER, ALLOCATOR, READER = 0, 3, 2, 1, 3


def regions():
    """Lines of the narrow region may fill SLC way 0 only, and the shared
    region's lines every other way, so the victim line's way is the only
    way the newcomer's fill may take."""
    settings = [setting for setting in standard_regions() if setting.index != 0]
    settings.append(RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                                  way_mask=0xFF & ~NARROW_WAY))
    settings.append(RegionSetting(5, NARROW_BASE, NARROW_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                                  way_mask=NARROW_WAY))
    return settings


async def back_invalidation_done(env, line, since, clusters):
    def answered():
        return {cluster for cluster, snoop in env.snoops
                if snoop.line == line and snoop.snoop_id & 1 and snoop.cycle >= since
                and snoop.response_cycle is not None and snoop.opcode == Snp.CLEAN_INVALID}
    await env.wait_until(lambda: answered() == clusters, 600, f"back-invalidation of {line:#x}")


async def run_round(env, number, dirty_in_slc, shared, regain):
    base = 1 + number
    victim = line_of(NARROW_BASE) + base
    newcomer = victim + FILTER_SETS
    fillers = [shared_line(base + FILTER_SETS * index) for index in range(1, FILTER_WAYS)]
    env.watch_lines([victim, newcomer])
    v0, v1 = tagged_line(0xA0, number, victim), tagged_line(0xA1, number, victim)

    # The victim line sits in its SLC way, as a second read without a DRAM
    # read shows, and is then dirty in a cluster
    if dirty_in_slc:
        await cluster_step(env, OWNER, Req.READ_UNIQUE, victim, store=v0)
        await cluster_step(env, OWNER, Req.WRITE_BACK_FULL, victim)
    else:
        await cluster_step(env, OWNER, Req.READ_SHARED, victim)
        env.clusters[OWNER].silent_evict(victim)
    await cluster_step(env, OWNER, regain, victim)
    expect_equal(env, f"round {number} victim line read from the SLC", env.dram.reads_by_line.get(victim, 0), 1)
    env.clusters[OWNER].store(victim, v1)
    holders = {OWNER}
    if shared:
        await cluster_step(env, SHARER, Req.READ_SHARED, victim)
        holders.add(SHARER)
    for line in fillers:
        await cluster_step(env, FILLER, Req.READ_SHARED, line)
        env.clusters[FILLER].silent_evict(line)

    # The newcomer evicts the victim line, and its fill finds only that way
    since = env.cycle
    txn, outcome = await cluster_step(env, ALLOCATOR, Req.READ_SHARED, newcomer)
    expect_equal(env, f"round {number} filter victim", outcome.back_invalidation, (victim, holders))
    expect_equal(env, f"round {number} newcomer data", txn.data == initial_line(newcomer), True)
    await back_invalidation_done(env, victim, since, holders)
    expect_equal(env, f"round {number} holders after the back-invalidation",
                 [env.clusters[cluster].state(victim) for cluster in sorted(holders)], [State.I] * len(holders))

    # Both lines keep their own values. The victim line is read from its
    # SLC way, and the newcomer, which found no way to fill, from DRAM again.
    reads = env.dram.reads_by_line
    victim_reads, newcomer_reads = reads.get(victim, 0), reads.get(newcomer, 0)
    env.clusters[ALLOCATOR].silent_evict(newcomer)
    txn, _ = await cluster_step(env, READER, Req.READ_SHARED, victim)
    expect_equal(env, f"round {number} victim line keeps the back-invalidated data", txn.data == v1, True)
    if reads.get(victim, 0) != victim_reads:
        # coherent, so the other checks of the round still run
        env.deviation(f"round {number}: the victim line {victim:#x} was read from DRAM again, so it left its "
                      f"SLC way before its back-invalidation wrote it ({env.dram.writes_by_line.get(victim, 0)} "
                      f"DRAM writes of it)")
    txn, _ = await cluster_step(env, FILLER, Req.READ_SHARED, newcomer)
    expect_equal(env, f"round {number} newcomer keeps its value", txn.data == initial_line(newcomer), True)
    if reads.get(newcomer, 0) != newcomer_reads + 1:
        env.deviation(f"round {number}: the newcomer {newcomer:#x} was served from the SLC, so its first read "
                      f"filled the way pinned for the back-invalidation")


@cocotb.test()
async def test_lp1_victim_way_pinned(dut):
    """A read of a new line evicts a filter entry whose line is dirty in a
    cluster and also held in the SLC, in the one way the new line's region
    may fill. The back-invalidation must write the dirty line into its own
    way, and the new line must go without a fill, which the DRAM reads of
    both lines show. The way mask stands in for the SLC replacement order,
    which the pins do not show."""
    env = await start(dut, regions=regions(), seed=111, watchdog=40_000)
    rounds = ((False, False, Req.READ_SHARED), (True, False, Req.READ_SHARED), (False, True, Req.READ_SHARED),
              (True, False, Req.READ_UNIQUE), (True, True, Req.READ_UNIQUE))
    for number, round_setting in enumerate(rounds):
        await run_round(env, number, *round_setting)
    await final_image(env)
