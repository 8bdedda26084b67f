"""Lines filled while an SLC walk runs, and clean to physical storage behind a queued write."""

import cocotb

from lib.maint import DONE, MAINT_LINES, Maintenance, by_address, region_walk
from lib.registers import ALL_REQUESTERS, RegionSetting
from lib.steps import best_effort_line, cluster_step, expect_equal, final_image, io_write_step, \
    standard_regions, start
from model.encodings import Req, address_of, line_of, tagged_line
from model.maint_model import MaintOp

ONE_WAY_BASE = 0x0070_0000
ONE_WAY_LIMIT = 0x007F_FFFF
SLC_SETS = 256
EARLY_SET = 2
LATE_SET = 250
TRIALS = 8


def regions():
    return standard_regions() + [
        RegionSetting(5, ONE_WAY_BASE, ONE_WAY_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                      way_mask=0x01)
    ]


@cocotb.test()
async def test_maint_walk_fills(dut):
    """An SLC clean and invalidate of region 1 is running and has finished a
    line in set 100. A line then written into set 2, which the walk has
    read, stays dirty in the SLC. A line written into set 250, which the
    walk has not read yet, is cleaned and dropped with the others."""
    env = await start(dut, regions=regions(), seed=76, watchdog=60_000)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    before = [best_effort_line(100 + SLC_SETS * index) for index in range(2)] + [best_effort_line(180)]
    for index, line in enumerate(before):
        await io_write_step(env, index, address_of(line), tagged_line(0x91, index, line), snoop=False)
    early, late = best_effort_line(EARLY_SET), best_effort_line(LATE_SET)

    command = region_walk(MaintOp.SLC_CLEAN_INVALID_REGION, 1)
    walk = maint.model.lines_of(command)
    expect_equal(env, "lines the walk can find at its start", sorted(walk), sorted(before))
    await maint.start(command)
    while await env.regs.read(MAINT_LINES) == 0:
        if maint.watch.cycle is not None or env.cycle - maint.start_cycle > 3 * SLC_SETS:
            env.fail("no line of set 100 was done in time for the fills")
    await io_write_step(env, 2, address_of(early), tagged_line(0x92, 0, early), snoop=False)
    await io_write_step(env, 3, address_of(late), tagged_line(0x92, 1, late), snoop=False)
    writes = len(env.dram.write_log)
    await maint.wait_done()

    for line in sorted(walk + [late]):
        maint.model.line_operation(command.op, line)
    expect_equal(env, "status", await maint.status(), DONE)
    expect_equal(env, "lines of the walk", (await maint.counters())[:2], (len(walk) + 1, 0))
    written = [item[1] for item in env.dram.write_log[writes:]]
    if early in written:
        env.fail(f"the walk wrote {early:#x}, filled into a set it had already read")
    if late not in written:
        env.fail(f"the walk did not write {late:#x}, filled into a set it had not read yet")
    await env.cycles(100)
    await maint.probe(0, [early, late] + before)
    await final_image(env)


@cocotb.test()
async def test_maint_persist_queued(dut):
    """A line dirty in the SLC only is evicted by a read of another line of
    its one-way set, so its data waits in the memory write queue. A clean to
    physical storage of the line started right behind that read finds no
    dirty copy, yet must not report done before the queued write has its
    response."""
    env = await start(dut, regions=regions(), seed=77, watchdog=60_000)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    raced = 0
    for trial in range(TRIALS):
        line = line_of(ONE_WAY_BASE) + trial
        other = line + SLC_SETS * (1 + trial % 3)
        env.watch_lines([line, other])
        value = tagged_line(0x93, trial, line)
        await cluster_step(env, 0, Req.READ_UNIQUE, line, store=value)
        await cluster_step(env, 0, Req.WRITE_BACK_FULL, line)

        answers = len(env.dram.response_log)
        reader = env.clusters[2].request(Req.READ_SHARED, other)
        await env.cycles(trial % 4)
        await maint.start(by_address(MaintOp.CLEAN_PHYSICAL, line, line))
        started = maint.start_cycle
        await maint.wait_done()
        await reader.finished.wait()
        env.model.cluster_request(2, Req.READ_SHARED, other)
        maint.model.run(by_address(MaintOp.CLEAN_PHYSICAL, line, line))

        responses = [cycle for cycle, written in env.dram.response_log[answers:] if written == line]
        if not responses:
            env.fail(f"trial {trial}: no write response for {line:#x}")
        if maint.watch.cycle <= responses[0]:
            env.fail(f"trial {trial}: clean to physical storage of {line:#x} done in cycle {maint.watch.cycle}, "
                     f"before the write response of its queued data in cycle {responses[0]}")
        expect_equal(env, f"trial {trial}: DRAM of {line:#x} at done", maint.watch.memory.get(line), value)
        if started < responses[0]:
            raced += 1
    env.log.info(f"{raced} of {TRIALS} cleans started before the queued write had its response")
    if raced == 0:
        env.fail("no clean started while the evicted line was still waiting for its response")
    await final_image(env)
