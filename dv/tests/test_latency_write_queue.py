"""Reads that wait behind a write-back while best-effort writes keep the memory write queue full."""

import random

import cocotb

from lib.bounds import term_figures
from lib.latency import LatencyChecker
from lib.registers import CLUSTERS, IO_PORTS, MAX_LATENCY, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    final_image, shared_line, start
from lib.traffic import IoTraffic
from model.encodings import MAINT_REQUESTER, Req

TRIALS = 12
WARMUP = 600
IO_LINES = 64
WRITER = 1
READER = 0


def regions():
    """Neither region fills the SLC, so the write-back and every AXI write
    go to the memory write queue."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | 1 << MAINT_REQUESTER, shareable=True,
                      time_critical=True, way_mask=0),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=False, time_critical=False,
                      way_mask=0),
    ]


@cocotb.test()
async def test_latency_write_queue(dut):
    """The AXI ports keep 16 whole-line writes each in flight, and DRAM
    answers every write as late as it may, so the write queue stays full.
    Cluster 1 writes back a dirty line, and cluster 0 reads it right behind,
    so the read waits until the write-back has room in the queue. Both
    must stay within their bounds, at the pins and in MAX_LATENCY."""
    env = await start(dut, regions=regions(), seed=171, watchdog=60_000)
    env.track_model = False
    checker = LatencyChecker(env)
    await checker.program_bounds(env.model.regions)
    env.dram.slowest = True
    ports = [IoTraffic(env, port, [best_effort_line(256 * port + index) for index in range(IO_LINES)], 1710 + port,
                       workers=16, write_share=1.0) for port in range(4)]
    end = env.cycle + WARMUP + TRIALS * 300
    tasks = [cocotb.start_soon(traffic.run(end)) for traffic in ports]
    await env.cycles(WARMUP)
    await env.regs.write(MAX_LATENCY + 0x10 * READER, 0)
    checker.start()

    hold = term_figures(WRITER, regions()[0], env.model.regions).hold
    gaps = []
    for trial in range(TRIALS):
        line = shared_line(2600 + trial)
        await env.clusters[WRITER].read_unique(line, store=bytes([trial]) * 64)
        write_back = env.clusters[WRITER].request(Req.WRITE_BACK_FULL, line)
        writer = checker.clusters[WRITER]
        await env.wait_until(lambda: write_back.issue_cycle is not None, 100, "write-back sent")
        index = writer.requests.index(write_back)
        await env.wait_until(lambda: writer.admitted(index) is not None, 300, "write-back admitted")
        read = env.clusters[READER].request(Req.READ_SHARED, line)
        await write_back.finished.wait()
        await read.finished.wait()
        if write_back.err or read.err:
            env.fail(f"trial {trial}: responses {write_back.err.name} and {read.err.name}")
        if read.end_cycle <= write_back.end_cycle:
            env.fail(f"trial {trial}: the read of {line:#x} ended before the write-back ahead of it")
        gaps.append(read.end_cycle - write_back.end_cycle)
        env.clusters[READER].silent_evict(line)
        await env.cycles(env.rng.randint(40, 120))
    for task in tasks:
        await task
    env.dram.slowest = False

    env.log.info(f"last response beat of the read after that of the write-back: {gaps} cycles, "
                 f"H = {hold}, largest DRAM write latency {env.dram.max_write_latency}, "
                 f"{env.dram.writes_done} DRAM writes")
    checker.check(minimum=TRIALS, requesters=(WRITER, READER))
    await checker.check_monitors()
    await final_image(env, sample=64, rng=random.Random(env.seed))
