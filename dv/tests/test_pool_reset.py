"""Pool build: reset in mid-traffic, then accesses from the first cycle after reset."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from lib.pool_env import NUM_PORTS, ONE_WAY_BASE, SHARED_BASE, PoolEnv, expect_equal, line_at, pool_regions, private_line
from lib.pool_traffic import PoolTraffic
from lib.registers import ID, ID_VALUE, REGION
from model.encodings import LINE_BYTES, AxiResp, address_of, line_of

SLC_KIB = 128
WALK_CYCLES = 256
INIT_SLACK = 8
SHARED_LINES = 24
SLC_SETS = SLC_KIB * 1024 // (LINE_BYTES * 8)


def groups(port):
    """Shared and private lines, and lines of the one-way region that all
    fall in one SLC set, so that victims keep DRAM writes in flight."""
    return [
        ([line_at(SHARED_BASE, index) for index in range(SHARED_LINES)], 50),
        ([private_line(port, index) for index in range(16)], 30),
        ([line_at(ONE_WAY_BASE, SLC_SETS * index) for index in range(8)], 20),
    ]


def start_traffic(env, seed, cycles):
    end = env.cycle + cycles
    traffic = [PoolTraffic(env, port, groups(port), seed * 10 + port, workers=6) for port in range(NUM_PORTS)]
    return [cocotb.start_soon(agent.run(end)) for agent in traffic]


class FirstCycleProbe:
    """An access on every port, queued in the masters in the half cycle in
    which reset is released, so that its valid is up in the first cycle.
    Even ports read and odd ports write. The regions are programmed during
    the walk, before the accesses can be admitted."""

    def __init__(self, env, lines):
        self.env = env
        self.lines = lines
        self.tasks = []
        self.data = {}

    def issue(self):
        env = self.env
        for port, line in enumerate(self.lines):
            if port % 2:
                self.data[port] = bytes((port * 29 + index * 3 + env.reset_count) & 0xFF
                                        for index in range(LINE_BYTES))
                access = env.ports[port].write_burst(address_of(line), self.data[port], ident=port,
                                                     expected=AxiResp.OKAY)
            else:
                access = env.ports[port].read_burst(address_of(line), LINE_BYTES, ident=port, expected=AxiResp.OKAY)
            self.tasks.append(cocotb.start_soon(access))


async def watch_valids(env, seen):
    """Record, per port, the first cycle after release in which its address
    valid is up and the cycle it is taken. Started in the first cycle."""
    dut = env.dut
    cycle = -1
    while len([key for key in seen if isinstance(key, int)]) < NUM_PORTS:
        await RisingEdge(env.clock)
        cycle += 1
        for port in range(NUM_PORTS):
            if port in seen:
                continue
            kind = "aw" if port % 2 else "ar"
            if int(getattr(dut, f"io{port}_{kind}valid").value):
                first = seen.setdefault(("first", port), cycle)
                if int(getattr(dut, f"io{port}_{kind}ready").value):
                    seen[port] = (first, cycle)


@cocotb.test()
async def test_pool_reset(dut):
    env = PoolEnv(dut, seed=203, watchdog=60_000, slc_kib=SLC_KIB, dram_stalls=True)
    await env.init(pool_regions())
    rng = random.Random(env.seed)

    for round_index in range(2):
        tasks = start_traffic(env, 30 + round_index, 100_000)
        await env.cycles(rng.randint(1500, 2500))
        await env.wait_until(lambda: env.dram_in_flight() >= 2, 4000, "DRAM traffic in flight")
        written_before = env.dram.writes_done
        in_flight = sum(port.master.read_if.in_flight_operations + port.master.write_if.in_flight_operations
                        for port in env.ports)
        dram_busy = env.dram_in_flight()
        probe = FirstCycleProbe(env, [line_at(SHARED_BASE, 64 + 8 * round_index + port) if port % 4 else
                                      private_line(port, 32 + round_index) for port in range(NUM_PORTS)])
        await env.reset(cycles=rng.randint(2, 9), at_falling=bool(round_index), before_edge=probe.issue)
        released = env.reset_cycle
        seen = {}
        watcher = cocotb.start_soon(watch_valids(env, seen))

        # Regions are gone after reset and are programmed during the walk
        expect_equal(env, "ID after reset", await env.regs.read(ID), ID_VALUE)
        expect_equal(env, "REGION_CTRL[0] after reset", await env.regs.read(REGION), 0)
        await env.program(pool_regions())
        programmed = env.cycle - released
        if programmed >= WALK_CYCLES:
            env.fail(f"regions programmed {programmed} cycles after release, too late for the first accesses")
        clear, done = await env.init_done_cycle()
        await watcher

        for port in range(NUM_PORTS):
            first, taken = seen[port]
            what = f"round {round_index} io{port} {'write' if port % 2 else 'read'}"
            if first != 0:
                env.fail(f"{what}: address valid first seen {first} cycles after release, not in the first cycle")
            # taken counts from the first cycle, so the walk's last cycle is WALK_CYCLES - 1
            if taken + 1 < WALK_CYCLES or (clear is not None and taken + 2 <= clear - released):
                env.fail(f"{what}: taken {taken} cycles after release, before init done "
                         f"(still clear {None if clear is None else clear - released})")
        taken_last = max(seen[port][1] for port in range(NUM_PORTS))
        if taken_last > WALK_CYCLES + INIT_SLACK + 40:
            env.fail(f"round {round_index}: a first-cycle access waited {taken_last} cycles for the port")

        # Served from what DRAM kept, and the writes land
        for task in probe.tasks:
            result = await task
            expect_equal(env, f"round {round_index} first-cycle access", result.resp, 0)
        for port, data in probe.data.items():
            line = probe.lines[port]
            result = await env.ports[(port + 3) % NUM_PORTS].read_burst(address_of(line), LINE_BYTES)
            expect_equal(env, f"round {round_index} io{port} first-cycle write read back", result.data, data)
        for task in tasks:
            await task
        env.log.info(f"round {round_index}: reset with {in_flight} AXI bursts and {dram_busy} DRAM bursts in flight "
                     f"after {written_before} DRAM writes, first-cycle accesses "
                     f"taken at {sorted(seen[port][1] for port in range(NUM_PORTS))} cycles, init done seen "
                     f"at {done - released}, regions programmed by {programmed}")

    # Traffic after the last reset, then every line against DRAM or the SLC
    for task in start_traffic(env, 39, 3000):
        await task
    await env.quiesce()
    lines = [line for line in env.scoreboard.lines() if line_of(SHARED_BASE) <= line]
    held = 0
    for line in lines:
        reader = env.reader_of(line)
        result = await env.ports[reader].read_burst(address_of(line), LINE_BYTES)
        env.scoreboard.check_final(line, result.data, where="image")
        held += env.dram.line(line) != result.data
    env.log.info(f"{len(lines)} lines hold their newest value, {held} of them only in the SLC")
    env.finish()
