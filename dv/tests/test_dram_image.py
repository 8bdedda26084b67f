"""DRAM image after random traffic at the layout size."""

import cocotb

from lib.registers import BUILD
from lib.steps import NONSHARED_BASE, best_effort_line, expect_equal, shared_line, start
from lib.traffic import ClusterTraffic, IoTraffic
from model.encodings import LINE_BYTES, address_of, line_of

SLC_KIB = 32
FILTER_ENTRIES = 1024
SLC_LINES = SLC_KIB * 1024 // LINE_BYTES
CYCLES = 8000


@cocotb.test()
async def test_dram_image(dut):
    """Random traffic at the layout size (32 KiB SLC, 1,024-entry filter), then
    every dirty line written back, the SLC swept by reads of other lines,
    and the DRAM image compared with the newest write of every line."""
    env = await start(dut, seed=97, watchdog=CYCLES + 60_000, filter_entries=FILTER_ENTRIES, slc_kib=SLC_KIB)
    env.track_model = False
    build = await env.regs.read(BUILD)
    expect_equal(env, "BUILD", build, ((FILTER_ENTRIES // 64) << 16) | ((SLC_KIB // 4) << 8))

    # Enough shared lines to overflow filter sets and the SLC
    lines = [shared_line(index * 3) for index in range(1400)]
    end = env.cycle + CYCLES
    agents = [ClusterTraffic(env, cluster, lines, 970 + cluster, workers=4, gap=(0, 2)) for cluster in range(4)]
    agents += [IoTraffic(env, port, [best_effort_line(64 * port + index) for index in range(48)], 980 + port,
                         workers=4, write_share=0.7, partial=True) for port in range(4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in agents]
    for task in tasks:
        await task
    await env.quiesce()
    await env.flush_clusters()

    # Two passes of fresh lines through every SLC set push out every old line
    sweep = [line_of(NONSHARED_BASE) + index for index in range(2 * SLC_LINES)]
    tasks = [cocotb.start_soon(read_lines(env, port, sweep[port::4])) for port in range(4)]
    for task in tasks:
        await task
    await env.quiesce()

    written = [line for line in env.scoreboard.lines() if len(env.scoreboard.versions(line)) > 1]
    for line in written:
        env.scoreboard.check_final(line, env.dram.line(line), where="DRAM")
    env.log.info(f"DRAM image: {len(written)} written lines hold their newest value, "
                 f"{env.dram.writes_done} DRAM writes, {env.dram.reads_done} DRAM reads")
    if len(written) < 100:
        env.fail(f"only {len(written)} lines written")
    env.finish()


async def read_lines(env, port, lines):
    for line in lines:
        result = await env.ports[port].master.read(address_of(line), LINE_BYTES, cache=0b0011, user=0)
        if result.resp != 0:
            env.fail(f"sweep read of {line:#x} answered {int(result.resp)}")
