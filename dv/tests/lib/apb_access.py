"""APB transfers driven pin by pin, with the cycle of each access phase and PSLVERR kept."""

import random
from dataclasses import dataclass

from cocotb.triggers import FallingEdge, Timer

from .env import CLOCK_NS


@dataclass
class Transfer:
    address: int
    write: bool
    data: int
    strobe: int
    cycle: int
    error: bool


class ApbPins:
    """Transfers are set up at a falling edge, so cycle c is the access
    phase when PENABLE is sampled high at the rising edge that ends c. Read
    data and PSLVERR are taken a quarter cycle before that edge."""

    def __init__(self, env, seed=1):
        self.env = env
        self.rng = random.Random(seed)
        dut = env.dut
        self.psel = dut.apb_psel
        self.penable = dut.apb_penable
        self.pwrite = dut.apb_pwrite
        self.paddr = dut.apb_paddr
        self.pwdata = dut.apb_pwdata
        self.pstrb = dut.apb_pstrb
        self.pprot = dut.apb_pprot
        self.prdata = dut.apb_prdata
        self.pready = dut.apb_pready
        self.pslverr = dut.apb_pslverr
        self.log = []

    def idle(self):
        self.psel.value = 0
        self.penable.value = 0

    async def transfer(self, address, write=False, data=0, strobe=0xF, back_to_back=False):
        """One transfer. With back_to_back set the caller is already at the
        falling edge that starts the setup phase."""
        if not back_to_back:
            await FallingEdge(self.env.clock)
        self.psel.value = 1
        self.penable.value = 0
        self.paddr.value = address
        self.pwrite.value = int(write)
        self.pwdata.value = data if write else self.rng.getrandbits(32)
        self.pstrb.value = strobe if write else 0
        self.pprot.value = self.rng.getrandbits(3)
        await FallingEdge(self.env.clock)
        self.penable.value = 1
        cycle = self.env.cycle
        await Timer(CLOCK_NS // 4, unit="ns")
        if not int(self.pready.value):
            self.env.fail(f"PREADY low in the access phase of {address:#x}")
        error = bool(int(self.pslverr.value))
        value = int(self.prdata.value) if not write else data
        await FallingEdge(self.env.clock)
        self.idle()
        transfer = Transfer(address, write, value, strobe, cycle, error)
        self.log.append(transfer)
        return transfer

    async def read(self, address):
        return await self.transfer(address)

    async def write(self, address, data, strobe=0xF):
        return await self.transfer(address, True, data, strobe)
