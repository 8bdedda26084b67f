"""Clean to physical storage behind queued writes: persist tokens and copies."""

import cocotb
from cocotb.triggers import RisingEdge

from lib.latency import WRITE_QUEUE_WAIT, LatencyChecker
from lib.mem_queue import (
    SLC_SETS, DramWrites, check_bounds, flood_line, no_fill_line, one_way_line, queue_regions,
)
from lib.registers import IRQ_DRAM_WRITE_ERROR, IRQ_STATUS
from lib.steps import cluster_step, expect_equal, final_image, start
from lib.traffic import ClusterTraffic, IoTraffic
from model.encodings import Err, Req, State, tagged_line

OFFSETS = 12
# A clean that enters a queue this full and answers before all of it has its
# B has not waited for the queue. Under the slot budget this traffic keeps
# about five lines queued, and memory_persist_id covers a deeper queue.
BUSY_QUEUE = 4
# Clusters that mostly take lines unique and write them back
WRITERS = {
    State.I: [(Req.READ_UNIQUE, 100)],
    State.SC: [(Req.CLEAN_UNIQUE, 100)],
    State.SD: [(Req.WRITE_BACK_FULL, 100)],
    State.UC: [("store", 100)],
    State.UD: [("store", 20), (Req.WRITE_BACK_FULL, 80)],
    State.UCE: [("store", 100)],
}


async def dirty_in_slc(env, line, value):
    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=value)
    await cluster_step(env, 0, Req.WRITE_BACK_FULL, line)


async def clean_behind_eviction(env, trial, line, value):
    """Cluster 2 reads a line of the same SLC set, which evicts line, and
    cluster 1 cleans line to physical storage trial cycles later. Returns
    the clean, the DRAM writes of line and whether the clean was sent before
    the line's data reached DRAM."""
    other = line + SLC_SETS * (1 + trial % 3)
    env.watch_lines([line, other])
    await dirty_in_slc(env, line, value)
    writes = DramWrites(env, line)
    evicting = env.clusters[2].request(Req.READ_SHARED, other)
    await env.cycles(trial)
    clean = env.clusters[1].request(Req.CLEAN_PHYSICAL, line)
    await evicting.finished.wait()
    await clean.finished.wait()
    env.model.cluster_request(2, Req.READ_SHARED, other)
    logged = writes.writes()
    raced = bool(logged) and clean.issue_cycle < logged[0][0]
    env.clusters[2].silent_evict(other)
    return clean, writes, raced


@cocotb.test()
async def test_mem_persist_behind_victim(dut):
    """The lookup that evicts a dirty SLC line and a clean to physical
    storage of that line, at offsets that put the clean's lookup from before
    the eviction to well after it. Whether the clean copies the line itself
    or queues a token behind the victim, DRAM gets the line exactly once and
    the clean answers after that write's B."""
    env = await start(dut, regions=queue_regions(), seed=311, watchdog=60_000)
    env.dram.late_writes = True
    checker = LatencyChecker(env)
    raced = 0
    for trial in range(OFFSETS):
        line = one_way_line(40 + trial)
        value = tagged_line(0x54, trial, line)
        clean, writes, early = await clean_behind_eviction(env, trial, line, value)
        outcome = env.model.cluster_request(1, Req.CLEAN_PHYSICAL, line)
        expect_equal(env, f"offset {trial}: clean response", (clean.err, clean.state), (outcome.err, State.I))
        expect_equal(env, f"offset {trial}: DRAM writes of {line:#x}",
                     [item[2] == value for item in writes.writes()], [True])
        response = writes.first_response()
        if response is None or clean.end_cycle <= response:
            env.fail(f"offset {trial}: the clean of {line:#x} answered in cycle {clean.end_cycle}, before the "
                     f"B of the line's write ({response})")
        raced += early
    env.log.info(f"{raced} of {OFFSETS} cleans were sent before the evicted line reached DRAM")
    if raced == 0:
        env.fail("no clean was sent while the evicted line was on its way to DRAM")
    checker.check(requesters=(0, 1, 2))
    await final_image(env)


@cocotb.test()
async def test_mem_persist_write_error(dut):
    """As above, but DRAM answers the line's write with SLVERR. The clean
    must answer ErrData with state I, whether it waited on a token behind the
    failed victim or on its own failed copy, and the DRAM write error must be
    raised. DRAM keeps the old data, which is then the line's value."""
    env = await start(dut, regions=queue_regions(), seed=312, watchdog=60_000)
    env.dram.late_writes = True
    for trial in range(0, OFFSETS, 2):
        line = one_way_line(80 + trial)
        value = tagged_line(0x55, trial, line)
        env.dram.write_errors.add(line)
        env.model.write_errors.add(line)
        old = env.dram.line(line)
        clean, writes, _ = await clean_behind_eviction(env, trial, line, value)
        outcome = env.model.cluster_request(1, Req.CLEAN_PHYSICAL, line, write_error=True)
        expect_equal(env, f"offset {trial}: clean response", (clean.err, clean.state), (Err.DATA, State.I))
        expect_equal(env, f"offset {trial}: model response", outcome.err, Err.DATA)
        expect_equal(env, f"offset {trial}: DRAM writes of {line:#x}", len(writes.writes()), 1)
        expect_equal(env, f"offset {trial}: DRAM keeps", env.dram.line(line), old)
        expect_equal(env, f"offset {trial}: DRAM write error raised",
                     await env.regs.read(IRQ_STATUS) & IRQ_DRAM_WRITE_ERROR, IRQ_DRAM_WRITE_ERROR)
        await env.regs.write(IRQ_STATUS, IRQ_DRAM_WRITE_ERROR)
        env.dram.write_errors.discard(line)
        env.model.write_errors.discard(line)

        # Where the clean copied the line itself, the SLC keeps it clean
        # after the failed write. A fill of a third line of the set drops
        # it, and from then on the line is what DRAM kept.
        third = line + SLC_SETS * 4
        await cluster_step(env, 2, Req.READ_SHARED, third)
        env.clusters[2].silent_evict(third)
        env.scoreboard.write("dram", line, old)

        # A token behind a failed write of another line answers OKAY
        other = one_way_line(81 + trial)
        env.dram.write_errors.add(other)
        env.model.write_errors.add(other)
        await dirty_in_slc(env, other, tagged_line(0x56, trial, other))
        await cluster_step(env, 2, Req.READ_SHARED, other + SLC_SETS * 5)
        env.clusters[2].silent_evict(other + SLC_SETS * 5)
        txn, _ = await cluster_step(env, 1, Req.CLEAN_PHYSICAL, line)
        expect_equal(env, f"offset {trial}: clean of a line with nothing queued", txn.err, Err.OKAY)
        await env.wait_until(lambda: not env.dram.responses, 200, "write responses")
        await env.regs.write(IRQ_STATUS, IRQ_DRAM_WRITE_ERROR)
        env.dram.write_errors.discard(other)
        env.model.write_errors.discard(other)
        env.scoreboard.write("dram", other, env.dram.line(other))
    await final_image(env)


@cocotb.test()
async def test_mem_persist_behind_queue(dut):
    """Clusters 0, 2 and 3 write back lines of a region that fills no SLC way
    and the AXI ports write whole lines of another one, with every B late,
    so the write queue stays as full as the slot budget allows. Cluster 1
    cleans lines to physical storage, every other one right after cluster 2
    stored to it, so half the cleans copy a dirty line on the persist write
    ID and half queue a token. A clean waits only for the DRAM writes of its own
    line: it answers within its own bound with Wp while writes queued ahead
    of it are still without B, and when it answers DRAM holds the value that
    cluster 2 stored. Nobody else gets Wp."""
    env = await start(dut, regions=queue_regions(), seed=313, watchdog=120_000)
    env.track_model = False
    env.dram.late_writes = True
    port = dut.u_dut.u_core.u_mem_port
    checker = LatencyChecker(env)
    end = env.cycle + 6000
    writers = [ClusterTraffic(env, cluster, [no_fill_line(1200 + 64 * cluster + index) for index in range(24)],
                              3130 + cluster, workers=2, gap=(0, 2), choices=WRITERS) for cluster in (0, 2, 3)]
    ports = [IoTraffic(env, port_index, [flood_line(64 * port_index + index) for index in range(32)],
                       3140 + port_index, workers=16, write_share=1.0) for port_index in range(4)]
    tasks = [cocotb.start_soon(item.run(end)) for item in writers + ports]
    await env.cycles(300)

    # Queue occupancy when each clean's copy or token enters the queue
    taken = []

    async def watch_persists():
        while env.cycle < end:
            await RisingEdge(dut.clk_i)
            if int(port.take_wr.value) and int(port.wr_persist.value):
                taken.append((env.cycle, int(port.wq_count_q.value)))

    watcher = cocotb.start_soon(watch_persists())
    passed = []
    trial = 0
    while env.cycle < end - 400:
        line = no_fill_line(1100 + trial)
        value = None
        if trial % 2 == 0:
            value = tagged_line(0x31, trial, line)
            await env.clusters[2].run_request(Req.READ_UNIQUE, line, store=value)
        before = len(taken)
        txn = await env.clusters[1].run_request(Req.CLEAN_PHYSICAL, line)
        expect_equal(env, f"clean {trial} error", txn.err, Err.OKAY)
        if len(taken) != before + 1:
            env.fail(f"clean {trial} of {line:#x} left {len(taken) - before} records in the memory port")
        push_cycle, queued = taken[before]
        answered = len([cycle for cycle, _ in env.dram.response_log if push_cycle <= cycle < txn.end_cycle])
        if answered < queued:
            passed.append((queued, answered))
        if value is not None and env.dram.line(line) != value:
            logged = [(cycle, data == value) for cycle, written, data in env.dram.write_log if written == line]
            env.fail(f"clean {trial} of {line:#x} (cycles {txn.issue_cycle} to {txn.end_cycle}) answered before "
                     f"DRAM held the stored value, DRAM writes of the line (cycle, stored value): {logged}")
        trial += 1
        await env.cycles(env.rng.randint(0, 40))
    for task in tasks:
        await task
    await watcher

    check_bounds(env, checker, (0, 1, 2, 3))
    worst = max(row.latency for row in checker.rows()
                if row.requester == 1 and row.latency is not None and row.what.startswith("CLEAN_PHYSICAL"))
    env.log.info(f"queue occupancy when each clean entered the queue: {[item[1] for item in taken]}")
    env.log.info(f"{trial} cleans, {len(passed)} of them answered before the B of every write queued ahead "
                 f"(queued, answered: {passed[:8]}), worst latency {worst} against "
                 f"{checker.bound_of(1, no_fill_line(1100)) + WRITE_QUEUE_WAIT}")
    busy = [item for item in passed if item[0] >= BUSY_QUEUE]
    if len(busy) < 3:
        env.fail(f"only {len(busy)} cleans met a queue of {BUSY_QUEUE} lines or more and passed it, under "
                 "the 3 the test needs")
    await final_image(env, sample=96, rng=env.rng)


@cocotb.test()
async def test_mem_persist_dirty_both(dut):
    """A line dirty in the SLC (an older value) and in cluster 0 (a newer
    one), in a region that fills SLC ways and in one that fills none. The
    clean writes the cluster's data once, and a read right after gets it."""
    env = await start(dut, regions=queue_regions(), seed=314, watchdog=40_000)
    env.dram.late_writes = True
    for trial, line in enumerate([one_way_line(120), one_way_line(121), no_fill_line(1500), no_fill_line(1501)]):
        env.watch_lines([line])
        older = tagged_line(0x57, 2 * trial, line)
        newer = tagged_line(0x57, 2 * trial + 1, line)
        await dirty_in_slc(env, line, older)
        await cluster_step(env, 0, Req.READ_UNIQUE, line, store=newer)
        # In the region with no SLC way the write-back went to DRAM already
        await env.wait_until(lambda: not env.dram.responses and not env.dram.addresses, 200, "writes done")
        writes = DramWrites(env, line)
        clean = env.clusters[1 + trial % 2].request(Req.CLEAN_PHYSICAL, line)
        await env.cycles(trial)
        reader = env.clusters[3].request(Req.READ_SHARED, line)
        await clean.finished.wait()
        await reader.finished.wait()
        persist = env.model.cluster_request(1 + trial % 2, Req.CLEAN_PHYSICAL, line)
        outcome = env.model.cluster_request(3, Req.READ_SHARED, line)
        expect_equal(env, f"trial {trial}: clean error", clean.err, persist.err)
        expect_equal(env, f"trial {trial}: read data is the cluster's", (reader.data == newer, outcome.data == newer),
                     (True, True))
        expect_equal(env, f"trial {trial}: DRAM writes of {line:#x}", [item[2] == newer for item in writes.writes()],
                     [True])
        response = writes.first_response()
        if response is None or clean.end_cycle <= response:
            env.fail(f"trial {trial}: the clean of {line:#x} answered before the B of its copy")
        env.clusters[3].silent_evict(line)
    await final_image(env)
