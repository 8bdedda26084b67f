"""Traffic that keeps one snoop filter set overfull."""

import cocotb

from .steps import shared_line
from .traffic import ClusterTraffic

FILTER_SETS = 512


def set_lines(count, base=0):
    """Lines that share one filter set, given the set is the low line bits."""
    return [shared_line(base + FILTER_SETS * index) for index in range(count)]


async def run_set_stress(env, seed, cycles, lines, workers=1, gap=(0, 16)):
    end = env.cycle + cycles
    traffic = [ClusterTraffic(env, cluster, lines, seed * 10 + cluster, workers=workers, gap=gap)
               for cluster in range(4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in traffic]
    for task in tasks:
        await task
    back = [(cluster, snoop) for cluster, snoop in env.snoops if snoop.snoop_id & 1]
    env.log.info(f"{sum(agent.requests for agent in traffic)} requests, "
                 f"{len(back)} back-invalidation snoops")
    return traffic, back


def back_invalidation_rounds(back, window=24):
    """Group back-invalidation snoops into rounds: one round snoops every
    present cluster with one identifier, within the snoop contract."""
    rounds = []
    open_rounds = {}
    for _, snoop in sorted(back, key=lambda item: item[1].cycle):
        key = (snoop.snoop_id, snoop.line)
        first = open_rounds.get(key)
        if first is None or snoop.cycle - first > window:
            open_rounds[key] = snoop.cycle
            rounds.append((snoop.line, snoop.cycle))
    return rounds
