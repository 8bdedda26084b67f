"""Memory write queue occupancy with write-backs at the slot budget."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from lib.registers import BACK_INVALS, CLUSTERS, IO_PORTS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    final_image, shared_line, start
from lib.traffic import CHOICES, ClusterTraffic, IoTraffic
from model.encodings import Req, State

CYCLES = 10_000
FILTER_SETS = 512
HOT_SETS = 3
LINES_PER_SET = 13
FIRST_INDEX = 1700
IO_LINES = 48

# Largest occupancy of the write queue from its sizing argument: two lines
# for each of the 16 tracker entries and four victim reservations when the
# window opens, two lines for the slot in progress, one for the AW that is
# one line behind, and the 11 lines between their AW and their B when every
# B comes 40 cycles after AWVALID
TRACKER_ENTRIES = 16
VICTIM_LINES = 4
LINES_PER_ADMISSION = 2
LINES_AWAITING_B = 40 // 4 + 1
DERIVED_MAXIMUM = TRACKER_ENTRIES * LINES_PER_ADMISSION + VICTIM_LINES + LINES_PER_ADMISSION + 1 + LINES_AWAITING_B

# Lines enter the clusters only by ReadUnique, and stores keep them dirty,
# so back-invalidations of the hot filter sets take dirty data
HOT_CHOICES = {**CHOICES,
               State.I: [(Req.READ_UNIQUE, 100)],
               State.UC: [("store", 100)],
               State.UD: [("store", 55), (Req.WRITE_BACK_FULL, 45)]}


def regions():
    """Cluster lines may fill SLC way 0 only, so every fill and every
    allocating write-back pushes out the line before it. AXI writes go to a
    region without SLC ways, so each of them is a line for the queue."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS, shareable=True, time_critical=True, way_mask=0x01),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=False, time_critical=False,
                      way_mask=0),
    ]


def hot_lines():
    """Thirteen lines in each of three filter sets, which also share an SLC
    set, so the clusters together hold more lines than a filter set has ways."""
    return [shared_line(FIRST_INDEX + index + FILTER_SETS * way)
            for index in range(HOT_SETS) for way in range(LINES_PER_SET)]


class QueueWatch:
    """Samples the write queue from the hierarchy every cycle."""

    def __init__(self, dut):
        core = dut.u_dut.u_core
        self.clock = dut.clk_i
        self.port = core.u_mem_port
        self.alloc = core.alloc_valid
        self.largest = 0
        self.lines_in = 0
        self.admissions = 0
        self.cycles = 0
        self.armed = 0
        self.running = True

    async def run(self):
        while self.running:
            await RisingEdge(self.clock)
            self.largest = max(self.largest, int(self.port.wq_count_q.value))
            self.lines_in += int(self.port.push_wr.value) + int(self.port.push_victim.value)
            self.admissions += int(self.alloc.value)
            self.cycles += 1
            self.armed += int(self.port.armed_q.value)


@cocotb.test()
async def test_wq_budget_occupancy(dut):
    """Clusters overfill three filter sets and one SLC way per set, so their
    admissions bring dirty SLC victims and dirty back-invalidations, while
    the AXI ports keep 16 whole-line writes each in flight and DRAM answers
    every write at its 40-cycle limit. The largest occupancy of the queue
    must stay within the derived figure."""
    env = await start(dut, regions=regions(), seed=201, watchdog=CYCLES + 40_000)
    env.track_model = False
    env.dram.late_writes = True
    lines = hot_lines()
    env.watch_lines(lines)
    watch = QueueWatch(dut)
    watcher = cocotb.start_soon(watch.run())

    end = env.cycle + CYCLES
    clusters = [ClusterTraffic(env, cluster, lines, 2010 + cluster, workers=2, gap=(0, 1), choices=HOT_CHOICES)
                for cluster in range(4)]
    ports = [IoTraffic(env, port, [best_effort_line(512 + 256 * port + index) for index in range(IO_LINES)],
                       2014 + port, workers=16, write_share=1.0) for port in range(4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters + ports]
    for task in tasks:
        await task
    env.dram.late_writes = False
    watch.running = False
    await watcher

    back_invalidations = await env.regs.read(BACK_INVALS)
    rate = watch.lines_in / max(watch.admissions, 1)
    env.log.info(f"write queue: largest occupancy {watch.largest} against the derived {DERIVED_MAXIMUM}, "
                 f"{watch.lines_in} lines for {watch.admissions} admissions ({rate:.2f} a slot), "
                 f"room checks armed in {watch.armed} of {watch.cycles} cycles, "
                 f"{back_invalidations} back-invalidations, largest DRAM write latency "
                 f"{env.dram.max_write_latency}")
    if watch.admissions < 500 or back_invalidations < 100:
        env.fail("too little traffic to load the queue")
    if env.dram.max_write_latency < 39:
        env.fail(f"DRAM write responses came after at most {env.dram.max_write_latency} cycles")
    # The queue's room assertions hold only while DRAM keeps its rules, so
    # they must have been armed for the run to mean anything
    if watch.armed < watch.cycles * 9 // 10:
        env.fail(f"room checks armed in only {watch.armed} of {watch.cycles} cycles")
    if watch.largest > DERIVED_MAXIMUM:
        env.fail(f"write queue held {watch.largest} lines, more than the derived {DERIVED_MAXIMUM}")

    await final_image(env, sample=96, rng=random.Random(env.seed))
