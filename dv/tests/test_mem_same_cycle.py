"""A DRAM read and a DRAM write of one line wanted in the same cycle."""

import cocotb

from lib.mem_queue import SLC_SETS, DramWrites, no_fill_line, one_way_line, queue_regions
from lib.steps import cluster_step, expect_equal, final_image, io_write_step, start
from model.encodings import Err, Req, address_of, tagged_line

OFFSETS = 24
SNOOP_DELAYS = range(1, 20)


@cocotb.test()
async def test_mem_same_cycle_victim(dut):
    """A dirty SLC line is evicted while a second cluster's read of it misses
    the SLC. One trial per cycle of offset between the two requests moves
    the read's DRAM decision across the cycle in which the victim's write
    is first offered. The read must take the victim's data and never
    reach DRAM while the write is there, which the DRAM pin checks watch."""
    env = await start(dut, regions=queue_regions(), seed=331, watchdog=80_000)
    env.dram.late_writes = True
    env.dram.at_limit = True
    evicted = 0
    for trial in range(OFFSETS):
        line = one_way_line(400 + trial)
        other = line + SLC_SETS * (1 + trial % 3)
        env.watch_lines([line, other])
        value = tagged_line(0x59, trial, line)
        await cluster_step(env, 0, Req.READ_UNIQUE, line, store=value)
        await cluster_step(env, 0, Req.WRITE_BACK_FULL, line)

        writes = DramWrites(env, line)
        evicting = env.clusters[2].request(Req.READ_SHARED, other)
        await env.cycles(trial)
        reader = env.clusters[1 + 2 * (trial % 2)].request(Req.READ_SHARED, line)
        await evicting.finished.wait()
        await reader.finished.wait()
        env.model.cluster_request(2, Req.READ_SHARED, other)
        outcome = env.model.cluster_request(1 + 2 * (trial % 2), Req.READ_SHARED, line)
        expect_equal(env, f"offset {trial}: read", (reader.err, reader.data == value, outcome.data == value),
                     (Err.OKAY, True, True))
        await writes.settle()
        expect_equal(env, f"offset {trial}: DRAM writes", [item[2] == value for item in writes.writes()],
                     [True] * len(writes.writes()[:1]))
        evicted += bool(writes.writes())
        env.clusters[1 + 2 * (trial % 2)].silent_evict(line)
        env.clusters[2].silent_evict(other)
    env.log.info(f"{evicted} of {OFFSETS} trials evicted the line, {env.dram.checker.reads_checked} DRAM reads "
                 f"and {env.dram.checker.writes_checked} writes checked against each other")
    if evicted < OFFSETS // 2:
        env.fail(f"only {evicted} of {OFFSETS} trials evicted the line")
    await final_image(env)


@cocotb.test()
async def test_mem_same_cycle_merge(dut):
    """A snoopable partial AXI write of a line that cluster 1 holds dirty, in
    a region that fills no SLC way. The write may read DRAM for its merge
    while it snoops, and the dirty snoop answer then supersedes that read.
    Each trial moves the snoop answer by one cycle, so the merged line is
    queued in every cycle around the AR's issue, with DRAM reads at their
    40-cycle limit. The merged line may go to DRAM over the dropped read,
    and it must carry the cluster's bytes around the AXI ones. Cluster 3
    reads the line right after the B, while the dropped read can still be
    at DRAM, and must get the merged line."""
    env = await start(dut, regions=queue_regions(), seed=332, watchdog=80_000)
    env.dram.at_limit = True
    for trial, delay in enumerate(SNOOP_DELAYS):
        line = no_fill_line(600 + trial)
        env.watch_lines([line])
        value = tagged_line(0x5A, trial, line)
        await cluster_step(env, 1, Req.READ_UNIQUE, line, store=value)

        writes = DramWrites(env, line)
        env.clusters[1].snoop_delay = (delay, delay)
        data = bytes(range(0xB0, 0xB0 + 6))
        await io_write_step(env, trial % 4, address_of(line) + 40, data, snoop=True)
        env.clusters[1].snoop_delay = (1, 14)
        expected = bytearray(value)
        expected[40:46] = data
        expect_equal(env, f"snoop delay {delay}: model line", env.model.poc_line(line), bytes(expected))
        reader = await env.clusters[3].run_request(Req.READ_SHARED, line)
        outcome = env.model.cluster_request(3, Req.READ_SHARED, line)
        expect_equal(env, f"snoop delay {delay}: read after the write",
                     (reader.err, reader.data == bytes(expected), outcome.data == bytes(expected)),
                     (Err.OKAY, True, True))
        env.clusters[3].silent_evict(line)
        await env.wait_until(lambda: writes.first_response() is not None, 300, "B of the merged line")
        expect_equal(env, f"snoop delay {delay}: DRAM writes", [item[2] for item in writes.writes()],
                     [bytes(expected)])
    checker = env.dram.checker
    env.log.info(f"{checker.reads_checked} DRAM reads and {checker.writes_checked} writes checked against each "
                 f"other, {checker.overlaps} writes issued over a dropped read of their line")
    await final_image(env)
