"""Pool build: random AXI bursts of every type, size, length and alignment on all eight ports."""

import cocotb

from lib.axi_bursts import attach, no_backpressure, read_step, reset_mid_bursts
from lib.burst_traffic import BurstTraffic, shape_summary
from lib.pool_env import BEST_EFFORT_BASE, NUM_PORTS, SHARED_BASE, SWEEP_BASE, UNMAPPED_BASE, PoolEnv, line_at, \
    pool_regions, private_line
from model.axi_burst import INCR, Burst
from model.encodings import LINE_BYTES, AxiResp, address_of, line_of

SLC_KIB = 32
SLC_SETS = SLC_KIB * 1024 // (LINE_BYTES * 8)
BACKPRESSURE_CYCLES = 16_000
QUIET_CYCLES = 8_000


def groups(port):
    """Start lines of one port's bursts. Bursts run on from their start line,
    so the shared group is spread over several 4 KiB pages."""
    other = (port + 3) % NUM_PORTS
    return [
        ([line_at(SHARED_BASE, 64 * page + index) for page in range(3) for index in range(0, 64, 5)], 40),
        ([line_at(BEST_EFFORT_BASE, index) for index in range(0, 64, 3)], 15),
        ([private_line(port, index) for index in range(0, 128, 7)], 25),
        ([private_line(other, index) for index in range(4)], 5),
        ([line_at(UNMAPPED_BASE, index) for index in range(0, 64, 9)], 5),
    ]


async def run_traffic(env, drivers, seed, cycles, workers):
    end = env.cycle + cycles
    traffic = [BurstTraffic(env, drivers[port], groups(port), seed * 10 + port, workers=workers, ids=4)
               for port in range(NUM_PORTS)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in traffic]
    for task in tasks:
        await task
    await env.quiesce(limit=40_000)
    return traffic


@cocotb.test()
async def test_axi_pool_bursts(dut):
    env = PoolEnv(dut, seed=212, watchdog=80_000, slc_kib=SLC_KIB, dram_stalls=True)
    await env.init(pool_regions())
    drivers = attach(env)

    # Backpressure on all five channels of every port
    for port in env.ports:
        port.backpressure(seed=env.seed * 16 + port.index)
    traffic = await run_traffic(env, drivers, 212, BACKPRESSURE_CYCLES, workers=5)

    # Ready responses and more bursts in flight
    for port in env.ports:
        no_backpressure(port)
    traffic += await run_traffic(env, drivers, 213, QUIET_CYCLES, workers=12)

    shapes, missed = shape_summary(traffic)
    counts = [sum(agent.done for agent in traffic if agent.index == port) for port in range(NUM_PORTS)]
    errors = sum((agent.responses[AxiResp.SLVERR] + agent.responses[AxiResp.DECERR] for agent in traffic))
    multi = sum(count for shape, count in shapes.items() if shape[3])
    env.log.info(f"bursts per port {counts}, {multi} over several lines, {errors} answered with an error")
    for shape, count in sorted(shapes.items()):
        env.log.info(f"  {shape}: {count}")
    if missed:
        env.fail(f"burst types and sizes never issued: {missed}")
    if min(counts) < 50 or multi < 100 or not errors:
        env.fail("too little traffic of some kind")

    # Push every line out of the SLC, then compare DRAM with the newest writes
    unmapped = {line for line in env.scoreboard.lines() if line_of(UNMAPPED_BASE) <= line < line_of(SWEEP_BASE)}
    touched = [line for line in unmapped if env.dram.reads_by_line.get(line) or env.dram.writes_by_line.get(line)]
    if touched:
        env.fail(f"DRAM saw unmapped line {touched[0]:#x}")
    await env.sweep([line_at(SWEEP_BASE, index) for index in range(2 * 8 * SLC_SETS)])
    await env.quiesce()
    lines = [line for line in env.scoreboard.lines() if line not in unmapped and line < line_of(SWEEP_BASE)]
    held = await env.check_dram_image(lines)
    written = [line for line in lines if len(env.scoreboard.versions(line)) > 1]
    env.log.info(f"DRAM image: {len(lines)} lines checked, {len(written)} written, {held} still in the SLC")
    env.finish()


@cocotb.test()
async def test_axi_pool_reset_mid_burst(dut):
    """Resets while long bursts stream on all eight ports, each followed by
    a burst of several lines on every port from the first cycle after reset."""
    env = PoolEnv(dut, seed=214, watchdog=20_000, slc_kib=SLC_KIB, dram_stalls=True)
    await env.init(pool_regions())
    drivers = attach(env)

    # The walk of a 32 KiB SLC leaves time to program the shared region only
    shared = pool_regions()[:1]
    written = []
    for round_index in range(2):
        written += await reset_mid_bursts(env, drivers, env.program, shared,
                                          lambda port, part: line_at(SHARED_BASE, 64 * (24 * round_index + 3 * port
                                                                                        + part)),
                                          seed=214 + round_index)
    for line in written:
        await read_step(env, drivers[line % NUM_PORTS], Burst(address_of(line), 4, 4, INCR), snoop=False)
    env.finish()
