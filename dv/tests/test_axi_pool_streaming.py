"""Pool build: a long AXI burst streaming beside short ones, and the tracker entries one port can hold."""

from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge

from lib.axi_bursts import PortWatch, attach, burst_bounds, burst_image, check_burst_bounds, check_finished, \
    check_offer_order, check_out_of_order, fill_beats, log_dram_reads, long_read_with_short_bursts, piece_bound, \
    port_retire
from lib.pool_env import NO_FILL_BASE, UNMAPPED_BASE, PoolEnv, line_at, pool_regions, private_line
from model.axi_burst import INCR, Burst
from model.encodings import address_of, line_of

SLC_KIB = 32
PAGE_LINES = 64
STREAM_PORT = 2
ENTRY_PORT = 0
# Tracker entries of the pool build: AXI port p owns entry p, and entries 9
# to 15 are the shared pool
POOL_ENTRIES = frozenset(range(9, 16))
READ_BUFFERS = 4


async def new_env(dut, seed, best_effort_port=None):
    """The pool regions, with the private region of best_effort_port made
    best-effort, because time-critical pieces of a port run one at a time
    in its reserved entry."""
    env = PoolEnv(dut, seed=seed, watchdog=200_000, slc_kib=SLC_KIB)
    regions = pool_regions()
    if best_effort_port is not None:
        regions = [replace(region, time_critical=False) if region.index == 2 + best_effort_port else region
                   for region in regions]
    await env.init(regions)
    return env, attach(env)


@cocotb.test()
async def test_axi_pool_long_read_streams(dut):
    """A 256-beat read with slow DRAM in the private region of port 2, and
    short reads and writes of other IDs behind it, each within its bound."""
    env, drivers = await new_env(dut, 281)
    env.dram.slowest = True
    watch = PortWatch(env, STREAM_PORT)
    dram_log = log_dram_reads(env)
    long_record, shorts = await long_read_with_short_bursts(
        env, drivers[STREAM_PORT], [private_line(STREAM_PORT, index) for index in range(64)],
        [private_line(STREAM_PORT, 64 + index) for index in range(64)], line_of(UNMAPPED_BASE), seed=281)
    rows = burst_bounds(watch, lambda line: piece_bound(env, STREAM_PORT, line, pool=True),
                        port_retire(env, STREAM_PORT, pool=True))
    check_burst_bounds(env, rows, f"io{STREAM_PORT}")
    check_offer_order(env, watch, dram_log, long_record, shorts)
    check_out_of_order(env, f"io{STREAM_PORT}", long_record, shorts)
    env.finish()


async def dram_reads_by_entry(env, lines, seen, peak):
    """Tracker entries, as DRAM ARIDs, with a read of one of lines
    outstanding, every cycle: the set of entries seen and the most at once."""
    while True:
        await FallingEdge(env.clock)
        reads = list(env.dram.reads) + ([env.dram.current] if env.dram.current is not None else [])
        entries = {read.ident for read in reads if read.line in lines}
        seen.update(entries)
        peak[0] = max(peak[0], len(entries))


async def entry_phase(env, driver, bursts, write, strobes=(0x00FF,)):
    lines = {line for burst in bursts for line in burst.lines()}
    seen, peak = set(), [0]
    monitor = cocotb.start_soon(dram_reads_by_entry(env, lines, seen, peak))
    entries = []
    for ident, burst in enumerate(bursts):
        if write:
            strobe = strobes[ident % len(strobes)]
            beats = fill_beats(burst, 300 + ident, [strobe] * burst.beats)
            entries.append((await driver.start_write(burst, beats, ident), beats))
        else:
            entries.append((await driver.start_read(burst, ident), None))
    await check_finished(env, driver, entries, False)
    monitor.cancel()
    return seen, peak[0]


@cocotb.test()
async def test_axi_pool_tracker_entries(dut):
    """With the other ports idle and DRAM at its slowest, one port's read
    pieces that miss the SLC hold at most four tracker entries at once, one
    per read buffer, and its partial write pieces, which read the rest of
    their lines from DRAM, hold more than four. The DRAM ARID names the
    entry of each read, and every one must be the port's own or the pool's.
    One admission per slot against a DRAM read of at most 40 cycles keeps
    at most five such reads outstanding, so we count the entries used. The
    port reaches all eight only with its pieces waiting in same-line chains
    behind another port, which this test does not build."""
    env, drivers = await new_env(dut, 284, best_effort_port=ENTRY_PORT)
    env.dram.slowest = True
    driver = drivers[ENTRY_PORT]
    own = {ENTRY_PORT} | POOL_ENTRIES

    reads = [Burst(address_of(private_line(ENTRY_PORT, PAGE_LINES * index)), 256, 4, INCR) for index in range(4)]
    seen, peak = await entry_phase(env, driver, reads, write=False)
    env.log.info(f"read pieces: entries {sorted(seen)}, at most {peak} at once")
    if not seen <= own:
        env.fail(f"read pieces of io{ENTRY_PORT} used entries {sorted(seen - own)}, which are not its own")
    if peak > READ_BUFFERS:
        env.fail(f"io{ENTRY_PORT} had {peak} read pieces in the tracker at once, over {READ_BUFFERS}")
    if peak < READ_BUFFERS:
        env.fail(f"io{ENTRY_PORT} never had more than {peak} read pieces in the tracker at once")

    writes = [Burst(address_of(private_line(ENTRY_PORT, PAGE_LINES * (4 + index))), 256, 4, INCR)
              for index in range(4)]
    seen, peak = await entry_phase(env, driver, writes, write=True)
    env.log.info(f"partial write pieces: entries {sorted(seen)}, at most {peak} at once")
    if not seen <= own:
        env.fail(f"write pieces of io{ENTRY_PORT} used entries {sorted(seen - own)}, which are not its own")
    if peak <= READ_BUFFERS:
        env.fail(f"io{ENTRY_PORT} never had more than {peak} write pieces in the tracker at once")

    # Two partial writes over the same lines that the SLC does not fill. The
    # second burst's pieces wait for the first's queued writes to reach DRAM
    # before they read their lines, so they hold their entries far longer.
    first = line_at(NO_FILL_BASE, 0)
    again = [Burst(address_of(first), 128, 4, INCR)] * 4
    more, peak = await entry_phase(env, driver, again, write=True, strobes=(0x00FF, 0xFF00, 0x0FF0, 0xF00F))
    env.log.info(f"partial writes behind queued writes: entries {sorted(more)}, at most {peak} at once")
    if not more <= own:
        env.fail(f"write pieces of io{ENTRY_PORT} used entries {sorted(more - own)}, which are not its own")
    await burst_image(env, [driver], env.scoreboard.lines())
