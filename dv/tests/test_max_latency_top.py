"""MAX_LATENCY and OVER_COUNT at and past the top of the 16-bit latency count."""

import cocotb

from lib.registers import BOUND, IRQ_BOUND_VIOLATION, IRQ_STATUS, MAX_LATENCY, OVER_COUNT, RegionSetting
from lib.steps import SHARED_BASE, SHARED_LIMIT, expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, State

CLUSTERS = 0x00F
FRAME = 256
# Measured latency at the cluster pins: eligible 4 cycles after the request,
# and the last beat one cycle after the monitor's end
ELIGIBLE = 4
PIN_DELAY = 1
COUNT_LIMIT = 1 << 16
TOP = COUNT_LIMIT - 1
PAST_TOP = 100
PROBE_DELAY = 1000


class SlowRead:
    """DRAM answers the read of one line after a chosen number of cycles,
    counted from its first cycle of ARVALID. That breaks the controller's
    40-cycle limit on purpose, which the specification allows with every
    result still correct and no bound kept."""

    def __init__(self, env):
        self.env = env
        self.line = None
        self.delay = None
        self.ends = []
        dram = env.dram
        accept, finish = dram.accept_read, dram.finish_read

        def accept_read(cycle, ident, address):
            accept(cycle, ident, address)
            read = dram.reads[-1]
            if read.line == self.line:
                read.start = read.valid_since + self.delay - 3

        def finish_read(read, cycle):
            if read.line != self.line:
                finish(read, cycle)
                return
            self.ends.append((read.valid_since, cycle))
            limit = dram.read_limit
            dram.read_limit = self.delay
            finish(read, cycle)
            dram.read_limit = limit

        dram.accept_read = accept_read
        dram.finish_read = finish_read


async def slow_read_shared(env, slow, line, delay, phase):
    """ReadShared of a line that only DRAM holds, sent at the given frame
    phase, with its DRAM read answered after delay cycles. Returns the
    latency the pins give and the offset from the DRAM delay to it."""
    while env.cycle % FRAME != phase:
        await env.cycles(1)
    slow.line, slow.delay = line, delay
    agent = env.clusters[0]
    txn = await agent.run_request(Req.READ_SHARED, line)
    expect_equal(env, f"ReadShared of {line:#x}", (txn.err, txn.state, txn.with_data), (Err.OKAY, State.UC, True))
    latency = txn.end_cycle - PIN_DELAY - (txn.issue_cycle + ELIGIBLE)
    valid_since, end = slow.ends[-1]
    env.log.info(f"ReadShared of {line:#x}: request {txn.issue_cycle}, DRAM ARVALID {valid_since}, last DRAM beat "
                 f"{end}, last response beat {txn.end_cycle}, pin latency {latency}")
    return latency, latency - delay


@cocotb.test()
async def test_max_latency_top(dut):
    """A cluster read waits on a DRAM read that DRAM holds back. A first
    read finds the fixed offset from the DRAM delay to the measured latency,
    then reads sent at the same frame phase take exactly 65535 cycles and
    65636 cycles. MAX_LATENCY must show 65535, OVER_COUNT must count it
    against a bound of 65534, and the longer one must saturate at 65535 and
    count against a bound of 200."""
    env = await start(dut, regions=[RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS, shareable=True,
                                                  time_critical=True)],
                      seed=261, watchdog=3 * COUNT_LIMIT + 20_000)
    env.track_model = False
    slow = SlowRead(env)
    regs = env.regs
    lines = [shared_line(7000 + index) for index in range(3)]
    env.watch_lines(lines)
    phase = (env.cycle + 64) % FRAME

    probe, offset = await slow_read_shared(env, slow, lines[0], PROBE_DELAY, phase)
    expect_equal(env, "MAX_LATENCY[0] after the probe read", await regs.read(MAX_LATENCY), probe)

    await regs.write(BOUND, TOP - 1)
    await regs.write(IRQ_STATUS, IRQ_BOUND_VIOLATION)
    latency, top_offset = await slow_read_shared(env, slow, lines[1], TOP - offset, phase)
    expect_equal(env, "offset from the DRAM delay at the same frame phase", top_offset, offset)
    expect_equal(env, "pin latency of the long read", latency, TOP)
    await env.cycles(4)
    expect_equal(env, "MAX_LATENCY[0] at the top", await regs.read(MAX_LATENCY), TOP)
    expect_equal(env, "OVER_COUNT[0] against a bound of 65534", await regs.read(OVER_COUNT), 1)
    expect_equal(env, "bound violation raised", await regs.read(IRQ_STATUS) & IRQ_BOUND_VIOLATION,
                 IRQ_BOUND_VIOLATION)

    # Past the top the count saturates, so 65636 cycles are counted as 65535
    await regs.write(MAX_LATENCY, 0)
    await regs.write(OVER_COUNT, 0)
    await regs.write(BOUND, 2 * PAST_TOP)
    await regs.write(IRQ_STATUS, IRQ_BOUND_VIOLATION)
    latency, past_offset = await slow_read_shared(env, slow, lines[2], COUNT_LIMIT + PAST_TOP - offset, phase)
    expect_equal(env, "offset from the DRAM delay at the same frame phase", past_offset, offset)
    expect_equal(env, "pin latency past the top", latency, COUNT_LIMIT + PAST_TOP)
    await env.cycles(4)
    expect_equal(env, "MAX_LATENCY[0] saturated", await regs.read(MAX_LATENCY), TOP)
    expect_equal(env, "OVER_COUNT[0] of the saturated count against a bound of 200", await regs.read(OVER_COUNT), 1)
    expect_equal(env, "bound violation for the saturated count", await regs.read(IRQ_STATUS) & IRQ_BOUND_VIOLATION,
                 IRQ_BOUND_VIOLATION)
    await regs.write(BOUND, 0)
    slow.line = None
    await final_image(env)
