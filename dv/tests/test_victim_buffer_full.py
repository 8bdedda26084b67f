"""Dirty SLC victims while best-effort writes keep the memory write queue full."""

import cocotb

from lib.registers import CLUSTERS, IO_PORTS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    final_image, shared_line, start
from lib.traffic import IoTraffic
from model.encodings import MAINT_REQUESTER

SLC_SETS = 256
SETS_PER_CLUSTER = 2
LINES_PER_SET = 14
IO_LINES = 64
WARMUP = 2400
# Write responses this late break the DRAM contract, which is what fills the
# write queue at the admission rate. Latency bounds do not hold then, so the
# test checks data and progress only.
WRITE_LIMIT = 240


def regions():
    """The clusters' region fills the SLC, the AXI ports' region does not, so
    every AXI write goes to the memory write queue."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | 1 << MAINT_REQUESTER, shareable=True,
                      time_critical=True),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=False, time_critical=False,
                      way_mask=0),
    ]


async def dirty_sets(env, cluster, sets):
    """Read each line unique, store into it and write it back, so every way
    of the sets turns dirty and each later fill evicts a dirty line."""
    for index in range(LINES_PER_SET):
        for slc_set in sets:
            line = shared_line(slc_set + SLC_SETS * index)
            value = (cluster * 59 + index * 7 + slc_set) & 0xFF
            await env.clusters[cluster].read_unique(line, store=bytes([value]) * 64)
            await env.clusters[cluster].write_back(line)


@cocotb.test()
async def test_victim_buffer_full(dut):
    """The AXI ports keep 16 whole-line writes each in flight and DRAM answers
    every write late, while the four clusters evict dirty lines from the SLC.
    Victim reads then find the victim buffer full, and the tracker takes turns
    with the victim buffer for room in the write queue. Every transaction
    completes without error and memory ends up with the newest data."""
    env = await start(dut, regions=regions(), seed=181, watchdog=200_000)
    env.track_model = False
    env.dram.write_limit = WRITE_LIMIT
    env.dram.slowest = True
    done = []
    ports = [IoTraffic(env, port, [best_effort_line(256 * port + index) for index in range(IO_LINES)], 1810 + port,
                       workers=16, write_share=1.0) for port in range(4)]
    end = env.cycle + 60_000
    tasks = [cocotb.start_soon(traffic.run(end)) for traffic in ports]
    await env.cycles(WARMUP)

    clusters = [cocotb.start_soon(dirty_sets(env, cluster, [cluster * SETS_PER_CLUSTER + k
                                                            for k in range(SETS_PER_CLUSTER)]))
                for cluster in range(4)]
    for task in clusters:
        await task
    done.append(env.cycle)
    for traffic in ports:
        traffic.stopped = True
    for task in tasks:
        await task
    env.dram.slowest = False

    env.log.info(f"clusters done at cycle {done[0]}, largest DRAM write latency {env.dram.max_write_latency}, "
                 f"{env.dram.writes_done} DRAM writes")
    if env.dram.max_write_latency < 2 * 40:
        env.fail(f"DRAM answered every write within {env.dram.max_write_latency} cycles, "
                 f"too early to fill the write queue")
    await final_image(env, lines=[shared_line(cluster * SETS_PER_CLUSTER + k + SLC_SETS * index)
                                  for cluster in range(4) for k in range(SETS_PER_CLUSTER)
                                  for index in range(LINES_PER_SET)])
