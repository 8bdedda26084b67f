"""Pool build: one AXI port holding all eight of its tracker entries, seen at the DRAM pins."""

from collections import defaultdict, deque

import cocotb
from cocotb.triggers import FallingEdge

from lib.axi_bursts import attach, burst_image, check_finished, fill_beats
from lib.pool_env import PoolEnv, pool_regions
from lib.registers import RegionSetting
from model.axi_burst import INCR, Burst
from model.encodings import address_of, line_of

SLC_KIB = 32
PORT = 0
BLOCKERS = (1, 2, 3)
# AXI port p owns tracker entry p, and entries 9 to 15 are the shared pool
OWN_ENTRY = PORT
POOL_ENTRIES = tuple(range(9, 16))
PORT_ENTRIES = (OWN_ENTRY,) + POOL_ENTRIES

# A best-effort region that never allocates in the SLC, so that every
# partial write and every read of it goes to DRAM
REGION_INDEX = 15
REGION_BASE = 0x0080_0000
REGION = RegionSetting(REGION_INDEX, REGION_BASE, REGION_BASE + 0xFFFF, hosts=0b1111,
                       shareable=False, time_critical=False, way_mask=0)
HALF_STROBE = 0x00FF
WRITES = 24


class DramReads:
    """Every DRAM read from its AR handshake to its last R beat, by ARID,
    sampled at the falling edge."""

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.open = defaultdict(deque)
        self.task = cocotb.start_soon(self.loop())

    def value(self, name):
        return int(getattr(self.env.dut, f"dram_{name}").value)

    async def loop(self):
        while True:
            await FallingEdge(self.env.clock)
            if self.value("arvalid") and self.value("arready"):
                read = {"ident": self.value("arid"), "line": line_of(self.value("araddr")),
                        "start": self.env.cycle, "end": None}
                self.reads.append(read)
                self.open[read["ident"]].append(read)
            if self.value("rvalid") and self.value("rready") and self.value("rlast"):
                self.open[self.value("rid")].popleft()["end"] = self.env.cycle

    def stop(self):
        self.task.cancel()

    def most_at_once(self, reads):
        """The most reads of distinct ARIDs outstanding in one cycle, and that cycle."""
        best, when = 0, None
        for cycle in sorted({read["start"] for read in reads}):
            idents = {read["ident"] for read in reads if read["start"] <= cycle <= read["end"]}
            if len(idents) > best:
                best, when = len(idents), cycle
        return best, when


@cocotb.test()
async def test_axi_pool_eight_entries(dut):
    """A pool port may hold its own tracker entry and the seven pool
    entries. A best-effort piece takes its own entry if it is free and
    otherwise the lowest free pool entry, at most one piece is admitted per
    8-cycle slot, and an entry stays busy at least until the DRAM read it
    issued has returned. A piece that reads DRAM as soon as it is admitted
    is busy for about 50 cycles with DRAM reads of 40, less than the 56
    cycles that seven more admissions take. Here ports 1 to 3 first read
    lines 0 to 2 in their own entries, and port 0 then writes half of each
    of lines 0 to 23 with one-beat bursts. Its first three pieces wait in
    same-line chains behind the blockers and read DRAM only after them, so
    they are still busy when the next five are admitted. The DRAM pins
    then show reads of all eight entries of port 0 outstanding in one
    cycle, and a piece in entry 15, which the allocation order gives only
    while the other seven are busy. The data is checked against the
    model."""
    env = PoolEnv(dut, seed=285, watchdog=200_000, slc_kib=SLC_KIB)
    await env.init(pool_regions() + [REGION])
    drivers = attach(env)
    env.dram.at_limit = True
    reads = DramReads(env)
    base = line_of(REGION_BASE)

    # Blockers in their own entries
    blockers = []
    for index, port in enumerate(BLOCKERS):
        record = await drivers[port].start_read(Burst(address_of(base + index), 4, 4, INCR), port)
        blockers.append((port, record))
    await env.wait_until(lambda: len(reads.reads) >= 2, 200, "the first DRAM reads of the blockers")

    # Partial one-beat writes, the first three behind the blockers
    writes = []
    for index in range(WRITES):
        burst = Burst(address_of(base + index) + 16 * (index % 4), 1, 4, INCR)
        beats = fill_beats(burst, 285 + index, [HALF_STROBE])
        writes.append((await drivers[PORT].start_write(burst, beats, index % 16), beats))
    for port, blocker in blockers:
        await check_finished(env, drivers[port], [(blocker, None)], False)
    await check_finished(env, drivers[PORT], writes, False)
    await env.quiesce()
    reads.stop()

    # The first read of each blocked line is the blocker's
    first = {}
    for read in reads.reads:
        first.setdefault(read["line"], read)
    for index, port in enumerate(BLOCKERS):
        if first[base + index]["ident"] != port:
            env.fail(f"line {index} went to DRAM first from entry {first[base + index]['ident']}, not from "
                     f"the own entry of io{port}")
    blocked = [first[base + index] for index in range(len(BLOCKERS))]
    own = [read for read in reads.reads if base <= read["line"] < base + WRITES and
           not any(read is other for other in blocked)]
    strays = sorted({read["ident"] for read in own} - set(PORT_ENTRIES))
    if strays:
        env.fail(f"io{PORT} pieces read DRAM from entries {strays}, which it may not take")
    lines = sorted(read["line"] - base for read in own)
    if lines != list(range(WRITES)):
        env.fail(f"io{PORT} pieces read lines {lines} of its writes, not each of them once")
    if not any(read["ident"] == POOL_ENTRIES[-1] for read in own):
        env.fail(f"no io{PORT} piece was admitted into entry {POOL_ENTRIES[-1]}")
    most, when = reads.most_at_once(own)
    env.log.info(f"io{PORT}: reads of {most} entries outstanding at DRAM in cycle {when}, entries used "
                 f"{sorted({read['ident'] for read in own})}")
    if most != len(PORT_ENTRIES):
        env.fail(f"io{PORT} had reads of at most {most} entries outstanding at once, not {len(PORT_ENTRIES)}")

    await burst_image(env, [drivers[PORT]], range(base, base + WRITES))
