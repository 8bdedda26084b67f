"""Locked SLC ways against best-effort fills, at the layout size."""

import cocotb

from lib.registers import ALL_REQUESTERS, LOCKED_WAYS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, NONSHARED_BASE, NONSHARED_LIMIT, SHARED_BASE, \
    SHARED_LIMIT, start
from model.encodings import LINE_BYTES, Req, address_of, line_of

SLC_KIB = 32
SLC_SETS = SLC_KIB * 1024 // (LINE_BYTES * 8)
LOCKED = 0x0F


@cocotb.test()
async def test_locked_ways(dut):
    """Time-critical lines filled into the locked ways stay in the SLC while
    best-effort reads sweep every set twice, so reading them again goes to
    no DRAM."""
    regions = [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                      way_mask=LOCKED),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=False),
        RegionSetting(4, NONSHARED_BASE, NONSHARED_LIMIT, ALL_REQUESTERS, shareable=False, time_critical=False),
    ]
    env = await start(dut, regions=regions, seed=98, watchdog=80_000, slc_kib=SLC_KIB, filter_entries=1024)
    env.track_model = False
    await env.regs.write(LOCKED_WAYS, LOCKED)
    env.model.locked_ways = LOCKED

    # Four time-critical lines in every set, one per locked way
    critical = [line_of(SHARED_BASE) + index for index in range(4 * SLC_SETS)]
    await read_by_clusters(env, critical, 0)

    # Best-effort fills of eight times the SLC's set count
    sweep = [line_of(NONSHARED_BASE) + index for index in range(8 * SLC_SETS * 2)]
    tasks = [cocotb.start_soon(read_lines(env, port, sweep[port::4])) for port in range(4)]
    for task in tasks:
        await task

    before = {line: env.dram.reads_by_line.get(line, 0) for line in critical}
    await read_by_clusters(env, critical, 1)
    missed = [line for line in critical if env.dram.reads_by_line.get(line, 0) != before[line]]
    if missed:
        env.fail(f"{len(missed)} of {len(critical)} lines in locked ways were evicted by best-effort fills, "
                 f"first {missed[0]:#x}")
    env.log.info(f"{len(critical)} lines in locked ways survived {len(sweep)} best-effort fills")
    env.finish()


async def read_by_clusters(env, lines, shift):
    async def reader(cluster):
        agent = env.clusters[cluster]
        for line in lines[(cluster + shift) % 4::4]:
            txn = await agent.run_request(Req.READ_SHARED, line)
            if not txn.with_data:
                env.fail(f"read of {line:#x} answered {txn.err.name}")
            agent.silent_evict(line)

    tasks = [cocotb.start_soon(reader(cluster)) for cluster in range(4)]
    for task in tasks:
        await task


async def read_lines(env, port, lines):
    for line in lines:
        result = await env.ports[port].master.read(address_of(line), LINE_BYTES, cache=0b0011, user=0)
        if result.resp != 0:
            env.fail(f"sweep read of {line:#x} answered {int(result.resp)}")
