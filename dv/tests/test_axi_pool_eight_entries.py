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

# Pieces are admitted at least 8 cycles apart, so the reads of eight of them
# span at least 56 cycles and 40-cycle reads overlap six at most. We slow
# the controller to 80 cycles, past its limit, where results must still be
# correct and only the latency bounds lapse.
SLOW_READ = 80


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
    otherwise the lowest free pool entry, and at most one piece is admitted
    per 8-cycle slot. Port 0 writes half of each of lines 0 to 23 with
    one-beat bursts, each piece reading its own line from DRAM, while the
    controller holds every read for 80 cycles. The DRAM pins must then show
    reads of all eight entries of port 0 outstanding in one cycle, and a
    piece in entry 15, which the allocation order gives only while the
    other seven are busy. Afterwards ports 1 to 3 read lines 24 to 26 and
    port 0 writes half of each behind them. Those pieces take the line from
    the read ahead of them, so each chain reads DRAM exactly once, and first
    from the blocker. The data is checked against the model."""
    env = PoolEnv(dut, seed=285, watchdog=200_000, slc_kib=SLC_KIB)
    await env.init(pool_regions() + [REGION])
    drivers = attach(env)
    env.dram.at_limit = True
    env.dram.read_limit = SLOW_READ
    reads = DramReads(env)
    base = line_of(REGION_BASE)

    # Partial one-beat writes on distinct lines
    writes = []
    for index in range(WRITES):
        burst = Burst(address_of(base + index) + 16 * (index % 4), 1, 4, INCR)
        beats = fill_beats(burst, env.seed + index, [HALF_STROBE])
        writes.append((await drivers[PORT].start_write(burst, beats, index % 16), beats))
    await check_finished(env, drivers[PORT], writes, False)
    await env.quiesce()
    spread = list(reads.reads)

    # Same-line chains behind reads of other ports
    chained = range(WRITES, WRITES + len(BLOCKERS))
    blockers = []
    for index, port in zip(chained, BLOCKERS):
        record = await drivers[port].start_read(Burst(address_of(base + index), 4, 4, INCR), port)
        blockers.append((port, record))
    await env.wait_until(lambda: len(reads.reads) >= len(spread) + len(BLOCKERS), 400,
                         "the DRAM reads of the blockers")
    chain_writes = []
    for index in chained:
        burst = Burst(address_of(base + index) + 16 * (index % 4), 1, 4, INCR)
        beats = fill_beats(burst, env.seed + index, [HALF_STROBE])
        chain_writes.append((await drivers[PORT].start_write(burst, beats, index % 16), beats))
    for port, blocker in blockers:
        await check_finished(env, drivers[port], [(blocker, None)], False)
    await check_finished(env, drivers[PORT], chain_writes, False)
    await env.quiesce()
    reads.stop()

    # Distinct lines: one DRAM read each, from the port's own entries
    own = [read for read in spread if base <= read["line"] < base + WRITES]
    strays = sorted({read["ident"] for read in own} - set(PORT_ENTRIES))
    if strays:
        env.fail(f"io{PORT} pieces read DRAM from entries {strays}, which it may not take")
    lines = sorted(read["line"] - base for read in own)
    if lines != list(range(WRITES)):
        env.fail(f"io{PORT} pieces read lines {lines} of its writes, not each of them once")
    most, when = reads.most_at_once(own)
    env.log.info(f"io{PORT}: reads of {most} entries outstanding at DRAM in cycle {when}, entries used "
                 f"{sorted({read['ident'] for read in own})}")
    if not any(read["ident"] == POOL_ENTRIES[-1] for read in own):
        env.fail(f"no io{PORT} piece was admitted into entry {POOL_ENTRIES[-1]}")
    if most != len(PORT_ENTRIES):
        env.fail(f"io{PORT} had reads of at most {most} entries outstanding at once, not {len(PORT_ENTRIES)}")

    # Chains: one DRAM read each, by the blocker
    for index, port in zip(chained, BLOCKERS):
        line_reads = [read for read in reads.reads[len(spread):] if read["line"] == base + index]
        idents = [read["ident"] for read in line_reads]
        if idents != [port]:
            env.fail(f"chain on line {index} read DRAM from entries {idents}, not once from the own entry "
                     f"of io{port}")

    await burst_image(env, [drivers[PORT]], range(base, base + WRITES + len(BLOCKERS)))
