"""Reads of a line that the tracker starts, seen inside the home.

A read that the memory write queue answers never reaches the DRAM pins, so
the line-passing tests also count what the tracker asks for: DRAM reads at
the memory port and SLC reads into an entry."""

from cocotb.triggers import RisingEdge, Timer

LINE_BITS = 34
WAY_BITS = 3
LINE_DATA_BITS = 512
STRB_BITS = 64
SLC_READ_TO_ENTRY = 0


class LineReads:
    def __init__(self, env):
        self.env = env
        core = env.dut.u_dut.u_core
        self.mem_valid = core.mem_rd_valid
        self.mem_read = core.mem_rd
        self.slc_valid = core.slc_req_valid
        self.slc_ready = core.slc_req_ready
        self.slc_req = core.slc_req
        self.memory = {}
        self.slc = {}

    async def run(self):
        clock = self.env.clock
        while True:
            await RisingEdge(clock)
            await Timer(1, unit="ns")
            if not int(self.env.dut.rst_ni.value):
                continue
            if int(self.mem_valid.value):
                line = (int(self.mem_read.value) >> 1) & ((1 << LINE_BITS) - 1)
                self.memory[line] = self.memory.get(line, 0) + 1
            if int(self.slc_valid.value) and int(self.slc_ready.value):
                request = int(self.slc_req.value)
                line_shift = STRB_BITS + LINE_DATA_BITS + WAY_BITS
                access = request >> (line_shift + LINE_BITS + 4)
                if access == SLC_READ_TO_ENTRY:
                    line = (request >> line_shift) & ((1 << LINE_BITS) - 1)
                    self.slc[line] = self.slc.get(line, 0) + 1

    def reads(self, line):
        """DRAM and SLC reads of line asked for so far."""
        return self.memory.get(line, 0) + self.slc.get(line, 0)
