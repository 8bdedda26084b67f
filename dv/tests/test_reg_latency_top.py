"""Latency counts that pass 65535 cycles: MAX_LATENCY, BOUND and OVER_COUNT at the top."""

import cocotb

from lib.apb_access import ApbPins
from lib.env import Env
from lib.registers import BOUND, IRQ_STATUS, MAX_LATENCY, OVER_COUNT, RegionSetting
from model.encodings import Err, Req, line_of

BASE = 0x0010_0000
LIMIT = 0x0010_FFFF
IRQ_BOUND = 1 << 4
STRIDE = 0x10
TOP = 0xFFFF
# DRAM returns each read this late, so that it outlasts the latency count. The
# address channel keeps its rule, so every read breaks the read rule on its own.
HOLD = 66_000


@cocotb.test()
async def test_reg_latency_top(dut):
    """Three clusters read lines whose DRAM data comes back later than the
    count can measure. Each gets MAX_LATENCY 65535. A bound of 65534 is
    exceeded, a bound of 65535 never is, and a bound of 0 checks nothing."""
    env = Env(dut, seed=981, watchdog=HOLD + 10_000)
    await env.init([RegionSetting(0, BASE, LIMIT)])
    apb = ApbPins(env, env.seed)
    bounds = {0: TOP - 1, 1: TOP, 2: 0}
    for cluster, bound in bounds.items():
        await apb.write(BOUND + STRIDE * cluster, bound)
        await apb.write(MAX_LATENCY + STRIDE * cluster, 0)
        await apb.write(OVER_COUNT + STRIDE * cluster, 0)
    await apb.write(IRQ_STATUS, 0x7F)
    env.dram.read_limit = 2 * HOLD
    for cluster in bounds:
        env.dram.read_start_at[line_of(BASE) + cluster] = env.cycle + HOLD
    txns = [env.clusters[cluster].request(Req.READ_SHARED, line_of(BASE) + cluster) for cluster in bounds]
    for txn in txns:
        await txn.wait()
        if txn.err != Err.OKAY:
            env.fail(f"held read of {txn.line:#x} answered {txn.err.name}")
    await env.cycles(4)
    seen = {cluster: ((await apb.read(MAX_LATENCY + STRIDE * cluster)).data,
                      (await apb.read(OVER_COUNT + STRIDE * cluster)).data) for cluster in bounds}
    env.log.info(f"(MAX_LATENCY, OVER_COUNT) by cluster: {seen}, pin latencies "
                 f"{[txn.end_cycle - txn.issue_cycle for txn in txns]}")
    if seen != {0: (TOP, 1), 1: (TOP, 0), 2: (TOP, 0)}:
        env.fail(f"saturated latencies: (MAX_LATENCY, OVER_COUNT) {seen}, expected 65535 for each, and one "
                 f"bound violation for cluster 0 only")
    if not (await apb.read(IRQ_STATUS)).data & IRQ_BOUND:
        env.fail("IRQ_STATUS[4] not set by a saturated latency over a bound of 65534")
    env.finish()
