"""A maintenance line operation whose snoop misses the contract."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.maint import Maintenance, by_address
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Err, Req
from model.maint_model import MaintOp

LATE = 64


@cocotb.test()
async def test_maint_snoop_timeout(dut):
    """A clean and invalidate of three lines, where one sharer of the middle
    line answers its snoop late. That line operation fails with cause 2,
    the snoop timeout is raised, the late sharer stays in the filter, and
    the next line is still done. The late sharer does not hold the next
    line, because the engine's time-critical line operations all run in its
    one reserved entry, and a snoop of the late sharer from there would meet
    the quarantined identifier."""
    env = await start(dut, seed=78, watchdog=40_000)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    lines = [shared_line(700 + index) for index in range(3)]
    env.watch_lines(lines)
    for line in lines:
        await cluster_step(env, 1, Req.READ_SHARED, line)
        if line != lines[2]:
            await cluster_step(env, 2, Req.READ_SHARED, line)
    middle = lines[1]
    stalled = []

    def hook(agent, snoop):
        if snoop.line != middle or stalled:
            return None
        stalled.append(snoop)
        return SnoopPlan(delay=LATE, late=True)

    env.clusters[2].snoop_hooks = [hook]
    await env.regs.write(IRQ_STATUS, IRQ_SNOOP_TIMEOUT)
    result, _ = await maint.run_checked(by_address(MaintOp.CLEAN_INVALID, lines[0], lines[-1]),
                                        late={middle: {2}})
    expect_equal(env, "first failing line", result.first_error, (middle, Err.NON_DATA))
    expect_equal(env, "snoop timeout raised", await env.regs.read(IRQ_STATUS) & IRQ_SNOOP_TIMEOUT,
                 IRQ_SNOOP_TIMEOUT)
    await env.wait_until(lambda: stalled[0].response_cycle is not None, 200, "late answer")
    env.clusters[2].snoop_hooks = []
    await env.cycles(8)

    # The late sharer stays present and the line has no owner, so a new
    # reader gets SC without a snoop
    for line in lines:
        await cluster_step(env, 3, Req.READ_SHARED, line)
    await final_image(env)
