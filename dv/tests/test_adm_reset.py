"""Reset in mid-traffic with time-critical entries and a region change live, and accesses right after it."""

import random

import cocotb

from lib.latency import reset_table
from lib.registers import REGION
from lib.steps import expect_equal, final_image, start
from model.encodings import NUM_CLUSTERS, Err
from test_adm_entries import (
    REGION_BUSY, TC_ENTRIES, TC_ENTRIES_RESET, Admission, Lines, admission_regions, cluster_reader,
    reserved_entries,
)

CLUSTER = 1


@cocotb.test()
async def test_adm_reset_mid_traffic(dut):
    seed = 421
    env = await start(dut, regions=admission_regions(), seed=seed, watchdog=40_000)
    env.dram.slowest = True
    rng = random.Random(env.seed)
    lines = Lines()
    adm = Admission(env)
    await adm.write_limits(0x55)
    until = env.cycle + 100_000
    tasks = [cocotb.start_soon(cluster_reader(adm, lines, cluster, random.Random(rng.random()), until))
             for cluster in range(NUM_CLUSTERS)]
    await env.cycles(rng.randint(600, 900))

    # Disable the time-critical region with its reads live, then reset
    adm.checking = False
    await env.regs.write(REGION, 0)
    env.model.regions[0].enable = False
    begin = env.cycle
    busy = await env.regs.read(REGION_BUSY)
    live = [txn for _, txn, tc in adm.records
            if tc and txn.line in adm.log.reads and adm.ar(txn)[0] < begin and txn.compack_cycle is None]
    if live and not busy & 1:
        env.fail(f"REGION_BUSY {busy:#x} with {len(live)} time-critical reads live")
    pending = sum(len(agent.outstanding) + len(agent.queue) for agent in env.clusters)
    env.log.info(f"reset with {len(live)} time-critical reads live and {pending} requests pending")
    if not live:
        env.fail("no time-critical read was live when the region was disabled")
    await env.cycles(rng.randint(0, 7))
    await env.reset(cycles=rng.randint(2, 6))
    released = env.reset_cycle

    # First cycle after reset: a register read and a request wait for the home
    adm = Admission(env)
    adm.limit_history = [(released, TC_ENTRIES_RESET)]
    first = adm.read(CLUSTER, lines.tc(), True)
    expect_equal(env, "TC_ENTRIES in the first cycle after reset", await env.regs.read(TC_ENTRIES),
                 TC_ENTRIES_RESET)
    expect_equal(env, "REGION_BUSY after reset", await env.regs.read(REGION_BUSY), 0)
    await adm.set_limit(CLUSTER, 1)
    expect_equal(env, "TC_ENTRIES written during the init walk", await env.regs.read(TC_ENTRIES), adm.limits)
    for task in tasks:
        await task

    # Regions are off after reset, so the first request fails
    await first.finished.wait()
    expect_equal(env, "request sent before the regions were programmed", first.err, Err.DECODE)
    adm.records.clear()
    for region in admission_regions():
        await env.regs.program_region(region)

    low, high = reserved_entries(CLUSTER)
    critical = adm.read(CLUSTER, lines.tc(), True)
    best_effort = adm.read(CLUSTER, lines.be(), False)
    second = adm.read(CLUSTER, lines.tc(), True)
    await adm.settle([critical, best_effort, second])
    expect_equal(env, "entries after reset at TC_ENTRIES 1",
                 [adm.ar(txn)[1] for txn in (critical, best_effort, second)], [low, high, low])
    if adm.ar(second)[0] <= critical.compack_cycle:
        env.fail("second time-critical read admitted beside the first at TC_ENTRIES 1 after reset")
    for cluster, txn, _ in adm.records:
        adm.check_data(cluster, txn)

    # Traffic after reset follows the rules again
    until = env.cycle + 4000
    tasks = [cocotb.start_soon(cluster_reader(adm, lines, cluster, random.Random(rng.random()), until))
             for cluster in range(NUM_CLUSTERS)]
    for task in tasks:
        await task
    await env.quiesce()
    counts = adm.check_rules()
    adm.check_latency(reset_table())
    env.log.info(f"admission checks after reset: {counts}")
    await final_image(env)
