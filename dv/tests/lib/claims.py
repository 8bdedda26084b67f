"""Own claims of the tracker entries, followed through the hierarchy."""

from cocotb.triggers import RisingEdge

ENTRIES = 16


class ClaimWatch:
    """Follows the own claims of the tracker entries through the hierarchy.
    An entry admitted on a line that other entries claim remembers them for
    as long as their claims last. A new claim of that entry while one of
    them still claims is a reuse behind a live claim."""

    def __init__(self, dut):
        self.clock = dut.clk_i
        tracker = dut.u_dut.u_core.u_tracker
        self.entries = [tracker.gen_entry[index].u_entry for index in range(ENTRIES)]
        self.claim = [0] * ENTRIES
        self.line = [0] * ENTRIES
        self.ahead = [set() for _ in range(ENTRIES)]
        self.took = [False] * ENTRIES
        self.admissions = []
        self.reuses = []
        self.cycle = 0
        self.running = True

    async def run(self):
        while self.running:
            await RisingEdge(self.clock)
            self.cycle += 1
            claim = [int(entry.own_claim_q.value) for entry in self.entries]
            line = [int(entry.line_q.value) for entry in self.entries]
            captured = [int(entry.pass_capture_q.value) for entry in self.entries]
            for ended in [index for index in range(ENTRIES) if self.claim[index] and not claim[index]]:
                for waits in self.ahead:
                    waits.discard(ended)
            for index in range(ENTRIES):
                if captured[index] and self.ahead[index]:
                    self.took[index] = True
                if claim[index] and not self.claim[index]:
                    if self.ahead[index]:
                        self.reuses.append((self.cycle, index, sorted(self.ahead[index]), self.line[index],
                                            line[index], self.took[index]))
                    self.ahead[index] = {other for other in range(ENTRIES)
                                         if other != index and self.claim[other] and claim[other]
                                         and line[other] == line[index]}
                    self.took[index] = False
                    if self.ahead[index]:
                        self.admissions.append((self.cycle, index, sorted(self.ahead[index]), line[index]))
            self.claim = claim
            self.line = line
