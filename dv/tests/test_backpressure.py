"""Random traffic under backpressure on every channel."""

import random

import cocotb

from lib.steps import best_effort_line, final_image, shared_line, start
from lib.traffic import ClusterTraffic, IoTraffic

CYCLES = 10_000


@cocotb.test()
async def test_backpressure(dut):
    """Random traffic with pauses on every AXI channel, a DRAM that stalls its
    ready signals, and clusters that return home credits slowly."""
    env = await start(dut, seed=91, watchdog=CYCLES + 40_000, slow_credits=True, dram_stalls=True)
    env.track_model = False
    for port in env.ports:
        port.backpressure(seed=91 + port.index)
    lines = [shared_line(300 + index) for index in range(20)]
    env.watch_lines(lines)
    end = env.cycle + CYCLES
    agents = [ClusterTraffic(env, cluster, lines, 910 + cluster, workers=3, gap=(0, 10)) for cluster in range(4)]
    agents += [IoTraffic(env, port, [best_effort_line(128 * port + index) for index in range(24)],
                         920 + port, workers=6, snoop=bool(port & 1), partial=True) for port in range(4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in agents]
    for task in tasks:
        await task
    env.log.info(f"requests {[agent.requests for agent in agents[:4]]}, "
                 f"bursts {[agent.done for agent in agents[4:]]}, DRAM maximum read "
                 f"{env.dram.max_read_latency} and write {env.dram.max_write_latency} cycles")
    if min(agent.requests for agent in agents[:4]) < 20 or min(agent.done for agent in agents[4:]) < 20:
        env.fail("too little traffic under backpressure")
    env.report_latency()
    await final_image(env, rng=random.Random(91))
