"""Review finding DR-10: reset in mid-traffic."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from lib.registers import ID, ID_VALUE, STATUS, STATUS_INIT_DONE
from lib.steps import best_effort_line, expect_equal, final_image, shared_line, standard_regions, start
from lib.traffic import ClusterTraffic, IoTraffic
from model.encodings import LINE_BYTES, Req, address_of

WALK_CYCLES = 512


async def traffic(env, seed, cycles, lines, io_lines):
    end = env.cycle + cycles
    agents = [ClusterTraffic(env, cluster, lines, seed * 10 + cluster, workers=2, gap=(0, 6))
              for cluster in range(4)]
    agents += [IoTraffic(env, port, io_lines[port], seed * 10 + 4 + port, workers=4, partial=True)
               for port in range(4)]
    return [cocotb.start_soon(agent.run(end)) for agent in agents]


async def first_valid(env, signal, limit):
    start = env.cycle
    while not int(signal.value):
        if env.cycle - start > limit:
            return None
        await RisingEdge(env.clock)
    return env.cycle - start


@cocotb.test()
async def test_dr10_reset_mid_traffic(dut):
    """Reset in the middle of traffic with every agent reset with the
    home, then accesses from the first cycle after reset, held off until
    init is done and then served from what DRAM kept."""
    env = await start(dut, seed=70, watchdog=40_000)
    env.track_model = False
    rng = random.Random(env.seed)
    lines = [shared_line(200 + index) for index in range(16)]
    io_lines = [[best_effort_line(64 * port + index) for index in range(16)] for port in range(4)]
    env.watch_lines(lines)

    for round_index in range(2):
        tasks = await traffic(env, 70 + round_index, 100_000, lines, io_lines)
        await env.cycles(rng.randint(1500, 2500))
        await env.reset(cycles=rng.randint(2, 9), at_falling=bool(round_index))

        # First cycle after reset: APB, a cluster read and an AXI read start at once
        released = env.reset_cycle
        probe, axi_line = lines[round_index], io_lines[1][round_index]
        read = env.clusters[0].request(Req.READ_SHARED, probe)
        axi_read = cocotb.start_soon(env.ports[1].read(address_of(axi_line), LINE_BYTES))
        if env.cycle != released:
            env.fail("first accesses after reset were not issued in the first cycle")
        expect_equal(env, "ID after reset", await env.regs.read(ID), ID_VALUE)
        for region in standard_regions():
            await env.regs.program_region(region)
        arvalid_after = await first_valid(env, dut.io1_arvalid, 8)
        if arvalid_after is None or arvalid_after > 3:
            env.fail("AXI read did not start right after reset")

        for task in tasks:
            await task
        await read.finished.wait()
        result = await axi_read
        waited = env.cycle - released
        status = await env.regs.read(STATUS)
        expect_equal(env, "init done", status & STATUS_INIT_DONE, STATUS_INIT_DONE)
        if read.issue_cycle - released < WALK_CYCLES:
            env.fail(f"cluster request went out {read.issue_cycle - released} cycles after reset, "
                     f"before init")
        expect_equal(env, "AXI read after reset", int(result.resp), 0)
        env.log.info(f"reset {round_index}: first accesses served {waited} cycles after reset, "
                     f"request sent at {read.issue_cycle - released}")
        if read.with_data is False:
            env.fail("cluster read after reset got no data")

    tasks = await traffic(env, 79, 3000, lines, io_lines)
    for task in tasks:
        await task
    await final_image(env, rng=rng)
