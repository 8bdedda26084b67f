"""Error answers of the pool build at all eight ports: regions, refused bursts and DRAM errors."""

import random

import cocotb

from lib.apb_access import ApbPins
from lib.axi_bursts import BurstPort
from lib.pool_env import PoolEnv
from lib.registers import DRAM_READ_LOG, DRAM_WRITE_LOG, IRQ_STATUS, RegionSetting, SNOOP_LOG
from model.axi_burst import FIXED, INCR, WRAP, Burst
from model.encodings import AxiResp, address_of, initial_line, line_of, tagged_line

OPEN_BASE = 0x0010_0000
OPEN_LIMIT = 0x0010_FFFF
ONE_PORT_BASE = 0x0020_0000
ONE_PORT_LIMIT = 0x0020_0FFF
ONE_PORT = 5
NOWHERE_BASE = 0x0090_0000
PORTS = 8
IRQ_WRITE_ERROR = 1 << 2
IRQ_READ_ERROR = 1 << 3
ZERO_IN_POOL = (0x8A0, 0x8A4, 0x8A8, SNOOP_LOG)


def refused(port):
    """One burst per rule, placed in the port's own page of the open region."""
    base = OPEN_BASE + 0x1000 * port
    return [Burst(base, 2, 5, INCR), Burst(base + 0x40, 2, 4, 3), Burst(base + 0x80, 3, 4, WRAP),
            Burst(base + 0xC4, 4, 3, WRAP), Burst(base + 0x100, 17, 4, FIXED), Burst(base + 0xFF0, 2, 4, INCR)]


async def log_of(apb, base):
    first = (await apb.read(base)).data
    low = (await apb.read(base + 4)).data
    high = (await apb.read(base + 8)).data
    return first, ((high & 0xFF) << 32) | (low & 0xFFFF_FFC0)


@cocotb.test()
async def test_err_pool(dut):
    env = PoolEnv(dut, seed=991, watchdog=80_000)
    await env.init([RegionSetting(0, OPEN_BASE, OPEN_LIMIT, 0xFF, shareable=False, way_mask=0),
                    RegionSetting(1, ONE_PORT_BASE, ONE_PORT_LIMIT, 1 << ONE_PORT, shareable=False)])
    rng = random.Random(env.seed)
    apb = ApbPins(env, env.seed)
    drivers = [BurstPort(env, port) for port in env.ports]

    async def expect_read(port, burst, responses, what):
        record = await drivers[port].read(burst, ident=rng.randrange(4), user=rng.getrandbits(1))
        if record.responses != responses:
            env.fail(f"port {port} {what} read {burst}: responses {record.responses}")
        for (data, resp) in record.beats:
            if resp and any(data):
                env.fail(f"port {port} {what} read {burst}: an error beat carried data")
        return record

    async def expect_write(port, burst, bresp, what, data=None):
        beats = data or [(bytes([0x10 + port] * 16), 0xFFFF) for _ in range(burst.beats)]
        record = await drivers[port].write(burst, beats, ident=rng.randrange(4), user=rng.getrandbits(1))
        if record.bresp != int(bresp):
            env.fail(f"port {port} {what} write {burst}: B {record.bresp}, expected {int(bresp)}")

    # No region, and the region of port 5 only
    for port in range(PORTS):
        burst = Burst(NOWHERE_BASE + 0x80 * port, 8, 4, INCR)
        await expect_read(port, burst, [int(AxiResp.DECERR)] * 8, "unmapped")
        await expect_write(port, burst, AxiResp.DECERR, "unmapped")
        burst = Burst(ONE_PORT_BASE + 0x80 * port, 4, 4, INCR)
        resp = AxiResp.OKAY if port == ONE_PORT else AxiResp.SLVERR
        await expect_write(port, burst, resp, "one-port region")
        await expect_read(port, burst, [int(resp)] * 4, "one-port region")
    if any(line_of(NOWHERE_BASE) <= line < line_of(NOWHERE_BASE) + 16 for line in env.dram.reads_by_line):
        env.fail("an unmapped read reached DRAM")

    # Refused bursts
    for port in range(PORTS):
        for burst in refused(port):
            if rng.random() < 0.5:
                await expect_read(port, burst, [int(AxiResp.SLVERR)] * burst.beats, "refused")
            else:
                await expect_write(port, burst, AxiResp.SLVERR, "refused")
    touched = [line for line in list(env.dram.reads_by_line) + list(env.dram.writes_by_line)
               if line_of(OPEN_BASE) <= line <= line_of(OPEN_LIMIT)]
    if touched:
        env.fail(f"refused bursts reached DRAM at {[hex(line) for line in touched]}")

    # DRAM read errors at every port: SLVERR on the failing line's beats only
    await apb.write(IRQ_STATUS, 0x7F)
    failing = []
    for port in range(PORTS):
        line = line_of(OPEN_BASE + 0x1000 * port + 0x400) + 1
        failing.append(line)
        env.dram.read_errors.add(line)
        burst = Burst(address_of(line - 1), 8, 4, INCR)
        record = await expect_read(port, burst, [0] * 4 + [int(AxiResp.SLVERR)] * 4, "DRAM error")
        if b"".join(data for data, _ in record.beats[:4]) != initial_line(line - 1):
            env.fail(f"port {port}: the good line beside a DRAM error came back wrong")
    first, address = await log_of(apb, DRAM_READ_LOG)
    if (first, address) != (0x1 | 0x2 | (int(AxiResp.SLVERR) << 4), address_of(failing[0])):
        env.fail(f"DRAM_READ_LOG after eight read errors: {first:#x} at {address:#x}")
    if not (await apb.read(IRQ_STATUS)).data & IRQ_READ_ERROR:
        env.fail("IRQ_STATUS[3] not set in the pool build")

    # Partial writes over failing lines write nothing, full-line writes need no read
    for port in range(PORTS):
        line = failing[port]
        if port % 2:
            await expect_write(port, Burst(address_of(line) + 4, 1, 2, INCR), AxiResp.SLVERR, "partial",
                               [(bytes([0xEE] * 16), 0x00F0)])
        else:
            written = tagged_line(port, 7, line)
            await expect_write(port, Burst(address_of(line), 4, 4, INCR), AxiResp.OKAY, "full",
                               [(written[16 * beat:16 * beat + 16], 0xFFFF) for beat in range(4)])
    env.dram.read_errors.clear()
    for port in range(PORTS):
        line = failing[port]
        record = await expect_read(port, Burst(address_of(line), 4, 4, INCR), [0] * 4, "after errors")
        expected = tagged_line(port, 7, line) if port % 2 == 0 else initial_line(line)
        if b"".join(data for data, _ in record.beats) != expected:
            env.fail(f"port {port}: line {line:#x} after a {'full' if port % 2 == 0 else 'partial'} write "
                     f"over a DRAM read error holds the wrong data")

    # DRAM write errors: answered OKAY at the port, logged with BRESP
    await apb.write(IRQ_STATUS, 0x7F)
    line = line_of(OPEN_BASE + 0x800)
    env.dram.write_errors.add(line)
    env.dram.write_error_resp = AxiResp.DECERR
    await expect_write(3, Burst(address_of(line), 4, 4, INCR), AxiResp.OKAY, "DRAM write error")
    await env.wait_until(lambda: line in {written for _, written in env.dram.response_log}, 400, "write response")
    await env.cycles(4)
    first, address = await log_of(apb, DRAM_WRITE_LOG)
    if (first, address) != (0x1 | (int(AxiResp.DECERR) << 4), address_of(line)):
        env.fail(f"DRAM_WRITE_LOG {first:#x} at {address:#x}")
    if not (await apb.read(IRQ_STATUS)).data & IRQ_WRITE_ERROR:
        env.fail("IRQ_STATUS[2] not set in the pool build")

    # No filter and no snoop engine: their counters and log stay zero
    for register in ZERO_IN_POOL:
        value = (await apb.read(register)).data
        if value:
            env.fail(f"register {register:#x} reads {value:#x} in the pool build")
    env.finish()
