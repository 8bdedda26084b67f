"""Register map checks against the register file model, shared by both builds."""

import random

from model.encodings import FRAME_CYCLES, NUM_SLOTS, SLOT_CYCLES
from model.register_map import LOG, RO, RW, TC, W1C, W1S, WC, WO, RegisterFile, holes

from .apb_access import ApbPins

# The walk and the 8 cycles the specification allows after it, plus one
# read of polling granularity
INIT_SLACK = 8 + 3
ANCHOR_WINDOW = 4
STATUS = 0x008
IDLE_SLOTS = 0x8B0
MAINT_CMD = 0xC14
ADDRESS_LIMIT = 1 << 16
# Registers that occur once in the map, so that random picks meet them often
SINGLE_REGISTERS = [0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x018, 0x01C, 0x020, 0x030, 0x034, 0x8A0, 0x8A4,
                    0x8A8, 0x8AC, 0x8B0, 0xA00, 0xA10, 0xA20, 0xA30, 0xC00, 0xC14, 0xC18]


class RegisterRun:
    """One home with no traffic, its register file model and the checks."""

    def __init__(self, env, seed, pool=False, slc_kib=128, filter_entries=4096):
        self.env = env
        self.rng = random.Random(seed)
        self.apb = ApbPins(env, seed)
        self.model = RegisterFile(pool, slc_kib, filter_entries)
        self.walk = slc_kib * 1024 // 512 if pool else max(filter_entries // 8, slc_kib * 1024 // 512)
        self.idle_from = None
        self.checked = 0

    def fail(self, message):
        self.env.fail(message)

    # Start-up

    async def after_reset(self, first_access=None):
        """Poll STATUS until init done, then pin the frame clock on the reset.
        first_access runs before the polling, in the first cycle after reset."""
        self.model.reset()
        released = self.env.reset_cycle
        if first_access is not None:
            await first_access()
        samples = []
        while True:
            transfer = await self.apb.read(STATUS)
            if transfer.error:
                self.fail("STATUS read gave PSLVERR")
            samples.append((transfer.cycle, transfer.data))
            if transfer.data & 1:
                break
            if transfer.cycle > released + self.walk + 4 * INIT_SLACK:
                self.fail(f"STATUS.init_done still clear {transfer.cycle - released} cycles after reset")
        done_cycle = samples[-1][0]
        if done_cycle > released + 1 + self.walk + INIT_SLACK:
            self.fail(f"STATUS.init_done first seen {done_cycle - released} cycles after reset, walk "
                      f"of {self.walk}")
        # More reads at every slot phase pin the frame clock
        for step in range(2 * SLOT_CYCLES):
            await self.env.cycles(1 + step % 3)
            transfer = await self.apb.read(STATUS)
            samples.append((transfer.cycle, transfer.data))
        candidates = []
        for anchor in range(released - ANCHOR_WINDOW, released + ANCHOR_WINDOW + 1):
            self.model.set_frame_start(anchor)
            if all(self.slot_fields(data) == self.model.slot_and_parity(cycle) for cycle, data in samples):
                candidates.append(anchor)
        if len(candidates) != 1:
            self.fail(f"STATUS slot and parity fit {len(candidates)} frame starts near reset release "
                      f"(cycle {released}): {candidates}")
        self.model.set_frame_start(candidates[0])
        self.idle_from = candidates[0]
        self.env.log.info(f"frame clock starts in cycle {candidates[0]}, reset released in {released}, "
                          f"init done seen in {done_cycle}")

    @staticmethod
    def slot_fields(status):
        return (status >> 8) & (NUM_SLOTS - 1), (status >> 16) & 1

    # Expected values of the registers that move on their own

    def expected(self, address, cycle):
        if address == STATUS:
            return self.model.uncertain_status(cycle)
        if address == IDLE_SLOTS:
            # Every slot is idle on a home with no traffic. A slot start in
            # cycle s is seen from the access phase s + 2 on, and survives a
            # clearing write in s + 1.
            return self.model.slot_starts(self.idle_from, cycle - 2)
        return self.model.read(address, cycle)

    # Accesses checked against the model

    async def read(self, address):
        transfer = await self.apb.read(address)
        expected = self.expected(address, transfer.cycle)
        name = self.name_of(address)
        if expected is None:
            if not transfer.error:
                self.fail(f"read of {name} gave no PSLVERR")
            return transfer
        if transfer.error:
            self.fail(f"read of {name} gave PSLVERR")
        allowed = expected if isinstance(expected, set) else {expected}
        if transfer.data not in allowed:
            shown = " or ".join(f"{value:#x}" for value in sorted(allowed))
            self.fail(f"read of {name} in cycle {transfer.cycle}: expected {shown}, seen {transfer.data:#x}")
        self.checked += 1
        return transfer

    async def write(self, address, data, strobe=0xF):
        transfer = await self.apb.write(address, data, strobe)
        if address == IDLE_SLOTS:
            self.idle_from = transfer.cycle - 1
        legal = self.model.write(address, data, strobe, transfer.cycle)
        if legal == transfer.error:
            self.fail(f"write of {data:#x} strobe {strobe:#x} to {self.name_of(address)}: PSLVERR "
                      f"{int(transfer.error)}, expected {int(not legal)}")
        return transfer

    def name_of(self, address):
        reg = self.model.decode(address)
        return f"{reg.name} ({address:#x})" if reg is not None else f"{address:#x}"

    # Whole-map passes

    async def read_all(self, what):
        for address in sorted(self.model.registers):
            await self.read(address)
        self.env.log.info(f"{what}: {len(self.model.registers)} registers match the model")

    async def check_holes(self):
        """Every unmapped word of the register window, unaligned addresses
        and a sample above the window give PSLVERR on reads and writes."""
        addresses = holes()
        for address in sorted(self.rng.sample(sorted(self.model.registers), 24)):
            addresses.append(address + self.rng.randint(1, 3))
        addresses += [self.rng.randrange(0x1000, ADDRESS_LIMIT) for _ in range(48)]
        for address in addresses:
            await self.read(address)
            await self.write(address, self.rng.getrandbits(32), self.rng.randint(1, 15))
        self.env.log.info(f"{len(addresses)} unmapped or unaligned addresses give PSLVERR")

    def random_data(self):
        choice = self.rng.random()
        if choice < 0.15:
            return 0xFFFF_FFFF
        if choice < 0.25:
            return 0
        return self.rng.getrandbits(32)

    def random_address(self):
        choice = self.rng.random()
        registers = sorted(self.model.registers)
        if choice < 0.3:
            return self.rng.choice(SINGLE_REGISTERS)
        if choice < 0.75:
            return self.rng.choice(registers)
        if choice < 0.85:
            return self.rng.choice(holes())
        if choice < 0.95:
            return self.rng.choice(registers) + self.rng.randint(1, 3)
        return self.rng.randrange(0x1000, ADDRESS_LIMIT)

    async def random_accesses(self, count):
        kinds = {}
        for _ in range(count):
            address = self.random_address()
            reg = self.model.decode(address)
            if self.rng.random() < 0.5:
                await self.read(address)
                continue
            data = self.random_data()
            strobe = 0xF if self.rng.random() < 0.5 else self.rng.randint(0, 15)
            if reg is not None and reg.access == WO:
                # A start or abort would run a command, which this model leaves out
                data &= ~0x3
            if reg is not None and reg.access == W1S and self.rng.random() < 0.5:
                data |= 1
            await self.write(address, data, strobe)
            if reg is not None:
                kinds[reg.access] = kinds.get(reg.access, 0) + 1
            if self.rng.random() < 0.05:
                await self.env.cycles(self.rng.randint(1, FRAME_CYCLES // 2))
        needed = {RW, WC, W1C, W1S, RO, LOG, TC}
        if not needed <= set(kinds):
            self.fail(f"the random writes met no register of access {sorted(needed - set(kinds))}")
        self.env.log.info(f"{count} random accesses, writes by access {kinds}, {self.model.swaps} table swaps")
        if not self.model.swaps:
            self.fail("the random accesses swapped no table")

    async def fill_writable(self):
        """Every RW register and the shadow table away from its reset value."""
        for address, reg in sorted(self.model.registers.items()):
            if reg.access in (RW, TC):
                value = self.rng.getrandbits(32) | 1
                if reg.access == TC:
                    value = 0xAA
                await self.write(address, value)
        await self.write(0x00C, 1)
