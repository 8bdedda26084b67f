"""Random traffic with partial AXI writes and clean to physical storage on shared lines."""

import cocotb

from lib.latency import LatencyChecker
from lib.mem_queue import SLC_SETS, check_bounds, flood_line, no_fill_line, one_way_line, queue_regions
from lib.steps import final_image, shared_line, start
from lib.traffic import CHOICES, ClusterTraffic, IoTraffic
from model.encodings import Req, State

CYCLES = 8000
CHOICES_WITH_PERSIST = dict(CHOICES)
CHOICES_WITH_PERSIST[State.I] = CHOICES[State.I] + [(Req.CLEAN_PHYSICAL, 30)]
CHOICES_WITH_PERSIST[State.SC] = CHOICES[State.SC] + [(Req.CLEAN_PHYSICAL, 30)]


def lines():
    """Eight lines of a normal region, eight of the one-way region in four
    SLC sets, so that fills evict dirty lines, and eight that fill no way."""
    return ([shared_line(4000 + index) for index in range(8)] +
            [one_way_line(600 + index % 4 + SLC_SETS * (index // 4)) for index in range(8)] +
            [no_fill_line(4000 + index) for index in range(8)])


@cocotb.test()
async def test_mem_random(dut):
    """Every cluster and AXI port works on the same 24 lines, and each AXI
    port keeps the rest of its 16 bursts busy on lines of its own. The DRAM
    holds its readies low now and then as its acceptance rule allows, and
    for the second half answers every read at its 40-cycle limit. The final
    image is checked, every requester stays within its bound, which for a
    clean to physical storage includes Wp, and each MAX_LATENCY agrees with
    the pins."""
    env = await start(dut, regions=queue_regions(), seed=341, watchdog=CYCLES + 60_000, dram_stalls=True)
    env.track_model = False
    checker = LatencyChecker(env)
    # Every cluster cleans to physical storage, so software gives every
    # BOUND the Wp of the regions it reaches. The pins hold each other
    # transaction to its bound without Wp.
    monitors = LatencyChecker(env, write_queue_regions=(0, 5, 6))
    await monitors.program_bounds(env.model.regions)
    shared = lines()
    env.watch_lines(shared)
    end = env.cycle + CYCLES
    clusters = [ClusterTraffic(env, cluster, shared, 3410 + cluster, workers=2, gap=(0, 12),
                               choices=CHOICES_WITH_PERSIST) for cluster in range(4)]
    ports = [IoTraffic(env, port, shared, 3420 + port, workers=4, partial=True, shared=True, snoop=True)
             for port in range(4)]
    # The rest of each port's 16 bursts keep it saturated on lines of its own
    background = [IoTraffic(env, port, [flood_line(64 * port + index) for index in range(32)], 3430 + port,
                            workers=12, partial=True) for port in range(4)]
    tasks = [cocotb.start_soon(item.run(end)) for item in clusters + ports + background]
    await env.cycles(CYCLES // 2)
    env.dram.at_limit = True
    for task in tasks:
        await task
    env.dram.at_limit = False

    cleans = check_bounds(env, checker, range(8))
    env.log.info(f"{sum(item.requests for item in clusters)} cluster requests ({cleans} cleans to physical "
                 f"storage), {sum(item.done for item in ports)} AXI accesses, {env.dram.reads_done} DRAM reads, "
                 f"{env.dram.writes_done} DRAM writes")
    if cleans < 10:
        env.fail(f"only {cleans} cleans to physical storage were measured")
    await monitors.check_monitors()
    await final_image(env)
