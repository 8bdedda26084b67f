"""Pool build: random single-line traffic from all eight ports, checked for coherence order and latency."""

import cocotb

from lib.latency import AXI_ELIGIBLE, AXI_PIN_DELAY
from lib.pool_env import BEST_EFFORT_BASE, LOCKED, LOCKED_BASE, LOCKED_LIMIT, NO_FILL_BASE, NUM_PORTS, \
    ONE_WAY_BASE, PORT_HOSTS, SHARED_BASE, SWEEP_BASE, UNMAPPED_BASE, UPPER_WAYS_BASE, PoolEnv, expect_equal, \
    line_at, pool_regions, private_line
from lib.pool_traffic import PoolTraffic
from lib.registers import BACK_INVALS, BOUND, FILTER_HITS, LOCKED_WAYS, MAX_LATENCY, MONITOR_STRIDE, OVER_COUNT, \
    SNOOP_LOG, SNOOPS_SENT, RegionSetting
from model.encodings import LINE_BYTES, AxiResp, address_of, initial_line, line_of, merge

SLC_KIB = 32
SLC_WAYS = 8
SLC_SETS = SLC_KIB * 1024 // (LINE_BYTES * SLC_WAYS)
BACKPRESSURE_CYCLES = 8000
LATENCY_CYCLES = 8000
SHARED_LINES = 40
PRIVATE_LINES = 24


def groups(port):
    """Weighted line groups of one port. Lines of other ports' private
    regions and unmapped lines must be refused. The one-way lines all fall
    in one SLC set."""
    other = (port + 1 + port % 3) % NUM_PORTS
    return [
        ([line_at(SHARED_BASE, index) for index in range(SHARED_LINES)], 40),
        ([line_at(BEST_EFFORT_BASE, index) for index in range(24)], 10),
        ([private_line(port, index) for index in range(PRIVATE_LINES)], 20),
        ([private_line(other, index) for index in range(4)], 3),
        ([line_at(UNMAPPED_BASE, index) for index in range(8)], 3),
        ([line_at(LOCKED_BASE, index) for index in range(24)], 10),
        ([line_at(NO_FILL_BASE, index) for index in range(8)], 5),
        ([line_at(ONE_WAY_BASE, SLC_SETS * index) for index in range(8)], 5),
        ([line_at(UPPER_WAYS_BASE, index) for index in range(16)], 4),
    ]


async def run_traffic(env, seed, cycles, workers):
    end = env.cycle + cycles
    traffic = [PoolTraffic(env, port, groups(port), seed * 10 + port, workers=workers) for port in range(NUM_PORTS)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in traffic]
    for task in tasks:
        await task
    await env.quiesce()
    return traffic


async def dram_reads_of(env, port, line, expected_reads, what):
    before = env.dram.reads_by_line.get(line, 0)
    result = await env.ports[port].read_burst(address_of(line), LINE_BYTES)
    expect_equal(env, f"{what}: response", result.resp, 0)
    expect_equal(env, f"{what}: DRAM reads", env.dram.reads_by_line.get(line, 0) - before, expected_reads)


async def check_ways(env):
    """Locked ways, way masks and a region that may not fill, on a quiet SLC."""
    sets = SLC_SETS

    # One time-critical line per set in each locked way, each placed by a
    # one-way mask, so that no replacement choice is involved
    locked = []
    for way in range(bin(LOCKED).count("1")):
        lines = [line_at(LOCKED_BASE, 512 + way * sets + index) for index in range(sets)]
        await env.program([locked_region(1 << way)])
        await env.sweep(lines, workers=2)
        locked += lines
    await env.program([locked_region(LOCKED)])

    # Best-effort fills, and time-critical fills limited to the other ways
    best_effort = [line_at(BEST_EFFORT_BASE, 4096 + index) for index in range(SLC_WAYS * sets)]
    upper = [line_at(UPPER_WAYS_BASE, 256 + index) for index in range(4 * sets)]
    await env.sweep(best_effort + upper, workers=3)
    before = {line: env.dram.reads_by_line.get(line, 0) for line in locked}
    await env.sweep(locked, workers=2)
    evicted = [line for line in locked if env.dram.reads_by_line.get(line, 0) != before[line]]
    if evicted:
        env.fail(f"{len(evicted)} of {len(locked)} lines in locked ways were evicted by fills that may not use "
                 f"them, first {evicted[0]:#x}")

    # A region of one way holds one line per set
    for index in range(4):
        first = line_at(ONE_WAY_BASE, 512 + index)
        second = first + sets
        await dram_reads_of(env, index, first, 1, f"one-way region, first line {first:#x}")
        await dram_reads_of(env, index, second, 1, f"one-way region, second line {second:#x}")
        await dram_reads_of(env, index, second, 0, f"one-way region, second line again {second:#x}")
        await dram_reads_of(env, index, first, 1, f"one-way region, first line again {first:#x}")

    # A best-effort region whose only way is locked never fills, and its
    # writes go to DRAM with their strobes
    line = line_at(NO_FILL_BASE, 512)
    await dram_reads_of(env, 5, line, 1, "no-fill region")
    await dram_reads_of(env, 6, line, 1, "no-fill region, read again")
    for offset, length in ((0, LINE_BYTES), (20, 9)):
        line += 1
        writes = env.dram.writes_by_line.get(line, 0)
        data = bytes((line + 3 * index) & 0xFF for index in range(length))
        result = await env.ports[7].write_burst(address_of(line) + offset, data)
        expect_equal(env, "no-fill write response", result.resp, 0)
        await env.wait_until(lambda: env.dram.writes_by_line.get(line, 0) > writes, 200,
                             f"DRAM write of no-fill line {line:#x}")
        padded = bytes(offset) + data + bytes(LINE_BYTES - offset - length)
        expect_equal(env, f"DRAM after a no-fill write of {length} bytes", env.dram.line(line),
                     merge(initial_line(line), padded, ((1 << length) - 1) << offset))
        await env.ports[0].read_burst(address_of(line), LINE_BYTES)


async def check_monitors(env, since):
    """MAX_LATENCY of each port stays within its bound and within the upper
    limit the pins give (eligible at least two cycles after AR or the last W
    beat, done at least 6 cycles before the last R beat or 2 before B), and OVER_COUNT
    stays zero with the bounds programmed. The filter and snoop monitors
    stay zero, as this build has neither."""
    for port, bound in enumerate(env.bounds()):
        done = [transfer for transfer in env.monitor.transfers[port] if transfer.address_cycle >= since
                and transfer.end_cycle is not None and transfer.complete_cycle is not None]
        upper = max(transfer.end_cycle - AXI_PIN_DELAY[transfer.kind] - (transfer.complete_cycle + AXI_ELIGIBLE[transfer.kind])
                    for transfer in done)
        value = await env.regs.read(MAX_LATENCY + MONITOR_STRIDE * port)
        env.log.info(f"MAX_LATENCY[{port}] = {value}, pins allow up to {upper}, bound {bound}")
        if not 0 < value <= min(upper, bound):
            env.fail(f"MAX_LATENCY[{port}] is {value}, the pins allow up to {upper} and the bound is {bound}")
        expect_equal(env, f"OVER_COUNT[{port}]", await env.regs.read(OVER_COUNT + MONITOR_STRIDE * port), 0)
    for name, address in (("FILTER_HITS", FILTER_HITS), ("SNOOPS_SENT", SNOOPS_SENT), ("BACK_INVALS", BACK_INVALS),
                          ("SNOOP_LOG", SNOOP_LOG)):
        expect_equal(env, f"{name} without a filter", await env.regs.read(address), 0)


def locked_region(way_mask):
    return RegionSetting(10, LOCKED_BASE, LOCKED_LIMIT, PORT_HOSTS, time_critical=True, way_mask=way_mask)


@cocotb.test()
async def test_pool_random(dut):
    env = PoolEnv(dut, seed=202, watchdog=200_000, slc_kib=SLC_KIB, dram_stalls=True)
    await env.init(pool_regions())
    await env.regs.write(LOCKED_WAYS, LOCKED)
    env.model.locked_ways = LOCKED
    unmapped = [line_at(UNMAPPED_BASE, index) for index in range(8)]

    # Backpressure on all five channels of every port, DRAM ready stalls
    for port in env.ports:
        port.backpressure(seed=env.seed * 16 + port.index)
    traffic = await run_traffic(env, 202, BACKPRESSURE_CYCLES, workers=6)
    env.log.info(f"backpressure phase: {[agent.done for agent in traffic]} bursts per port")

    # R and B always ready, as the latency bound is measured
    for port in env.ports:
        port.quiet()
    for port, bound in enumerate(env.bounds()):
        for offset, value in ((BOUND, bound), (MAX_LATENCY, 0), (OVER_COUNT, 0)):
            await env.regs.write(offset + MONITOR_STRIDE * port, value)
    since = env.cycle
    traffic = await run_traffic(env, 203, LATENCY_CYCLES, workers=16)
    env.log.info(f"latency phase: {[agent.done for agent in traffic]} bursts per port")
    rows = env.check_latency(since)
    await check_monitors(env, since)
    for port, count, *_ in rows:
        if count < 100:
            env.fail(f"io{port} finished only {count} transactions in the latency phase")

    counts = {key: sum(port.counts.get(key, 0) for port in env.ports)
              for key in ("read", "write", AxiResp.SLVERR, AxiResp.DECERR)}
    env.log.info(f"{counts['read']} reads and {counts['write']} writes, {counts[AxiResp.SLVERR]} SLVERR and "
                 f"{counts[AxiResp.DECERR]} DECERR, DRAM {env.dram.reads_done} reads and {env.dram.writes_done} "
                 f"writes, maximum DRAM read {env.dram.max_read_latency} and write {env.dram.max_write_latency}")
    if not counts[AxiResp.SLVERR] or not counts[AxiResp.DECERR]:
        env.fail("region errors were not exercised")

    await check_ways(env)

    # Refused accesses leave no trace in DRAM
    touched = [line for line in unmapped if env.dram.reads_by_line.get(line) or env.dram.writes_by_line.get(line)]
    if touched:
        env.fail(f"DRAM saw unmapped line {touched[0]:#x}")

    # Flush the SLC with two passes of fresh lines, then compare DRAM
    sweep = [line_at(SWEEP_BASE, index) for index in range(2 * SLC_WAYS * SLC_SETS)]
    await env.sweep(sweep)
    await env.quiesce()
    lines = [line for line in env.scoreboard.lines() if line not in unmapped and line_of(SWEEP_BASE) > line]
    held = await env.check_dram_image(lines)
    written = [line for line in lines if len(env.scoreboard.versions(line)) > 1]
    env.log.info(f"DRAM image: {len(lines)} lines checked, {len(written)} written, {held} still in the SLC")
    if len(written) < 100:
        env.fail(f"only {len(written)} lines written")
    env.finish()
