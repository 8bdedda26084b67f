"""APB register file of both builds as the register map describes it."""

from dataclasses import dataclass

from .encodings import FRAME_CYCLES, NUM_REGIONS, NUM_REQUESTERS, NUM_SLOTS, SLOT_CYCLES, SLOT_IDLE

WORD_MASK = 0xFFFF_FFFF
ADDRESS_SPACE = 1 << 16

# Access kinds
RO = "RO"
RW = "RW"
W1S = "W1S"
W1C = "W1C"
WC = "WC"
WO = "WO"
LOG = "LOG"
TC = "TC"

ID_VALUE = 0x534C_4801
REGION_CTRL_MASK = 0x01FF_FF07
GRANULE_MASK = 0xFFFF_F000
LINE_MASK = 0xFFFF_FFC0
MAINT_OP_MASK = 0x00FF_0F07
IRQ_BITS = 0x7F
TC_RESET = 0x55
TC_FIELDS = 4

STATUS_INIT_DONE = 1 << 0
STATUS_SWAP_PENDING = 1 << 1


@dataclass(frozen=True)
class Register:
    address: int
    name: str
    access: str
    mask: int = WORD_MASK
    reset: int = 0
    # The value moves on its own, so the plain model cannot predict it
    volatile: bool = False


def hn_reset_owner(slot):
    if slot == NUM_SLOTS - 1:
        return 8
    if slot % 2 == 0:
        return (slot % 8) // 2
    return 4 + (slot % 8) // 2


def pool_reset_owner(slot):
    return 8 if slot == NUM_SLOTS - 1 else slot % 8


def build_value(pool, slc_kib, filter_entries):
    if pool:
        return ((slc_kib // 4) << 8) | 1
    return ((filter_entries // 64) << 16) | ((slc_kib // 4) << 8)


def register_list(pool=False, slc_kib=128, filter_entries=4096):
    owner = pool_reset_owner if pool else hn_reset_owner
    regs = [
        Register(0x000, "ID", RO, reset=ID_VALUE),
        Register(0x004, "BUILD", RO, reset=build_value(pool, slc_kib, filter_entries)),
        Register(0x008, "STATUS", RO, 0x0001_1F03, volatile=True),
        Register(0x00C, "SWAP", W1S, 0x1),
        Register(0x010, "LOCKED_WAYS", RW, 0xFF),
        Register(0x014, "SNOOP_TIMEOUT", RW, 0xFF, 24),
        Register(0x018, "COMPACK_TIMEOUT", RW, 0xFF, 2),
        Register(0x01C, "IRQ_STATUS", W1C, IRQ_BITS),
        Register(0x020, "IRQ_ENABLE", RW, IRQ_BITS),
        Register(0x030, "TC_ENTRIES", TC, 0xFF, TC_RESET),
        Register(0x034, "REGION_BUSY", RO, 0xFFFF),
    ]
    for slot in range(NUM_SLOTS):
        regs.append(Register(0x100 + 4 * slot, f"SHADOW_SLOT[{slot}]", RW, 0xF, owner(slot)))
        regs.append(Register(0x200 + 4 * slot, f"ACTIVE_SLOT[{slot}]", RO, 0xF, owner(slot)))
    for region in range(NUM_REGIONS):
        base = 0x400 + 0x20 * region
        regs += [
            Register(base + 0x00, f"REGION_CTRL[{region}]", RW, REGION_CTRL_MASK),
            Register(base + 0x04, f"REGION_BASE_LO[{region}]", RW, GRANULE_MASK),
            Register(base + 0x08, f"REGION_BASE_HI[{region}]", RW, 0xFF),
            Register(base + 0x0C, f"REGION_LIMIT_LO[{region}]", RW, GRANULE_MASK),
            Register(base + 0x10, f"REGION_LIMIT_HI[{region}]", RW, 0xFF),
        ]
    for requester in range(NUM_REQUESTERS):
        base = 0x800 + 0x10 * requester
        regs += [
            Register(base + 0x0, f"MAX_LATENCY[{requester}]", WC, 0xFFFF),
            Register(base + 0x4, f"BOUND[{requester}]", RW, 0xFFFF),
            Register(base + 0x8, f"OVER_COUNT[{requester}]", WC, 0xFFFF),
        ]
    regs += [
        Register(0x8A0, "FILTER_HITS", WC),
        Register(0x8A4, "SNOOPS_SENT", WC),
        Register(0x8A8, "BACK_INVALS", WC),
        Register(0x8AC, "RECLAIMED_SLOTS", WC),
        Register(0x8B0, "IDLE_SLOTS", WC, volatile=True),
    ]
    for base, name, first_mask in ((0xA00, "SNOOP_LOG", 0x1FF3), (0xA10, "COMPACK_LOG", 0x3FF3),
                                   (0xA20, "DRAM_READ_LOG", 0x33), (0xA30, "DRAM_WRITE_LOG", 0x33)):
        regs += [
            Register(base + 0x0, name, LOG, first_mask),
            Register(base + 0x4, f"{name}_LINE_LO", RO, LINE_MASK),
            Register(base + 0x8, f"{name}_LINE_HI", RO, 0xFF),
        ]
    regs += [
        Register(0xC00, "MAINT_OP", RW, MAINT_OP_MASK),
        Register(0xC04, "MAINT_START_LO", RW, LINE_MASK),
        Register(0xC08, "MAINT_START_HI", RW, 0xFF),
        Register(0xC0C, "MAINT_END_LO", RW, LINE_MASK),
        Register(0xC10, "MAINT_END_HI", RW, 0xFF),
        Register(0xC14, "MAINT_CMD", WO, 0x3),
        Register(0xC18, "MAINT_STATUS", RO, 0x1F),
        Register(0xC1C, "MAINT_LINES", RO),
        Register(0xC20, "MAINT_ERRORS", RO),
        Register(0xC24, "MAINT_ERROR_LO", RO, LINE_MASK | 0x3),
        Register(0xC28, "MAINT_ERROR_HI", RO, 0xFF),
    ]
    return regs


def strobe_mask(strobe):
    mask = 0
    for byte in range(4):
        if (strobe >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


class RegisterFile:
    """Values as software sees them, for a home with no traffic. Registers
    marked volatile are predicted by the test from the cycle of the access,
    and SWAP with the active table follow the frame clock given to
    set_frame_start."""

    def __init__(self, pool=False, slc_kib=128, filter_entries=4096):
        self.pool = pool
        self.registers = {reg.address: reg for reg in register_list(pool, slc_kib, filter_entries)}
        self.by_name = {reg.name: reg for reg in self.registers.values()}
        self.frame_start = None
        self.reset()

    def reset(self):
        self.values = {address: reg.reset for address, reg in self.registers.items()}
        # (cycle of the swap, shadow table copied then) while a swap waits
        self.swap_at = None
        self.swaps = 0

    def decode(self, address):
        """The register at a byte address, or None where the access gives PSLVERR."""
        if address % 4:
            return None
        return self.registers.get(address)

    def address(self, name):
        return self.by_name[name].address

    # Frame clock

    def set_frame_start(self, cycle):
        self.frame_start = cycle

    def next_boundary(self, cycle):
        """First frame boundary at or after cycle."""
        return cycle + (self.frame_start - cycle) % FRAME_CYCLES

    def slot_and_parity(self, cycle):
        since = cycle - self.frame_start
        return (since % FRAME_CYCLES) // SLOT_CYCLES, (since // FRAME_CYCLES) & 1

    def slot_starts(self, first, last):
        """Slot starts from cycle first to cycle last, both included."""
        start = first + (self.frame_start - first) % SLOT_CYCLES
        return max(0, (last - start) // SLOT_CYCLES + 1) if start <= last else 0

    # Accesses

    def shadow_table(self):
        return [self.values[0x100 + 4 * slot] for slot in range(NUM_SLOTS)]

    def advance(self, cycle):
        """Apply a swap whose boundary has come by cycle."""
        if self.swap_at is not None and self.swap_at <= cycle:
            for slot in range(NUM_SLOTS):
                self.values[0x200 + 4 * slot] = self.values[0x100 + 4 * slot]
            self.swap_at = None
            self.swaps += 1

    def read(self, address, cycle):
        """Expected read data, None for PSLVERR. A value that can be one of
        several comes back as a set."""
        reg = self.decode(address)
        if reg is None:
            return None
        if self.swap_at is not None and self.swap_at == cycle:
            # The swap cycle itself: both sides of the swap are read as legal
            if reg.name == "SWAP":
                return {0, 1}
            if reg.name.startswith("ACTIVE_SLOT"):
                return {self.values[address], self.values[address - 0x100]}
        self.advance(cycle)
        if reg.name == "SWAP":
            return int(self.swap_at is not None)
        if reg.access == WO:
            return 0
        return self.values[address] & reg.mask

    def write(self, address, data, strobe, cycle):
        """Apply a write whose access phase is in cycle. Returns False where
        the write gives PSLVERR."""
        reg = self.decode(address)
        if reg is None:
            return False
        self.advance(cycle)
        enabled = strobe_mask(strobe)
        old = self.values[address]
        if reg.access == RW:
            self.values[address] = ((old & ~enabled) | (data & enabled)) & reg.mask
        elif reg.access == WC:
            self.values[address] = 0
        elif reg.access == W1C:
            self.values[address] = old & ~(data & enabled & reg.mask)
        elif reg.access == LOG:
            if data & enabled & 1:
                self.values[address] = old & ~0x3
        elif reg.access == TC:
            if strobe & 1:
                value = old
                for field in range(TC_FIELDS):
                    new = (data >> (2 * field)) & 0x3
                    if new in (1, 2):
                        value = (value & ~(0x3 << (2 * field))) | (new << (2 * field))
                self.values[address] = value
        elif reg.access == W1S:
            if data & enabled & 1 and self.swap_at is None:
                self.swap_at = self.next_boundary(cycle + 1)
        return True

    def status(self, cycle):
        """STATUS after init, from the frame clock and the swap state."""
        slot, parity = self.slot_and_parity(cycle)
        pending = self.swap_at is not None and self.swap_at > cycle
        return STATUS_INIT_DONE | (int(pending) << 1) | (slot << 8) | (parity << 16)

    def uncertain_status(self, cycle):
        if self.swap_at is not None and self.swap_at == cycle:
            return {self.status(cycle), self.status(cycle) | STATUS_SWAP_PENDING}
        return {self.status(cycle)}


def holes(limit=0x1000):
    """Word addresses below limit that name no register."""
    mapped = {reg.address for reg in register_list()}
    return [address for address in range(0, limit, 4) if address not in mapped]


def idle_owner(owner, pool=False):
    """A slot value that names no requester of the build is idle."""
    return owner == SLOT_IDLE or owner >= NUM_REQUESTERS
