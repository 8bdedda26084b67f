"""The required cluster latency bound under the reset table."""

import cocotb

from lib.admission import TC_ENTRIES, TC_ENTRIES_RESET
from lib.bounds import line_bound, reset_table
from lib.registers import ALL_REQUESTERS, CLUSTERS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, start

REQUIRED_BOUND = 384
MAINTENANCE = 1 << 8


def regions():
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | MAINTENANCE, shareable=True, time_critical=True),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, ALL_REQUESTERS, shareable=True,
                      time_critical=False),
    ]


@cocotb.test()
async def test_latency_target(dut):
    """Every cluster's bound, derived for the reset table and the reset
    TC_ENTRIES on a shareable time-critical region beside a best-effort
    region of every requester, for a read and for a transaction with write
    data, must be at most 384 cycles."""
    env = await start(dut, regions=regions(), seed=71)
    limits = await env.regs.read(TC_ENTRIES)
    if limits != TC_ENTRIES_RESET:
        env.fail(f"TC_ENTRIES reads {limits:#x} after reset, specified {TC_ENTRIES_RESET:#x}")
    tc_entries = {cluster: (TC_ENTRIES_RESET >> (2 * cluster)) & 3 for cluster in range(4)}

    table = reset_table()
    over = []
    for cluster in range(4):
        for write_data in (False, True):
            bound = line_bound(cluster, regions()[0], table, regions(), write_data=write_data,
                               tc_entries=tc_entries)
            kind = "with write data" if write_data else "read"
            env.log.info(f"cluster {cluster} {kind}: derived bound {bound} cycles, required at most "
                         f"{REQUIRED_BOUND}")
            if bound is None or bound > REQUIRED_BOUND:
                over.append((cluster, kind, bound))
    if over:
        env.fail(f"derived bounds over the required {REQUIRED_BOUND} cycles: {over}")
