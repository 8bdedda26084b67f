"""Maintenance command registers: start, refused start, abort, byte strobes and the counters."""

import cocotb

from lib.apb_access import ApbPins
from lib.env import Env
from lib.maint import MAINT_CMD, MAINT_END_HI, MAINT_END_LO, MAINT_ERRORS, MAINT_LINES, MAINT_OP, MAINT_START_HI, \
    MAINT_START_LO, MAINT_STATUS
from lib.registers import IRQ_STATUS, RegionSetting
from model.encodings import address_of, line_of

BASE = 0x0010_0000
LIMIT = 0x001F_FFFF
START = 1
ABORT = 2
BUSY = 1
DONE = 2
ABORTED = 4
REFUSED = 8
ERROR = 16
IRQ_DONE = 1 << 5
IRQ_ERROR = 1 << 6
LONG = 200
END_LIMIT = 20_000


def line(index):
    return line_of(BASE) + index


class Engine:
    def __init__(self, env, apb):
        self.env = env
        self.apb = apb

    async def program(self, op, first, last):
        apb = self.apb
        await apb.write(MAINT_OP, op)
        await apb.write(MAINT_START_LO, address_of(first) & 0xFFFF_FFFF)
        await apb.write(MAINT_START_HI, address_of(first) >> 32)
        await apb.write(MAINT_END_LO, address_of(last) & 0xFFFF_FFFF)
        await apb.write(MAINT_END_HI, address_of(last) >> 32)

    async def status(self):
        return (await self.apb.read(MAINT_STATUS)).data

    async def wait_end(self, what):
        start = self.env.cycle
        while True:
            status = await self.status()
            if not status & BUSY:
                return status
            if self.env.cycle - start > END_LIMIT:
                self.env.fail(f"{what}: command still busy after {END_LIMIT} cycles")

    async def counters(self):
        return (await self.apb.read(MAINT_LINES)).data, (await self.apb.read(MAINT_ERRORS)).data

    async def irq(self):
        return (await self.apb.read(IRQ_STATUS)).data & (IRQ_DONE | IRQ_ERROR)


@cocotb.test()
async def test_reg_maint(dut):
    env = Env(dut, seed=1011, watchdog=80_000)
    await env.init([RegionSetting(0, BASE, LIMIT)])
    apb = ApbPins(env, env.seed)
    engine = Engine(env, apb)

    def expect(what, seen, wanted):
        if seen != wanted:
            env.fail(f"{what}: expected {wanted}, seen {seen}")

    # A command whose END is below START has no line and ends at once
    await engine.program(0, line(10), line(9))
    await apb.write(MAINT_CMD, START)
    status = await engine.wait_end("empty command")
    expect("MAINT_STATUS after an empty command", status, DONE)
    expect("counters after an empty command", await engine.counters(), (0, 0))
    expect("IRQ_STATUS after an empty command", await engine.irq(), IRQ_DONE)
    await apb.write(IRQ_STATUS, IRQ_DONE)

    # A start with byte 0 disabled does nothing, and neither does an abort while idle
    await engine.program(0, line(0), line(3))
    await apb.write(MAINT_CMD, START, strobe=0b1110)
    await apb.write(MAINT_CMD, ABORT)
    await env.cycles(40)
    expect("MAINT_STATUS after a start without byte 0 and an idle abort", await engine.status(), DONE)
    expect("IRQ_STATUS after a start without byte 0", await engine.irq(), 0)

    # A start while a command runs is refused, and neither it nor new command
    # registers change the running command
    await engine.program(0, line(100), line(100 + LONG - 1))
    await apb.write(MAINT_CMD, START | ABORT)
    await env.cycles(60)
    status = await engine.status()
    expect("MAINT_STATUS while a command runs", status, BUSY)
    await engine.program(3, line(1000), line(1000 + 2 * LONG))
    await apb.write(MAINT_CMD, START)
    status = await engine.status()
    expect("MAINT_STATUS after a refused start", status, BUSY | REFUSED)
    status = await engine.wait_end("long command")
    expect("MAINT_STATUS at the end of a command with a refused start", status, DONE | REFUSED)
    expect("counters of the long command", await engine.counters(), (LONG, 0))
    expect("IRQ_STATUS after the long command", await engine.irq(), IRQ_DONE)
    await apb.write(IRQ_STATUS, IRQ_DONE)

    # The next accepted start clears the flags and counters and takes the new registers
    await engine.program(0, line(300), line(302))
    await apb.write(MAINT_CMD, START)
    status = await engine.wait_end("three-line command")
    expect("MAINT_STATUS after an accepted start", status, DONE)
    expect("counters of a three-line command", await engine.counters(), (3, 0))
    await apb.write(IRQ_STATUS, IRQ_DONE)

    # An abort stops issue, the command ends once the admitted line operations complete
    await engine.program(0, line(400), line(400 + LONG - 1))
    await apb.write(MAINT_CMD, START)
    await env.cycles(400)
    await apb.write(MAINT_CMD, ABORT)
    status = await engine.status()
    if not status & ABORTED:
        env.fail(f"MAINT_STATUS right after an abort: {status:#x}")
    status = await engine.wait_end("aborted command")
    lines, errors = await engine.counters()
    expect("MAINT_STATUS at the end of an aborted command", status, DONE | ABORTED)
    if not 0 < lines < LONG or errors:
        env.fail(f"aborted command completed {lines} lines with {errors} errors")
    await env.cycles(200)
    expect("MAINT_LINES after an aborted command has ended", (await engine.counters())[0], lines)
    expect("IRQ_STATUS after the aborted command", await engine.irq(), IRQ_DONE)
    env.log.info(f"aborted command completed {lines} of {LONG} lines")
    env.finish()
