"""Pool build: bursts of N pieces on one AXI port against the per-burst bound T(N), with the other ports on their lines."""

import random

import cocotb

from lib.axi_bursts import PortWatch, attach, burst_bounds, burst_image, check_burst_bounds, piece_bound, port_retire
from lib.burst_traffic import BurstTraffic
from lib.pool_env import NUM_PORTS, SHARED_BASE, PoolEnv, line_at, pool_regions
from model.axi_burst import INCR, Burst
from model.encodings import address_of
from test_axi_burst_bound import PLAN, SHORT_KINDS, run_burst

SLC_KIB = 32
PORT = 3
PAGE_LINES = 64
FIRST_PAGE = 20
PAGES = 8


def page_lines(page):
    return [line_at(SHARED_BASE, PAGE_LINES * (FIRST_PAGE + page) + index) for index in range(PAGE_LINES)]


@cocotb.test()
async def test_axi_pool_burst_bound(dut):
    """Measured bursts of 1 to 64 pieces on AXI port 3, each with up to three
    companion bursts of other IDs on the port, while the other seven ports
    run short bursts over the same pages. Port 3 takes R and B at once and
    sends W without a pause. Every burst of port 3 is checked against its
    bound at the pins, with Wp because the other ports write partially."""
    env = PoolEnv(dut, seed=291, watchdog=200_000, slc_kib=SLC_KIB, dram_stalls=True)
    await env.init(pool_regions())
    rng = random.Random(env.seed)
    lines = [line for page in range(PAGES) for line in page_lines(page)]
    drivers = attach(env)
    watch = PortWatch(env, PORT)
    for port in env.ports:
        if port.index != PORT:
            port.backpressure(seed=env.seed * 16 + port.index, busy=0.2)

    others = [BurstTraffic(env, drivers[port], [(lines[::3], 1)], 2910 + port, workers=2, kinds=SHORT_KINDS)
              for port in range(NUM_PORTS) if port != PORT]
    tasks = [cocotb.start_soon(agent.run(1 << 40)) for agent in others]
    own = BurstTraffic(env, drivers[PORT], [(lines, 1)], 2919, kinds=SHORT_KINDS)

    for pieces, companions, write in PLAN:
        page = rng.randrange(PAGES)
        first = rng.randrange(PAGE_LINES - pieces + 1)
        measured = Burst(address_of(page_lines(page)[first]), 4 * pieces, 4, INCR)
        jobs = [cocotb.start_soon(run_burst(env, own, measured, 1, write))]
        for index in range(companions):
            line = rng.choice(lines)
            room = PAGE_LINES - (line - page_lines(0)[0]) % PAGE_LINES
            companion = Burst(address_of(line), min(rng.choice((1, 4, 8, 16)), 4 * room), 4, INCR)
            jobs.append(cocotb.start_soon(run_burst(env, own, companion, 2 + index, rng.random() < 0.5)))
        for job in jobs:
            if not await job:
                env.fail(f"a burst of port {PORT} was cut")

    for agent in others:
        agent.stopped = True
    for task in tasks:
        await task
    rows = burst_bounds(watch, lambda line: piece_bound(env, PORT, line, partial_writes=True, pool=True),
                        port_retire(env, PORT, pool=True))
    for row in rows:
        if row.record.ident == 1:
            env.log.info(f"T({row.pieces}) with K = {row.others}: {row.latency} of {row.bound} cycles, "
                         f"{row.record}")
    if len([row for row in rows if row.record.ident == 1]) != len(PLAN):
        env.fail("not every measured burst was seen at the pins")
    check_burst_bounds(env, rows, f"io{PORT}")
    await burst_image(env, drivers, env.scoreboard.lines())
