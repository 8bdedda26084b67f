"""Pool build: sixteen long AXI bursts outstanding on every port, with backpressure on every channel."""

import cocotb

from lib.axi_bursts import attach, burst_image, no_backpressure, sixteen_long_bursts
from lib.pool_env import SHARED_BASE, PoolEnv, line_at, pool_regions, private_line

SLC_KIB = 32
PAGE_LINES = 64


def shared_page(index):
    return line_at(SHARED_BASE, PAGE_LINES * index)


@cocotb.test()
async def test_axi_pool_sixteen_long_bursts(dut):
    """16 long bursts at once on each of the eight ports, reading each
    port's private region and writing the shared one, and the written lines
    read back with long bursts."""
    env = PoolEnv(dut, seed=282, watchdog=200_000, slc_kib=SLC_KIB)
    await env.init(pool_regions())
    drivers = attach(env)
    for port in env.ports:
        port.backpressure(seed=env.seed * 16 + port.index)
    await sixteen_long_bursts(env, drivers, lambda port: [shared_page(8 * port + index) for index in range(8)],
                              lambda port: [private_line(port, PAGE_LINES * index) for index in range(8)], seed=282)
    for port in env.ports:
        no_backpressure(port)
    await burst_image(env, drivers, env.scoreboard.lines())
