"""Long AXI bursts streaming beside short ones on the hn build, against the per-burst bounds."""

import cocotb

from lib.axi_bursts import PortWatch, attach, burst_bounds, check_burst_bounds, check_offer_order, \
    check_out_of_order, log_dram_reads, long_read_with_short_bursts, piece_bound, \
    port_retire
from lib.registers import RegionSetting
from lib.steps import UNMAPPED_BASE, standard_regions, start
from model.encodings import FIRST_IO_REQUESTER, line_of

PORT = 0
STREAM_BASE = 0x0060_0000
STREAM_LIMIT = 0x0060_FFFF


def stream_regions():
    """The standard map and one region that only the streaming port reaches,
    so that its pieces have the smallest bound the port can have. The region
    is best-effort, because time-critical pieces of a port run one at a time
    in its reserved entry, and the long read must use every entry."""
    own = RegionSetting(5, STREAM_BASE, STREAM_LIMIT, 1 << (FIRST_IO_REQUESTER + PORT), shareable=False,
                        time_critical=False)
    return standard_regions() + [own]


@cocotb.test()
async def test_axi_long_read_streams(dut):
    """A 256-beat read with slow DRAM, and short reads and writes of other
    IDs behind it. Each short burst must end within its bound, which is
    far less than the long read takes."""
    env = await start(dut, regions=stream_regions(), seed=251, watchdog=40_000)
    env.dram.slowest = True
    drivers = attach(env)
    watch = PortWatch(env, PORT)
    dram_log = log_dram_reads(env)
    base = line_of(STREAM_BASE)
    long_record, shorts = await long_read_with_short_bursts(env, drivers[PORT], range(base, base + 64),
                                                            range(base + 64, base + 128), line_of(UNMAPPED_BASE),
                                                            seed=251)
    rows = burst_bounds(watch, lambda line: piece_bound(env, FIRST_IO_REQUESTER + PORT, line),
                        port_retire(env, FIRST_IO_REQUESTER + PORT))
    check_burst_bounds(env, rows, f"io{PORT}")
    check_offer_order(env, watch, dram_log, long_record, shorts)
    check_out_of_order(env, f"io{PORT}", long_record, shorts)
    env.finish()
