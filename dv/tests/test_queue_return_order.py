"""Order of reads waiting together for the write queue's return path."""

import cocotb
from cocotb.triggers import RisingEdge, Timer

from lib.registers import ALL_REQUESTERS, RegionSetting
from lib.steps import SHARED_BASE, SHARED_LIMIT, expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, Snp, State, tagged_line

OWNER = 1
OLDER_READER = 2
YOUNGER_READER = 0
HOLDER = 3
# ARREADY stays low from the holder's read until the queue has answered both
# readers, which takes a few hundred cycles
HOLD = 3000
ENTRY_BITS = 4
STATE_BITS = 3
READ_SERVE = 4
NUM_ENTRIES = 16


def regions():
    """Region 0 is time critical and fills no SLC way, so the owner's
    write-back goes to the write queue and the readers' lines are never in
    the SLC."""
    return [RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                          way_mask=0)]


class ReturnPath:
    """Grants of the return path and the entries waiting for it, sampled in
    every cycle inside the memory port."""

    def __init__(self, env):
        self.env = env
        self.reads = env.dut.u_dut.u_core.u_mem_port.u_reads
        self.grants = []
        self.waiting = []
        self.running = True
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        reads = self.reads
        while self.running:
            await RisingEdge(self.env.clock)
            await Timer(1, unit="ns")
            if not int(self.env.dut.rst_ni.value):
                continue
            states = int(reads.state_q.value)
            waiting = [entry for entry in range(NUM_ENTRIES)
                       if (states >> (STATE_BITS * entry)) & ((1 << STATE_BITS) - 1) == READ_SERVE]
            if waiting:
                self.waiting.append((self.env.cycle, waiting))
            if int(reads.serve_valid_o.value) and int(reads.serve_ready_i.value):
                self.grants.append((self.env.cycle, int(reads.serve_entry_o.value)))


@cocotb.test()
async def test_queue_return_order(dut):
    """Cluster 1 holds line L dirty. While DRAM holds ARREADY low behind an
    unrelated read, cluster 2 and then cluster 0 read L with ReadShared.
    Both get cluster 1's data from the snoop, and their DRAM reads stay
    unoffered. Cluster 1 then writes L back, the line enters the write
    queue and answers both reads in the same cycle. Cluster 0's younger
    read sits in the lower tracker entry, and the older one, cluster 2's,
    must still get the return path first."""
    env = await start(dut, regions=regions(), seed=731, watchdog=20_000)
    env.track_model = False
    for agent in env.clusters:
        agent.snoop_delay = (1, 1)
        agent.compack_delay = (1, 1)
    line, unrelated = shared_line(2400), shared_line(2401)
    env.watch_lines([line, unrelated])
    value = tagged_line(0x40 + OWNER, 1, line)
    owner = env.clusters[OWNER]
    txn = await owner.make_unique(line, store=value)
    expect_equal(env, "owner takes the line", (txn.err, owner.state(line)), (Err.OKAY, State.UD))

    path = ReturnPath(env)
    env.dram.hold_reads_until = env.cycle + HOLD
    held = env.clusters[HOLDER].request(Req.READ_SHARED, unrelated)
    await env.cycles(40)

    # Two reads of L, each answered by the owner's snoop data
    mark = env.cycle
    older = await env.clusters[OLDER_READER].run_request(Req.READ_SHARED, line)
    younger = await env.clusters[YOUNGER_READER].run_request(Req.READ_SHARED, line)
    for name, read in (("older", older), ("younger", younger)):
        expect_equal(env, f"{name} ReadShared", (read.err, read.state, read.data == value), (Err.OKAY, State.SC, True))
    rounds = [(cluster, snoop) for cluster, snoop in env.snoops_between(mark, line=line)]
    expect_equal(env, "snoops of the two reads", [(cluster, Snp(snoop.opcode)) for cluster, snoop in rounds],
                 [(OWNER, Snp.SHARED), (OWNER, Snp.SHARED)])
    older_entry, younger_entry = (snoop.snoop_id >> 1 for _, snoop in rounds)
    if younger_entry >= older_entry:
        env.fail(f"the younger read is in entry {younger_entry}, not below the older one in {older_entry}, so "
                 "the case does not tell age from entry order")
    if path.grants:
        env.fail(f"the return path served {path.grants} before the write-back")

    # The write-back puts L in the queue, which answers both unoffered reads
    back = await owner.write_back(line)
    expect_equal(env, "write-back", back.err, Err.OKAY)
    await env.wait_until(lambda: len(path.grants) >= 2, 200, "queue returns of both reads")
    env.dram.hold_reads_until = env.cycle
    await held.finished.wait()
    expect_equal(env, "held read", held.err, Err.OKAY)
    path.running = False
    await path.task

    both = [(cycle, waiting) for cycle, waiting in path.waiting
            if older_entry in waiting and younger_entry in waiting]
    env.log.info(f"entries: older {older_entry}, younger {younger_entry}; return path grants {path.grants}; "
                 f"cycles with both waiting {[cycle for cycle, _ in both]}")
    if not both:
        env.fail("the two reads never waited for the return path together")
    served = [entry for _, entry in path.grants if entry in (older_entry, younger_entry)]
    expect_equal(env, "return path order", served, [older_entry, younger_entry])
    issued = [item for item in env.dram.ar_log if item[2] == line]
    expect_equal(env, "DRAM reads of the queued line", issued, [])
    await final_image(env)
