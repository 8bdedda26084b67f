"""Bursts of N pieces on one hn AXI port against the per-burst bound T(N), with traffic on their lines."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from lib.axi_bursts import PortWatch, attach, burst_bounds, burst_image, check_burst_bounds, piece_bound, port_retire
from lib.burst_traffic import BurstTraffic
from lib.steps import shared_line, start
from lib.traffic import ClusterTraffic
from model.axi_burst import INCR, Burst
from model.encodings import FIRST_IO_REQUESTER, address_of

PORT = 1
PAGE_LINES = 64
FIRST_PAGE = 20
PAGES = 8
# (pieces of the measured burst, companions on other IDs, write)
PLAN = [(1, 0, False), (1, 3, True), (2, 1, False), (4, 0, True), (4, 2, False), (8, 3, True), (16, 1, False),
        (16, 0, True), (64, 0, False), (64, 2, True), (32, 3, False), (2, 3, True)]
SHORT_KINDS = [("incr", 60), ("narrow", 15), ("wrap", 15), ("fixed", 10)]


def page_lines(page):
    return [shared_line(PAGE_LINES * (FIRST_PAGE + page) + index) for index in range(PAGE_LINES)]


async def run_burst(env, traffic, burst, ident, write):
    """One burst through the scoreboard, a write once no other IO write holds
    its lines."""
    if write:
        while not traffic.may_write(burst.lines()):
            await ClockCycles(env.clock, 1)
        return await traffic.write(burst, 0b0011, 1, ident=ident)
    return await traffic.read(burst, 0b0011, 1, ident=ident)


@cocotb.test()
async def test_axi_burst_bound(dut):
    """Measured bursts of 1 to 64 pieces on AXI port 1, each with up to three
    companion bursts of other IDs on the port, while the four clusters work
    on every fourth line of the pages and AXI ports 0, 2 and 3 run short
    bursts over them. Port 1 takes R and B at once and sends W without a
    pause, as the bound assumes. Every burst of port 1 is checked against
    its bound at the pins."""
    env = await start(dut, seed=271, watchdog=200_000)
    env.track_model = False
    rng = random.Random(env.seed)
    lines = [line for page in range(PAGES) for line in page_lines(page)]
    cluster_lines = lines[:4 * PAGE_LINES:4]
    env.watch_lines(cluster_lines)
    drivers = attach(env)
    watch = PortWatch(env, PORT)
    for port in env.ports:
        if port.index != PORT:
            port.backpressure(seed=env.seed * 16 + port.index, busy=0.2)

    end = 1 << 40
    clusters = [ClusterTraffic(env, cluster, cluster_lines, 2710 + cluster, workers=2, gap=(0, 24))
                for cluster in range(4)]
    others = [BurstTraffic(env, drivers[port], [(lines[::3], 1)], 2714 + port, workers=3, kinds=SHORT_KINDS,
                           cluster_lines=cluster_lines) for port in range(4) if port != PORT]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + others]
    own = BurstTraffic(env, drivers[PORT], [(lines, 1)], 2719, kinds=SHORT_KINDS, cluster_lines=cluster_lines)

    for pieces, companions, write in PLAN:
        page = rng.randrange(PAGES)
        first = rng.randrange(PAGE_LINES - pieces + 1)
        measured = Burst(address_of(page_lines(page)[first]), 4 * pieces, 4, INCR)
        jobs = [cocotb.start_soon(run_burst(env, own, measured, 1, write))]
        for index in range(companions):
            line = rng.choice(lines)
            length = rng.choice((1, 4, 8, 16))
            room = PAGE_LINES - (line - shared_line(0)) % PAGE_LINES
            companion = Burst(address_of(line), min(length, 4 * room), 4, INCR)
            jobs.append(cocotb.start_soon(run_burst(env, own, companion, 2 + index, rng.random() < 0.5)))
        for job in jobs:
            if not await job:
                env.fail("a burst of port 1 was cut")

    for agent in clusters + others:
        agent.stopped = True
    for task in tasks:
        await task
    rows = burst_bounds(watch, lambda line: piece_bound(env, FIRST_IO_REQUESTER + PORT, line, partial_writes=True),
                        port_retire(env, FIRST_IO_REQUESTER + PORT))
    for row in rows:
        if row.record.ident == 1:
            env.log.info(f"T({row.pieces}) with K = {row.others}: {row.latency} of {row.bound} cycles, "
                         f"{row.record}")
    if len([row for row in rows if row.record.ident == 1]) != len(PLAN):
        env.fail("not every measured burst was seen at the pins")
    check_burst_bounds(env, rows, f"io{PORT}")
    await burst_image(env, drivers, env.scoreboard.lines())
