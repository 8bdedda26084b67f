"""Regions and pin records for the tests of reads that meet queued DRAM writes."""

from lib.latency import WRITE_QUEUE_WAIT
from lib.registers import ALL_REQUESTERS, IO_PORTS, RegionSetting
from lib.steps import standard_regions
from model.encodings import Req, line_of

ONE_WAY_BASE = 0x0070_0000
ONE_WAY_LIMIT = 0x007F_FFFF
NO_FILL_BASE = 0x0080_0000
NO_FILL_LIMIT = 0x008F_FFFF
FLOOD_BASE = 0x00B0_0000
FLOOD_LIMIT = 0x00BF_FFFF
ONE_WAY_REGION = 5
NO_FILL_REGION = 6
FLOOD_REGION = 7
SLC_SETS = 256
FILTER_SETS = 512


def queue_regions():
    """A region that gives every SLC set one way, so fills evict at once, a
    region that fills no way, so its writes go straight to the write queue,
    and a best-effort region of the AXI ports that keeps the queue busy."""
    return standard_regions() + [
        RegionSetting(ONE_WAY_REGION, ONE_WAY_BASE, ONE_WAY_LIMIT, ALL_REQUESTERS, shareable=True,
                      time_critical=True, way_mask=0x01),
        RegionSetting(NO_FILL_REGION, NO_FILL_BASE, NO_FILL_LIMIT, ALL_REQUESTERS, shareable=True,
                      time_critical=True, way_mask=0),
        RegionSetting(FLOOD_REGION, FLOOD_BASE, FLOOD_LIMIT, IO_PORTS, shareable=False, time_critical=False,
                      way_mask=0),
    ]


def one_way_line(index):
    return line_of(ONE_WAY_BASE) + index


def no_fill_line(index):
    return line_of(NO_FILL_BASE) + index


def flood_line(index):
    return line_of(FLOOD_BASE) + index


class DramWrites:
    """DRAM writes of one line from a point on: the cycle its burst was
    complete, its data, and the cycle of its B."""

    def __init__(self, env, line):
        self.env = env
        self.line = line
        self.written = len([item for item in env.dram.write_log if item[1] == line])
        self.answered = len([item for item in env.dram.response_log if item[1] == line])

    def writes(self):
        return [item for item in self.env.dram.write_log if item[1] == self.line][self.written:]

    def responses(self):
        return [cycle for cycle, line in self.env.dram.response_log if line == self.line][self.answered:]

    def first_response(self):
        responses = self.responses()
        return responses[0] if responses else None

    async def settle(self, limit=300):
        """Wait for the B of the first write, or for limit cycles where the
        line was never written (a fill that found its only way pinned)."""
        start = self.env.cycle
        while self.first_response() is None and self.env.cycle - start < limit:
            await self.env.cycles(1)
        return self.first_response()


def check_bounds(env, checker, requesters):
    """Every transaction within the bound of its line. Only a clean to
    physical storage adds Wp, for the writes queued ahead of its token or
    copy. Returns the number of cleans measured."""
    rows = [row for row in checker.rows() if row.latency is not None]
    cleans = 0
    for row in rows:
        bound = row.bound
        if row.what.startswith(Req.CLEAN_PHYSICAL.name):
            bound += WRITE_QUEUE_WAIT
            cleans += 1
        if bound is not None and row.latency > bound:
            env.fail(f"requester {row.requester} {row.what}: {row.latency} cycles against {bound}, ending in "
                     f"cycle {row.end_cycle}")
    for requester in requesters:
        mine = [row for row in rows if row.requester == requester]
        if not mine:
            env.fail(f"requester {requester}: no transaction measured")
        worst = max(mine, key=lambda row: row.latency)
        env.log.info(f"latency requester {requester}: {len(mine)} transactions, maximum {worst.latency} cycles "
                     f"({worst.what})")
    return cleans
