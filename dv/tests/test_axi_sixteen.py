"""Sixteen long AXI bursts outstanding on every port of the hn build, with backpressure on every channel."""

import cocotb

from lib.axi_bursts import attach, burst_image, no_backpressure, sixteen_long_bursts
from lib.steps import cluster_step, shared_line, start
from model.encodings import Req, tagged_line

PAGE_LINES = 64


def page(index):
    return shared_line(PAGE_LINES * index)


@cocotb.test()
async def test_axi_sixteen_long_bursts(dut):
    """Two rounds of 16 long snoopable bursts per port, IDs 0 to 15, with
    cluster copies on some of the lines. The second round reads what the
    first wrote, on another port."""
    env = await start(dut, seed=261, watchdog=120_000)
    drivers = attach(env)
    held = [page(100) + 1, page(140) + 2, page(141) + 1, page(101) + 2]
    env.watch_lines(held)
    await cluster_step(env, 0, Req.READ_UNIQUE, held[0], store=tagged_line(0, 1, held[0]))
    await cluster_step(env, 1, Req.READ_SHARED, held[1])
    await cluster_step(env, 2, Req.READ_UNIQUE, held[2], store=tagged_line(2, 1, held[2]))
    await cluster_step(env, 3, Req.READ_UNIQUE, held[3], store=tagged_line(3, 1, held[3]))
    for port in env.ports:
        port.backpressure(seed=env.seed * 16 + port.index)

    first = await sixteen_long_bursts(env, drivers, lambda port: [page(100 + 8 * port + index) for index in range(8)],
                                      lambda port: [page(140 + 8 * port + index) for index in range(8)],
                                      seed=261, snoop=True)
    await sixteen_long_bursts(env, drivers, lambda port: [page(180 + 8 * port + index) for index in range(8)],
                              lambda port: [page(100 + 8 * ((port + 1) % 4) + index) for index in range(8)],
                              seed=262, snoop=True)
    env.log.info(f"{len(first)} pages written in the first round")
    for port in env.ports:
        no_backpressure(port)
    await burst_image(env, drivers, env.scoreboard.lines())
