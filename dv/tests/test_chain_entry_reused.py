"""An entry that took a passed line is admitted again while the entry ahead still claims that line."""

import cocotb
from cocotb.triggers import ClockCycles

from lib.claims import ClaimWatch
from lib.registers import CLUSTERS, IO_PORTS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    expect_equal, final_image, start
from lib.victim_wait import IO_LINES, SLC_WAYS, QueueFlood, dirty_sets, set_line
from model.encodings import LINE_BYTES, MAINT_REQUESTER, Req, address_of, tagged_line

FIRST_SET = 5
SETS_PER_CLUSTER = 2
WRITE_SET = FIRST_SET + 4 * SETS_PER_CLUSTER
ROUNDS = 6
WRITER = 0
READER = 1
FLOOD_PORTS = (2, 3)
# Reads of the reader on lines without any claim, right after its read of L
FOLLOW_READS = 6
FOLLOW_BASE = 256 * READER
# DRAM answers writes late, outside its contract, so the write queue stays
# full and every dirty SLC victim waits for room in the victim buffer. Only
# data, progress and the case itself are checked.
WRITE_LIMIT = 400
# Cycles for the clusters' reads to take their victims before the AXI write
VICTIM_LEAD = 48


def regions():
    """The first region fills the SLC and takes the writer's whole-line
    writes and the reader's reads. The second never allocates, so the
    flooding ports' writes go to the memory write queue, and the reader's
    other reads find no claim on their lines. Both are best-effort, because
    late DRAM writes break the hold terms of a time-critical line."""
    ports = (1 << (4 + WRITER)) | (1 << (4 + READER))
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | ports | 1 << MAINT_REQUESTER, shareable=True,
                      time_critical=False),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=False, time_critical=False,
                      way_mask=0),
    ]


def cluster_sets(cluster):
    return [FIRST_SET + SETS_PER_CLUSTER * cluster + offset for offset in range(SETS_PER_CLUSTER)]


@cocotb.test()
async def test_chain_entry_reused(dut):
    """The clusters make every way of nine SLC sets dirty. DRAM then answers
    writes late while AXI ports 2 and 3 keep the write queue full. Each round
    every cluster takes a new line of each of its two sets unique, and the
    eight dirty victims fill the victim buffer. AXI port 0 then writes a new
    line L of the ninth set whole, so its SLC write waits behind its victim
    read, and AXI port 1 reads L as soon as the write holds L. The read
    takes L from the write, answers and retires while the write still claims
    L, and port 1 goes on reading lines that nobody claims, in the same
    tracker entry. Every read is checked by the scoreboard, a read of L that
    went behind the write must return its data, and memory must end up with
    the newest data."""
    env = await start(dut, regions=regions(), seed=691, watchdog=120_000)
    env.track_model = False

    # Dirty sets, then a full write queue
    owners = {cluster: cluster_sets(cluster) for cluster in range(4)}
    owners[0].append(WRITE_SET)
    await dirty_sets(env, owners, 0x50)
    flood = QueueFlood(env, FLOOD_PORTS, 6910, WRITE_LIMIT)
    await flood.start()

    # Rounds: victims, the write of L, the read of L right behind it, then
    # reads of unclaimed lines from the reader
    watch = ClaimWatch(dut)
    watcher = cocotb.start_soon(watch.run())
    follow = 0
    behind = 0
    for index in range(SLC_WAYS, SLC_WAYS + ROUNDS):
        reads = [env.clusters[cluster].request(Req.READ_UNIQUE, set_line(slc_set, index),
                                               store=tagged_line(0x51 + cluster, index, set_line(slc_set, index)))
                 for cluster in range(4) for slc_set in cluster_sets(cluster)]
        await ClockCycles(env.clock, VICTIM_LEAD)
        line = set_line(WRITE_SET, index)
        write = cocotb.start_soon(env.ports[WRITER].write(address_of(line), tagged_line(0x5E, index, line)))

        def writer_claims():
            return any(int(entry.own_claim_q.value) and int(entry.line_q.value) == line for entry in watch.entries)
        await env.wait_until(writer_claims, 400, f"write of {line:#x} admitted")
        result = await env.ports[READER].read(address_of(line), LINE_BYTES)
        if result.resp != 0:
            env.fail(f"round {index}: read of {line:#x} answered {int(result.resp)}")
        read_data = result.data
        for _ in range(FOLLOW_READS):
            other = best_effort_line(FOLLOW_BASE + follow % IO_LINES)
            follow += 1
            result = await env.ports[READER].read(address_of(other), LINE_BYTES)
            if result.resp != 0:
                env.fail(f"round {index}: read of {other:#x} answered {int(result.resp)}")
        await write
        if any(admitted == line for _, _, _, admitted in watch.admissions):
            behind += 1
            expect_equal(env, f"round {index}: read of {line:#x} behind the write", read_data,
                         env.scoreboard.current(line))
        for read in reads:
            await read.finished.wait()
    watch.running = False
    await watcher

    await flood.stop()

    taken = [reuse for reuse in watch.reuses if reuse[5]]
    env.log.info(f"{behind} of {ROUNDS} reads of L behind the write, {len(watch.admissions)} admissions behind a "
                 f"live claim, {len(watch.reuses)} admissions of an "
                 f"entry whose last transaction still waited for a live claim, {len(taken)} of them after "
                 f"taking a passed line (cycle, entry, entries ahead, old line, new line): "
                 f"{[(cycle, entry, ahead, hex(old), hex(new)) for cycle, entry, ahead, old, new, _ in taken]}, "
                 f"largest DRAM write latency {env.dram.max_write_latency}")
    if not taken:
        env.fail("no entry that took a passed line was admitted again while the entry ahead still claimed it")
    await env.quiesce(limit=20_000)
    await final_image(env, lines=[set_line(slc_set, index) for slc_set in range(FIRST_SET, WRITE_SET + 1)
                                  for index in range(SLC_WAYS + ROUNDS)]
                      + [best_effort_line(FOLLOW_BASE + index) for index in range(IO_LINES)])
