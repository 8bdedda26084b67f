"""Review finding RV-4: clean to physical storage of a line whose only new copy is in the write queue."""

import cocotb

from lib.registers import ALL_REQUESTERS, RegionSetting
from lib.steps import cluster_step, expect_equal, final_image, standard_regions, start
from model.encodings import Req, line_of, tagged_line

ONE_WAY_BASE = 0x0070_0000
ONE_WAY_LIMIT = 0x007F_FFFF
SLC_SETS = 256
TRIALS = 8


def one_way_regions():
    return standard_regions() + [
        RegionSetting(5, ONE_WAY_BASE, ONE_WAY_LIMIT, ALL_REQUESTERS, shareable=True,
                      time_critical=True, way_mask=0x01)
    ]


@cocotb.test()
async def test_rv4_persist_queued_write(dut):
    """A line is dirty in the SLC only. A read of another line of its set
    evicts it (the region gives the set one way), so its data sits in the
    memory write queue until the write response. A clean to physical storage
    of the line sent right behind that read finds no dirty copy anywhere, yet
    must not answer before the queued write has its response."""
    env = await start(dut, regions=one_way_regions(), seed=86, watchdog=40_000)
    raced = 0
    for trial in range(TRIALS):
        line = line_of(ONE_WAY_BASE) + trial
        other = line + SLC_SETS * (1 + trial % 3)
        env.watch_lines([line, other])
        value = tagged_line(0x40, trial, line)
        await cluster_step(env, 0, Req.READ_UNIQUE, line, store=value)
        await cluster_step(env, 0, Req.WRITE_BACK_FULL, line)

        writes = len([item for item in env.dram.write_log if item[1] == line])
        answers = len([item for item in env.dram.response_log if item[1] == line])
        reader = env.clusters[2].request(Req.READ_SHARED, other)
        await env.cycles(1 + trial % 4)
        persist = env.clusters[1].request(Req.CLEAN_PHYSICAL, line)
        await reader.finished.wait()
        await persist.finished.wait()
        env.model.cluster_request(2, Req.READ_SHARED, other)
        env.model.cluster_request(1, Req.CLEAN_PHYSICAL, line)

        # The eviction wrote the line, and nothing older or newer reached DRAM
        logged = [item for item in env.dram.write_log if item[1] == line][writes:]
        if not logged:
            env.fail(f"trial {trial}: the eviction of {line:#x} wrote nothing to DRAM")
        expect_equal(env, f"trial {trial}: DRAM data of {line:#x}",
                     [item[2] == value for item in logged], [True] * len(logged))

        # The response waits for the write response of the evicted line
        responses = [cycle for cycle, written in env.dram.response_log if written == line]
        responses = responses[answers:]
        if not responses:
            env.fail(f"trial {trial}: no write response for {line:#x}")
        if persist.end_cycle <= responses[0]:
            env.fail(f"trial {trial}: clean to physical storage of {line:#x} answered in cycle "
                     f"{persist.end_cycle}, before the write response of its queued data in "
                     f"cycle {responses[0]}")
        if persist.issue_cycle < responses[0]:
            raced += 1

    env.log.info(f"{raced} of {TRIALS} cleans were sent before the queued write had its response")
    if raced == 0:
        env.fail("no clean was sent while the evicted line was still waiting for its response")
    await final_image(env)
