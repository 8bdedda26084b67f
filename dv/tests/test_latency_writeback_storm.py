"""Write-backs at the slot budget: a dirty SLC victim and a dirty back-invalidation with every cluster admission."""

import random

import cocotb

from lib.latency import LatencyChecker
from lib.registers import BACK_INVALS, CLUSTERS, IO_PORTS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    final_image, shared_line, start
from lib.traffic import CHOICES, ClusterTraffic, IoTraffic
from model.encodings import Req, State

CYCLES = 12_000
FILTER_SETS = 512
STORM_SETS = 2
LINES_PER_SET = 24
STORM_INDEX = 1200
IO_LINES = 64
SATURATING_WORKERS = 16
WRITE_LIMIT = 40

# A cluster reads only from I, and each fill takes the set's one SLC way.
# Half of the steps on a dirty line write it back into the SLC, where the
# next fill finds it as a dirty victim, and the other half keep the filter
# sets full of dirty owners.
STORM_CHOICES = {**CHOICES,
                 State.I: [(Req.READ_UNIQUE, 100)],
                 State.UC: [("store", 100)],
                 State.UD: [("store", 50), (Req.WRITE_BACK_FULL, 50)]}


def regions():
    """The clusters' region lets a fill use SLC way 0 only, so every fill
    and every write-back that allocates pushes out the line before it. The
    AXI ports write a best-effort region that fills no way, so every one of
    their lines goes to the write queue."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS, shareable=True, time_critical=True, way_mask=0x01),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=False, time_critical=False,
                      way_mask=0),
    ]


def storm_lines():
    """Lines of two filter sets. Each set's lines also share an SLC set and a
    cluster cache set, and the four clusters together can hold sixteen of
    them, more than the eight filter ways."""
    return [shared_line(STORM_INDEX + index + FILTER_SETS * way)
            for index in range(STORM_SETS) for way in range(LINES_PER_SET)]


@cocotb.test()
async def test_latency_writeback_storm(dut):
    """Every cluster keeps both reserved entries busy with ReadUnique and
    WriteBackFull on lines that overfill their filter and SLC sets, so most
    cluster admissions bring a dirty SLC victim and a dirty
    back-invalidation. The AXI ports keep 16 whole-line writes each in
    flight that find no SLC way, and DRAM answers every write at its limit.
    Every requester stays within its bound."""
    env = await start(dut, regions=regions(), seed=191, watchdog=CYCLES + 40_000)
    env.track_model = False
    checker = LatencyChecker(env)
    await checker.program_bounds(env.model.regions)
    env.dram.late_writes = True
    lines = storm_lines()
    env.watch_lines(lines)
    writes_before = len(env.dram.write_log)
    end = env.cycle + CYCLES
    clusters = [ClusterTraffic(env, cluster, lines, 1910 + cluster, workers=2, gap=(0, 2), choices=STORM_CHOICES)
                for cluster in range(4)]
    ports = [IoTraffic(env, port, [best_effort_line(256 * port + index) for index in range(IO_LINES)], 1914 + port,
                       workers=SATURATING_WORKERS, write_share=1.0) for port in range(4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + ports]
    for task in tasks:
        await task
    env.dram.late_writes = False

    # The storm must have happened
    storm = set(lines)
    written = [line for _, line, _ in env.dram.write_log[writes_before:]]
    cluster_writes = sum(1 for line in written if line in storm)
    io_writes = len(written) - cluster_writes
    back_invalidations = await env.regs.read(BACK_INVALS)
    requests = sum(traffic.requests for traffic in clusters)
    env.log.info(f"cluster requests {[traffic.requests for traffic in clusters]}, AXI writes "
                 f"{[traffic.done for traffic in ports]}, back-invalidations {back_invalidations}, DRAM writes of "
                 f"cluster lines {cluster_writes}, of AXI lines {io_writes}, largest DRAM write latency "
                 f"{env.dram.max_write_latency}")
    if any(traffic.requests < 100 for traffic in clusters) or any(traffic.done < 100 for traffic in ports):
        env.fail("too little traffic")
    if back_invalidations < requests // 4:
        env.fail(f"only {back_invalidations} back-invalidations for {requests} cluster requests")
    if cluster_writes < requests // 2:
        env.fail(f"only {cluster_writes} DRAM writes of cluster lines for {requests} cluster requests")
    if env.dram.max_write_latency < WRITE_LIMIT - 1:
        env.fail(f"DRAM write responses came after at most {env.dram.max_write_latency} cycles")

    checker.check(minimum=30)
    await checker.check_monitors()
    await final_image(env, sample=128, rng=random.Random(env.seed))
