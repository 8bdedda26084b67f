"""Reads close behind other transactions on lines whose SLC ways are pending, checked for coherence order."""

import cocotb

from lib.registers import ALL_REQUESTERS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, final_image, start
from lib.value_order import EngineCommands, HomeValues, PendingWays, dram_latency
from model.encodings import line_of
from model.maint_model import MaintOp

TRAFFIC_CYCLES = 40_000
LANES = 4
FIRST_SET = 40
# Lines per lane in each region, one SLC set apart
REGION_LINES = (3, 2)
ENGINE_WEIGHTS = {
    MaintOp.CLEAN_POC: 1, MaintOp.CLEAN_PHYSICAL: 1, MaintOp.CLEAN_INVALID: 1, MaintOp.INVALIDATE: 2,
    MaintOp.SLC_CLEAN_REGION: 1, MaintOp.SLC_CLEAN_INVALID_REGION: 3, MaintOp.SLC_CLEAN_WAYS: 1,
    MaintOp.SLC_CLEAN_INVALID_WAYS: 4,
}
WAY_MASKS = (0x01, 0x01, 0x02, 0x03, 0xFF)


def regions():
    """Region 0 fills SLC way 0 only and region 1 ways 0 and 1, so their
    lines in one set take each other's ways."""
    return [
        RegionSetting(0, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=False,
                      way_mask=0x01),
        RegionSetting(1, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                      way_mask=0x03),
    ]


def lanes_and_rows(sets):
    """Each lane holds lines of one SLC set in both regions. The lanes take
    consecutive sets, so the lines of one row are consecutive for the
    engine's ranges."""
    bases = (line_of(BEST_EFFORT_BASE), line_of(SHARED_BASE))
    rows = [[base + FIRST_SET + lane + index * sets for lane in range(LANES)]
            for base, count in zip(bases, REGION_LINES) for index in range(count)]
    lanes = [[row[lane] for row in rows] for lane in range(LANES)]
    return lanes, rows


@cocotb.test()
async def test_value_order_ways(dut):
    """Four lanes of five lines, each lane in one SLC set that region 0 may
    fill in one way and region 1 in two. Episodes in every lane take a line
    dirty in a cluster, keep the allowed ways pending with reads of the
    other lines while DRAM answers after 4 to 40 cycles, and send a
    transaction on the line with reads of every kind a few cycles behind
    it. MakeInvalid and CleanInvalid, reads, fills that evict the way and
    more reads follow, beside engine cleans, invalidates and SLC walks.
    Every read goes through the scoreboard, a non-snoopable read that
    starts with no dirty cluster copy must show the newest value, and the
    test ends with the final image."""
    env = await start(dut, regions=regions(), seed=1501, watchdog=TRAFFIC_CYCLES + 120_000)
    env.track_model = False
    env.dram.read_latency = dram_latency(env.seed * 7 + 3)
    lanes, rows = lanes_and_rows(env.model.slc.sets)
    lines = [line for lane in lanes for line in lane]
    env.watch_lines(lines)

    values = HomeValues(env)
    engine = EngineCommands(env, values, rows, 0, env.seed + 5, gap=(0, 200), regions=(0, 1), way_masks=WAY_MASKS,
                            weights=ENGINE_WEIGHTS)
    episodes = PendingWays(env, values, lanes, env.seed * 3 + 1, engine=engine)
    end = env.cycle + TRAFFIC_CYCLES
    tasks = [cocotb.start_soon(episodes.run(end)),
             cocotb.start_soon(engine.run(end, invalidate=True, errors_allowed=False))]
    for task in tasks:
        await task
    await env.quiesce(limit=20_000)

    # Every line once more with nothing in flight
    for line in lines:
        await episodes.io_read(line, snoop=False, whole=True)

    env.log.info(f"leaders {dict(episodes.leaders)}")
    env.log.info(f"followers {dict(episodes.followers)}")
    env.log.info(f"AXI reads {dict(episodes.reads)}, engine commands {dict(engine.done)}")
    env.log.info(f"dirty copies dropped {dict(values.drops)}, {env.scoreboard.writes} writes, "
                 f"{env.scoreboard.reads} checked reads, DRAM reads up to {env.dram.max_read_latency} cycles")
    env.log.info(f"cases at the pins {dict(episodes.cases)}")
    missing = [kind for kind in ("ReadShared", "ReadUnique", "CleanUnique", "snoopable read", "non-snoopable read")
               if not episodes.followers[kind]]
    if missing or not values.drops["MakeInvalid"] or not episodes.reads["non-snoopable read at rest"]:
        env.fail(f"too little traffic: followers {dict(episodes.followers)}, drops {dict(values.drops)}, "
                 f"AXI reads {dict(episodes.reads)}")
    if not episodes.cases["read after the way could go"]:
        env.fail(f"the case was not reached: {dict(episodes.cases)}")
    await final_image(env)
