"""AXI bursts that break the AXI4 rules, mixed with legal ones, on every port."""

import random

import cocotb

from lib.axi_bursts import BurstPort
from lib.env import Env
from lib.registers import MAX_LATENCY, MONITOR_STRIDE, RegionSetting
from model.axi_burst import FIXED, INCR, WRAP, Burst
from model.encodings import LINE_BYTES, AxiResp, initial_line, line_of

OPEN_BASE = 0x0010_0000
OPEN_LIMIT = 0x0010_FFFF
PAGE = 4096
BUS_BYTES = 16
BURSTS_PER_PORT = 24
FIRST_IO_REQUESTER = 4


def refused_burst(rng, page):
    """A burst that breaks one of the rules the specification lists."""
    base = OPEN_BASE + PAGE * page
    kind = rng.choice(["size", "burst3", "wrap_length", "wrap_unaligned", "fixed_long", "incr_page"])
    if kind == "size":
        return kind, Burst(base + 64 * rng.randrange(32), rng.randint(1, 8), rng.choice([5, 6, 7]),
                           rng.choice([FIXED, INCR]))
    if kind == "burst3":
        return kind, Burst(base + 16 * rng.randrange(64), rng.randint(1, 8), rng.randint(0, 4), 3)
    if kind == "wrap_length":
        beats = rng.choice([1, 3, 5, 6, 7, 9, 12, 15, 17, 32])
        size = rng.randint(0, 4)
        return kind, Burst(base + 0x400 + (1 << size) * rng.randrange(4), beats, size, WRAP)
    if kind == "wrap_unaligned":
        size = rng.randint(1, 4)
        return kind, Burst(base + 0x400 + (1 << size) * rng.randrange(4) + rng.randint(1, (1 << size) - 1),
                           rng.choice([2, 4, 8, 16]), size, WRAP)
    if kind == "fixed_long":
        return kind, Burst(base + 16 * rng.randrange(64), rng.randint(17, 40), rng.randint(0, 4), FIXED)
    size = rng.randint(0, 4)
    beats = rng.randint(2, 32)
    span = beats << size
    offset = PAGE - rng.randint(1, min(span - 1, PAGE)) if span > 1 else PAGE - 1
    offset -= offset % (1 << size)
    if offset + span <= PAGE:
        offset = PAGE - (1 << size)
        beats = max(beats, 2)
    return kind, Burst(base + offset, beats, size, INCR)


def breaks_rules(burst):
    """The rule list of the specification, checked again on the chosen burst."""
    if burst.size > 4 or burst.kind == 3:
        return True
    if burst.kind == WRAP:
        return burst.beats not in (2, 4, 8, 16) or burst.address % (1 << burst.size) != 0
    if burst.kind == FIXED:
        return burst.beats > 16
    aligned = burst.address - burst.address % (1 << burst.size)
    return aligned % PAGE + (burst.beats << burst.size) > PAGE


def legal_read(rng, page):
    return Burst(OPEN_BASE + PAGE * page + LINE_BYTES * rng.randrange(64), 4, 4, INCR)


@cocotb.test()
async def test_err_axi_refused(dut):
    env = Env(dut, seed=941, watchdog=200_000)
    rng = random.Random(env.seed)
    await env.init([RegionSetting(0, OPEN_BASE, OPEN_LIMIT)])
    drivers = [BurstPort(env, port) for port in env.ports]
    for port in range(4):
        await env.regs.write(MAX_LATENCY + MONITOR_STRIDE * (FIRST_IO_REQUESTER + port), 0)
    kinds = {}

    async def refused_only(port):
        driver = drivers[port]
        for index in range(BURSTS_PER_PORT):
            kind, burst = refused_burst(rng, 4 * port + index % 4)
            if not breaks_rules(burst):
                env.fail(f"test chose a legal burst as refused: {burst}")
            kinds[kind] = kinds.get(kind, 0) + 1
            ident = rng.randrange(4)
            if rng.random() < 0.5:
                record = await driver.read(burst, ident=ident, cache=0b0011, user=rng.getrandbits(1))
                if record.responses != [int(AxiResp.SLVERR)] * burst.beats:
                    env.fail(f"port {port} refused read {burst}: responses {record.responses}")
                if any(any(data) for data, _ in record.beats):
                    env.fail(f"port {port} refused read {burst} carried data")
            else:
                beats = [(bytes([0xA0 + port] * BUS_BYTES), 0xFFFF) for _ in range(burst.beats)]
                record = await driver.write(burst, beats, ident=ident, cache=0b0011, user=rng.getrandbits(1))
                if record.bresp != int(AxiResp.SLVERR):
                    env.fail(f"port {port} refused write {burst}: B {record.bresp}")

    await cocotb.triggers.Combine(*[cocotb.start_soon(refused_only(port)) for port in range(4)])
    await env.cycles(8)

    # Nothing was admitted, so no latency was measured and DRAM saw nothing
    for port in range(4):
        value = await env.regs.read(MAX_LATENCY + MONITOR_STRIDE * (FIRST_IO_REQUESTER + port))
        if value:
            env.fail(f"MAX_LATENCY of port {port} is {value} after refused bursts only")
    if env.dram.reads_by_line or env.dram.writes_by_line:
        env.fail(f"refused bursts reached DRAM: {len(env.dram.reads_by_line)} lines read, "
                 f"{len(env.dram.writes_by_line)} written")

    # Legal bursts still work on every port and see unchanged memory
    for port in range(4):
        for page in range(4 * port, 4 * port + 4):
            burst = legal_read(rng, page)
            record = await drivers[port].read(burst, ident=rng.randrange(4))
            data = b"".join(beat for beat, _ in record.beats)
            if record.responses != [0] * 4 or data != initial_line(line_of(burst.address)):
                env.fail(f"port {port} legal read {burst} after refused writes: {record.responses}")
    env.log.info(f"refused bursts by rule: {kinds}")
    needed = {"size", "burst3", "wrap_length", "wrap_unaligned", "fixed_long", "incr_page"}
    if set(kinds) != needed:
        env.fail(f"rules never exercised: {sorted(needed - set(kinds))}")
    env.finish()
