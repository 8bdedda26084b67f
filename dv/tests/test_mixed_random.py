"""Random cluster and IO-coherent traffic on the same lines."""

import random

import cocotb

from lib.axi_bursts import attach
from lib.latency import SATURATING_BURSTS, EngineLoad, LatencyChecker, saturate
from lib.steps import best_effort_line, final_image, shared_line, start
from lib.traffic import ClusterTraffic
from model.encodings import MAINT_REQUESTER

CYCLES = 12_000
SHARED_WORKERS = 6
# With these bursts on best-effort lines every AXI port keeps 16 outstanding
BACKGROUND_BURSTS = SATURATING_BURSTS - SHARED_WORKERS
MIN_COMMANDS = 10


@cocotb.test()
async def test_mixed_random(dut):
    """The four clusters and the four AXI ports work on one set of shared
    lines. AXI bursts there are snoopable, and many of their pieces are
    partial, so they snoop owners, invalidate copies and merge with dirty
    data while the clusters read, upgrade, store and write back. Bursts on
    best-effort lines fill every port up to 16 outstanding, and the engine
    cleans the shared lines one at a time."""
    env = await start(dut, seed=89, watchdog=CYCLES + 40_000)
    env.track_model = False
    checker = LatencyChecker(env, write_queue_regions=(0,))
    await checker.program_bounds(env.model.regions)
    lines = [shared_line(500 + index) for index in range(12)]
    env.watch_lines(lines)
    end = env.cycle + CYCLES
    clusters = [ClusterTraffic(env, cluster, lines, 890 + cluster, workers=2, gap=(0, 12)) for cluster in range(4)]
    drivers = attach(env)
    ports, port_tasks = saturate(env, drivers, [lines] * 4, 895, end, workers=SHARED_WORKERS, cluster_lines=lines)
    background_lines = [[best_effort_line(256 * port + index) for index in range(48)] for port in range(4)]
    background, background_tasks = saturate(env, drivers, background_lines, 885, end, workers=BACKGROUND_BURSTS)
    engine = EngineLoad(env, checker, lines, 881)
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + [engine]] + port_tasks + background_tasks
    for task in tasks:
        await task
    env.log.info(f"cluster requests {[traffic.requests for traffic in clusters]}, "
                 f"AXI bursts on shared lines {[traffic.done for traffic in ports]}, "
                 f"elsewhere {[traffic.done for traffic in background]}, engine commands {engine.done}, "
                 f"{env.scoreboard.writes} writes and {env.scoreboard.reads} checked reads")
    if min(traffic.requests for traffic in clusters) < 50 or min(traffic.done for traffic in ports + background) < 20:
        env.fail("too little traffic")
    if engine.done < MIN_COMMANDS:
        env.fail(f"only {engine.done} engine commands")
    checker.check(minimum=50)
    checker.check(minimum=MIN_COMMANDS, requesters=(MAINT_REQUESTER,))
    await checker.check_monitors()
    await final_image(env, rng=random.Random(env.seed))
