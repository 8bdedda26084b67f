"""A read behind a clean to physical storage while the DRAM write queue is busy."""

import cocotb

from lib.bounds import term_figures
from lib.latency import LatencyChecker
from lib.mem_queue import check_bounds
from lib.registers import CLUSTERS, IO_PORTS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    expect_equal, final_image, shared_line, start
from lib.traffic import IoTraffic
from model.encodings import MAINT_REQUESTER, Err, Req

TRIALS = 8
WARMUP = 400
GAP = 2


def regions():
    """Neither region fills the SLC, so every AXI write goes to the DRAM
    write queue and every read of the clusters' lines misses."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | 1 << MAINT_REQUESTER, shareable=True,
                      time_critical=True, way_mask=0),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=False, time_critical=False,
                      way_mask=0),
    ]


@cocotb.test()
async def test_latency_clean_physical(dut):
    """The AXI ports keep the memory write queue busy with full-line writes
    whose responses come at the 40-cycle limit. Cluster 1 cleans a line
    that nothing holds dirty to physical storage, which queues a persist
    token, and cluster 2 reads the line once the clean has been admitted.
    The token writes nothing to DRAM and waits for no write of another
    line, and the read does not wait for the clean. Only the clean's own
    bound includes Wp."""
    env = await start(dut, regions=regions(), seed=55, watchdog=60_000)
    env.track_model = False
    checker = LatencyChecker(env)
    # Software programs each BOUND with Wp, since cluster 1 cleans to
    # physical storage in region 0. The pins hold every other transaction
    # to its bound without Wp.
    monitors = LatencyChecker(env, write_queue_regions=(0,))
    await monitors.program_bounds(env.model.regions)
    env.dram.slowest = True
    ports = [IoTraffic(env, port, [best_effort_line(64 * port + index) for index in range(32)], 550 + port,
                       workers=16, write_share=1.0) for port in range(4)]
    end = env.cycle + WARMUP + TRIALS * 400
    tasks = [cocotb.start_soon(traffic.run(end)) for traffic in ports]
    await env.cycles(WARMUP)

    waits = []
    ahead = []
    for trial in range(TRIALS):
        line = shared_line(2200 + trial)
        written = len(env.dram.write_log)
        responses = len(env.dram.response_log)
        clean = env.clusters[1].request(Req.CLEAN_PHYSICAL, line)
        cleaner = checker.clusters[1]
        await env.wait_until(lambda: clean.issue_cycle is not None, 100, "clean request sent")
        index = cleaner.requests.index(clean)
        await env.wait_until(lambda: cleaner.admitted(index) is not None, 300, "clean admitted")
        admitted = cleaner.admitted(index)
        await env.cycles(GAP)
        read = env.clusters[2].request(Req.READ_SHARED, line)
        await clean.finished.wait()
        await read.finished.wait()
        expect_equal(env, f"trial {trial}: responses", (clean.err, read.err), (Err.OKAY, Err.OKAY))
        if any(item[1] == line for item in env.dram.write_log[written:]):
            env.fail(f"trial {trial}: the clean of {line:#x}, with nothing dirty, wrote to DRAM")

        ahead.append(len([cycle for cycle, _ in env.dram.response_log[responses:]
                          if admitted <= cycle < clean.end_cycle]))
        waits.append(read.end_cycle - read.issue_cycle)
        env.clusters[2].silent_evict(line)
        await env.cycles(100)
    for task in tasks:
        await task
    env.dram.slowest = False

    service = term_figures(2, regions()[0], regions(), write_data=False).service
    env.log.info(f"reads behind a clean to physical storage took {waits} cycles from request to last beat, "
                 f"against S = {service} for the service alone, and {ahead} write responses of other lines came while "
                 "each clean waited")
    check_bounds(env, checker, (1, 2, 4, 5, 6, 7))
    await monitors.check_monitors()
    await final_image(env, sample=64, rng=env.rng)
