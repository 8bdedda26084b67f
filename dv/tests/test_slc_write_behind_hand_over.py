"""An SLC write of a line that waits for the write of the entry ahead after its hand-over."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from lib.registers import CLUSTERS, IO_PORTS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, final_image, start
from lib.victim_wait import SLC_WAYS, QueueFlood, dirty_sets, set_line
from model.encodings import MAINT_REQUESTER, Req, address_of, tagged_line

FIRST_SET = 5
FILLS = 6
PHASE_RUN = 4
WRITER_PORTS = (0, 1)
FLOOD_PORTS = (2, 3)
WRITE_SET = FIRST_SET + 4
# DRAM answers writes late, outside its contract, so the write queue stays
# full and a dirty victim waits for room in the victim buffer. Only data,
# progress and the case itself are checked.
WRITE_LIMIT = 400
# Cycles for the clusters' reads to take their victims before the AXI writes
VICTIM_LEAD = 48


def regions():
    """The clusters' region fills the SLC and takes whole-line writes from
    AXI ports 0 and 1. AXI ports 2 and 3 write a region that never
    allocates, so their writes go to the memory write queue. The first region
    is best-effort, because the victim waits of late DRAM writes run past the
    hold terms of a time-critical line."""
    writers = sum(1 << (4 + port) for port in WRITER_PORTS)
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | writers | 1 << MAINT_REQUESTER, shareable=True,
                      time_critical=False),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=False, time_critical=False,
                      way_mask=0),
    ]


class EntryWatch:
    """Counts the cycles in which an entry has settled with an SLC write of
    its line while another entry, which has handed the line over, still owes
    its own write of that line."""

    def __init__(self, dut):
        self.clock = dut.clk_i
        tracker = dut.u_dut.u_core.u_tracker
        self.entries = [tracker.gen_entry[index].u_entry for index in range(16)]
        self.waiting = 0
        self.owed = 0
        self.running = True

    async def run(self):
        while self.running:
            await RisingEdge(self.clock)
            handed = {}
            owing = []
            for index, entry in enumerate(self.entries):
                if int(entry.phase_q.value) != PHASE_RUN or not int(entry.write_need.value):
                    continue
                line = int(entry.line_q.value)
                if int(entry.own_claim_q.value) and not int(entry.hold_q.value):
                    handed.setdefault(line, set()).add(index)
                if int(entry.write_slc.value) and not int(entry.sv_claim.value):
                    owing.append((index, entry, line))
            for index, entry, line in owing:
                self.owed += 1
                if not int(entry.clear_i.value) and handed.get(line, set()) - {index}:
                    self.waiting += 1


@cocotb.test()
async def test_slc_write_behind_hand_over(dut):
    """The clusters make every way of five SLC sets dirty. DRAM then answers
    writes late while AXI ports 2 and 3 keep the write queue full. Each round
    the four clusters take a new line of their sets unique, whose dirty
    victims fill the victim buffer. AXI port 0 then writes a new line of the
    fifth set whole, and its victim read waits, and AXI port 1 writes the
    same line as soon as the first write is answered. The first write has
    handed the line over with its SLC write still owed behind the victim
    read, so the second settles first and must wait for it. Memory must end
    up with the newest data."""
    env = await start(dut, regions=regions(), seed=601, watchdog=120_000)
    env.track_model = False

    # Dirty sets, then a full write queue
    owners = {cluster: [FIRST_SET + cluster] for cluster in range(4)}
    owners[0].append(WRITE_SET)
    await dirty_sets(env, owners, 0x60)
    flood = QueueFlood(env, FLOOD_PORTS, 6010, WRITE_LIMIT)
    await flood.start()

    # Victims, then two whole-line writes of one line
    watch = EntryWatch(dut)
    watcher = cocotb.start_soon(watch.run())
    for index in range(SLC_WAYS, SLC_WAYS + FILLS):
        reads = [env.clusters[cluster].request(Req.READ_UNIQUE, set_line(FIRST_SET + cluster, index),
                                               store=tagged_line(0x61 + cluster, index,
                                                                 set_line(FIRST_SET + cluster, index)))
                 for cluster in range(4)]
        await ClockCycles(env.clock, VICTIM_LEAD)
        line = set_line(WRITE_SET, index)
        await env.ports[WRITER_PORTS[0]].write(address_of(line), tagged_line(0x6E, index, line))
        await env.ports[WRITER_PORTS[1]].write(address_of(line), tagged_line(0x6F, index, line))
        for read in reads:
            await read.finished.wait()
    watch.running = False
    await watcher

    await flood.stop()

    env.log.info(f"an SLC write waited for the write ahead in {watch.waiting} of {watch.owed} cycles with "
                 f"a write owed, largest DRAM write latency {env.dram.max_write_latency}")
    if watch.waiting == 0:
        env.fail("no AXI write settled while the write ahead of it still owed its SLC write")
    await env.quiesce(limit=20_000)
    await final_image(env, lines=[set_line(slc_set, index) for slc_set in range(FIRST_SET, WRITE_SET + 1)
                                  for index in range(SLC_WAYS + FILLS)])
