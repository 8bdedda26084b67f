"""Register map: reset values, access types, errors and the interrupt."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.env import Env
from lib.registers import (
    ACTIVE_SLOT, BUILD, COMPACK_TIMEOUT, ID, ID_VALUE, IRQ_ENABLE, IRQ_SNOOP_TIMEOUT, IRQ_STATUS, LOCKED_WAYS,
    MONITORS, REGION, REGION_STRIDE, SHADOW_SLOT, SNOOP_TIMEOUT, STATUS, SWAP, RegionSetting,
)
from lib.steps import SHARED_BASE, SHARED_LIMIT, cluster_step, expect_equal, shared_line
from model.encodings import NUM_REGIONS, NUM_SLOTS, Req, reset_slot_owner, tagged_line


@cocotb.test()
async def test_registers(dut):
    env = Env(dut, seed=96, watchdog=40_000)
    await env.start()
    regs = env.regs
    await regs.wait_init()

    # Reset values
    expect_equal(env, "ID", await regs.read(ID), ID_VALUE)
    expect_equal(env, "BUILD", await regs.read(BUILD), (64 << 16) | (32 << 8))
    expect_equal(env, "LOCKED_WAYS", await regs.read(LOCKED_WAYS), 0)
    expect_equal(env, "SNOOP_TIMEOUT", await regs.read(SNOOP_TIMEOUT), 24)
    expect_equal(env, "COMPACK_TIMEOUT", await regs.read(COMPACK_TIMEOUT), 2)
    expect_equal(env, "IRQ_STATUS", await regs.read(IRQ_STATUS), 0)
    expect_equal(env, "IRQ_ENABLE", await regs.read(IRQ_ENABLE), 0)
    expect_equal(env, "SWAP", await regs.read(SWAP), 0)
    reset_table = [reset_slot_owner(slot) for slot in range(NUM_SLOTS)]
    expect_equal(env, "SHADOW_SLOT", [await regs.read(SHADOW_SLOT + 4 * slot) for slot in range(NUM_SLOTS)],
                 reset_table)
    expect_equal(env, "ACTIVE_SLOT", [await regs.read(ACTIVE_SLOT + 4 * slot) for slot in range(NUM_SLOTS)],
                 reset_table)
    for region in range(NUM_REGIONS):
        for offset in range(0, 0x14, 4):
            expect_equal(env, f"region {region} offset {offset:#x}",
                         await regs.read(REGION + REGION_STRIDE * region + offset), 0)

    # Read-write fields, unused bits and byte strobes
    await regs.write(LOCKED_WAYS, 0xFFFF_FF5A)
    expect_equal(env, "LOCKED_WAYS keeps 8 bits", await regs.read(LOCKED_WAYS), 0x5A)
    await regs.host.write(LOCKED_WAYS, 0x0000_00FF, strb=0b0010)
    expect_equal(env, "LOCKED_WAYS byte 0 untouched", await regs.read(LOCKED_WAYS), 0x5A)
    await regs.write(LOCKED_WAYS, 0)
    base = REGION + REGION_STRIDE * 5
    await regs.write(base + 0x04, 0xABCD_E123)
    expect_equal(env, "REGION_BASE_LO keeps bits 31:12", await regs.read(base + 0x04), 0xABCD_E000)
    await regs.write(base + 0x08, 0x1FF)
    expect_equal(env, "REGION_BASE_HI keeps 8 bits", await regs.read(base + 0x08), 0xFF)
    await regs.write(base, 0xFFFF_FFFF)
    expect_equal(env, "REGION_CTRL fields", await regs.read(base), 0x01FF_FF07)
    await regs.write(base, 0)
    await regs.write(SHADOW_SLOT + 4 * 3, 0xFFFF_FFF9)
    expect_equal(env, "SHADOW_SLOT keeps 4 bits", await regs.read(SHADOW_SLOT + 4 * 3), 9)
    await regs.write(SHADOW_SLOT + 4 * 3, reset_table[3])

    # Read-only registers ignore writes without an error
    for address in (ID, BUILD, STATUS, ACTIVE_SLOT):
        before = await regs.read(address)
        await regs.write(address, ~before & 0xFFFF_FFFF)
        after = await regs.read(address)
        if address != STATUS:
            expect_equal(env, f"RO register {address:#x}", after, before)

    # Holes give PSLVERR
    for address in (0x024, 0x0FC, 0x180, 0x280, 0x414, 0x418, 0x41C, 0x600, 0x900, 0xE00, 0xFFFC, 0x002,
                    0xC2C, 0xCFC,
                    MONITORS + 0x0C, MONITORS + 0x90, MONITORS + 0xB4, MONITORS + 0xFC, 0xA0C, 0xA40, 0xAFC):
        await regs.read(address, error=True)
        await regs.write(address, 0, error=True)

    # IRQ_STATUS is set by its event, drives irq_o through IRQ_ENABLE, and clears on a one
    await regs.program_region(RegionSetting(0, SHARED_BASE, SHARED_LIMIT))
    line = shared_line(5)
    await cluster_step(env, 1, Req.READ_UNIQUE, line, store=tagged_line(0x21, 1, line))
    env.clusters[1].snoop_hooks = [lambda agent, snoop: SnoopPlan(delay=40, late=True)]
    txn = await env.clusters[0].run_request(Req.READ_SHARED, line)
    await env.cycles(60)
    env.clusters[1].snoop_hooks = []
    expect_equal(env, "IRQ_STATUS after a snoop timeout", await regs.read(IRQ_STATUS), IRQ_SNOOP_TIMEOUT)
    expect_equal(env, "irq_o while disabled", int(dut.irq.value), 0)
    await regs.write(IRQ_ENABLE, 0xF)
    expect_equal(env, "IRQ_ENABLE", await regs.read(IRQ_ENABLE), 0xF)
    await env.cycles(2)
    expect_equal(env, "irq_o while enabled", int(dut.irq.value), 1)
    await regs.write(IRQ_STATUS, 0x2)
    expect_equal(env, "write of another bit leaves the status", await regs.read(IRQ_STATUS), IRQ_SNOOP_TIMEOUT)
    await regs.write(IRQ_STATUS, IRQ_SNOOP_TIMEOUT)
    await env.cycles(2)
    expect_equal(env, "IRQ_STATUS cleared", await regs.read(IRQ_STATUS), 0)
    expect_equal(env, "irq_o cleared", int(dut.irq.value), 0)
    env.log.info(f"timed-out read answered {txn.err.name}")
    env.finish()
