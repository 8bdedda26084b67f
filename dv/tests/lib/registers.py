"""Register access over APB: regions, schedule and status."""

import logging
from dataclasses import dataclass

from cocotb.triggers import ClockCycles
from cocotbext.apb import ApbBus, ApbHost

from model.home_model import Region

ID = 0x000
BUILD = 0x004
STATUS = 0x008
SWAP = 0x00C
LOCKED_WAYS = 0x010
SNOOP_TIMEOUT = 0x014
COMPACK_TIMEOUT = 0x018
IRQ_STATUS = 0x01C
IRQ_ENABLE = 0x020
SHADOW_SLOT = 0x100
ACTIVE_SLOT = 0x200
REGION = 0x400
REGION_STRIDE = 0x20
MONITORS = 0x800
MAX_LATENCY = 0x800
BOUND = 0x804
OVER_COUNT = 0x808
MONITOR_STRIDE = 0x10
FILTER_HITS = 0x8A0
SNOOPS_SENT = 0x8A4
BACK_INVALS = 0x8A8
RECLAIMED_SLOTS = 0x8AC
IDLE_SLOTS = 0x8B0
SNOOP_LOG = 0xA00
COMPACK_LOG = 0xA10
DRAM_READ_LOG = 0xA20
DRAM_WRITE_LOG = 0xA30
LOG_LINE_LO = 0x4
LOG_LINE_HI = 0x8
LOG_VALID = 1 << 0
LOG_OVERFLOW = 1 << 1

ID_VALUE = 0x534C4801
STATUS_INIT_DONE = 1 << 0
STATUS_SWAP_PENDING = 1 << 1

IRQ_SNOOP_TIMEOUT = 1 << 0
IRQ_COMPACK_TIMEOUT = 1 << 1
IRQ_DRAM_WRITE_ERROR = 1 << 2
IRQ_DRAM_READ_ERROR = 1 << 3
IRQ_BOUND_VIOLATION = 1 << 4

ALL_REQUESTERS = 0x1FF
CLUSTERS = 0x00F
IO_PORTS = 0x0F0


@dataclass
class RegionSetting:
    index: int
    base: int
    limit: int
    hosts: int = ALL_REQUESTERS
    shareable: bool = True
    time_critical: bool = True
    way_mask: int = 0xFF

    def model(self):
        return Region(True, self.base >> 12, self.limit >> 12, self.hosts, self.shareable,
                      self.time_critical, self.way_mask)


class Registers:
    def __init__(self, env, seed):
        self.env = env
        self.host = ApbHost(ApbBus.from_prefix(env.dut, "apb"), env.clock, seednum=seed)
        self.host.return_int = True
        self.host.log.setLevel(logging.WARNING)

    async def read(self, address, error=False):
        return await self.host.read(address, error_expected=error)

    async def write(self, address, value, error=False):
        await self.host.write(address, value, error_expected=error)

    async def wait_init(self, limit=2000):
        """Poll STATUS until init done, within limit cycles of the call."""
        start = self.env.cycle
        while True:
            status = await self.read(STATUS)
            if status & STATUS_INIT_DONE:
                return self.env.cycle - start
            if self.env.cycle - start > limit:
                self.env.fail(f"STATUS.init_done still clear after {limit} cycles")
            await ClockCycles(self.env.clock, 4)

    async def program_region(self, setting):
        """Disable, write the bounds, then enable with the attributes."""
        offset = REGION + REGION_STRIDE * setting.index
        await self.write(offset, 0)
        await self.write(offset + 0x04, setting.base & 0xFFFFF000)
        await self.write(offset + 0x08, (setting.base >> 32) & 0xFF)
        await self.write(offset + 0x0C, setting.limit & 0xFFFFF000)
        await self.write(offset + 0x10, (setting.limit >> 32) & 0xFF)
        control = 1 | (int(setting.shareable) << 1) | (int(setting.time_critical) << 2) | \
            ((setting.way_mask & 0xFF) << 8) | ((setting.hosts & 0x1FF) << 16)
        await self.write(offset, control)
        self.env.model.set_region(setting.index, setting.model())

    async def disable_region(self, index):
        await self.write(REGION + REGION_STRIDE * index, 0)
        self.env.model.regions[index].enable = False

    async def set_shadow_table(self, owners):
        for slot, owner in enumerate(owners):
            await self.write(SHADOW_SLOT + 4 * slot, owner)

    async def swap(self, limit=1200):
        await self.write(SWAP, 1)
        start = self.env.cycle
        while await self.read(SWAP) & 1:
            if self.env.cycle - start > limit:
                self.env.fail("table swap still pending after a frame")
            await ClockCycles(self.env.clock, 8)

    async def read_log(self, base):
        """A log as (first register, line address)."""
        first = await self.read(base)
        low = await self.read(base + LOG_LINE_LO)
        high = await self.read(base + LOG_LINE_HI)
        return first, ((high & 0xFF) << 26) | (low >> 6)

    async def active_table(self):
        return [await self.read(ACTIVE_SLOT + 4 * slot) & 0xF for slot in range(32)]
