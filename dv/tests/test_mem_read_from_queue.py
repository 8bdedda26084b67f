"""Reads of lines whose newest data waits in the memory write queue."""

import cocotb

from lib.bounds import term_figures
from lib.latency import PIN_DELAY, LatencyChecker
from lib.mem_queue import (
    FILTER_SETS, SLC_SETS, DramWrites, check_bounds, flood_line, no_fill_line, one_way_line, queue_regions,
)
from lib.steps import cluster_step, expect_equal, final_image, io_write_step, start
from lib.traffic import IoTraffic
from model.encodings import Err, Req, address_of, tagged_line

TRIALS = 8
# From release to the lookup of a read, with a few entries ahead of it in
# the lookup arbitration
LOOKUP_SLACK = 16


class QueueReads:
    """Every read of a trial against the write of its line. The data comes
    from the model, and the read ends within S after its admission plus the
    hold of the line's predecessor. A read looked up before the write's B
    must not go to DRAM, because the line is still queued then. Half of the
    reads at least must end before that B, which shows that the test met
    the queued write."""

    def __init__(self, env, checker, what, hold=None):
        self.env = env
        self.checker = checker
        self.what = what
        self.hold = hold
        self.queued = 0
        self.total = 0
        self.dram_reads = {}

    def sending(self, line):
        self.dram_reads[line] = self.env.dram.reads_by_line.get(line, 0)

    def admitted(self, cluster, txn):
        pins = self.checker.clusters[cluster]
        return pins.admitted(pins.requests.index(txn))

    def check(self, trial, cluster, txn, writes, expected):
        env = self.env
        line = txn.line
        what = f"{self.what}, trial {trial}"
        expect_equal(env, f"{what}: read error", txn.err, Err.OKAY)
        expect_equal(env, f"{what}: read data", txn.data == expected, True)
        admitted = self.admitted(cluster, txn)
        self.total += 1
        if admitted is None:
            env.fail(f"{what}: admission of the read of {line:#x} not seen")
        _, region = env.model.region_for(line)
        terms = term_figures(cluster, region, env.model.regions, write_data=False)
        hold = self.hold(terms) if self.hold else 0
        if txn.end_cycle - PIN_DELAY - admitted > hold + terms.service:
            env.fail(f"{what}: read of {line:#x} took {txn.end_cycle - PIN_DELAY - admitted} cycles from "
                     f"admission, over {hold} for the line's predecessor and S = {terms.service}")
        if not writes.writes():
            env.log.info(f"{what}: {line:#x} was not written, its fill found the way pinned")
            return
        response = writes.first_response()
        if response is None:
            env.fail(f"{what}: no B for the write of {line:#x}")
        went = env.dram.reads_by_line.get(line, 0) - self.dram_reads[line]
        env.log.info(f"{what}: read of {line:#x} sent {txn.issue_cycle}, admitted {admitted}, ended "
                     f"{txn.end_cycle}, {went} DRAM reads, DRAM write {writes.writes()[0][0]}, B {response}")
        if went and admitted + hold + LOOKUP_SLACK < response:
            env.fail(f"{what}: read of {line:#x} admitted in cycle {admitted} went to DRAM, while its "
                     f"write was queued until cycle {response}")
        if txn.end_cycle < response:
            self.queued += 1

    def finish(self):
        self.env.log.info(f"{self.what}: {self.queued} of {self.total} reads ended while the write was queued")
        if self.queued < self.total // 2:
            self.env.fail(f"{self.what}: only {self.queued} of {self.total} reads met a queued write")


async def setup(dut, seed):
    env = await start(dut, regions=queue_regions(), seed=seed, watchdog=80_000)
    env.dram.late_writes = True
    checker = LatencyChecker(env)
    return env, checker


def flood(env, ports, seed, until):
    """Full-line writes of the AXI ports, which keep the write queue and the
    DRAM write channel busy."""
    traffic = [IoTraffic(env, port, [flood_line(64 * port + index) for index in range(32)], seed + port,
                         workers=16, write_share=1.0) for port in ports]
    return [cocotb.start_soon(item.run(until)) for item in traffic]


async def wind_down(env, tasks, checker, requesters):
    for task in tasks:
        await task
    check_bounds(env, checker, requesters)
    await final_image(env)


@cocotb.test()
async def test_mem_read_slc_victim(dut):
    """A line dirty in the SLC alone is evicted by a read of another line of
    its set, and a second cluster reads it a few cycles later, while its
    victim is in the read stages, the victim buffer or the queue."""
    env, checker = await setup(dut, 301)
    reads = QueueReads(env, checker, "SLC victim")
    tasks = flood(env, (2, 3), 3010, env.cycle + TRIALS * 900)
    for trial in range(TRIALS):
        line = one_way_line(trial)
        other = line + SLC_SETS * (1 + trial % 3)
        env.watch_lines([line, other])
        value = tagged_line(0x50, trial, line)
        await cluster_step(env, 0, Req.READ_UNIQUE, line, store=value)
        await cluster_step(env, 0, Req.WRITE_BACK_FULL, line)

        writes = DramWrites(env, line)
        evicting = env.clusters[2].request(Req.READ_SHARED, other)
        await env.cycles(1 + 3 * trial)
        reads.sending(line)
        reader = env.clusters[1].request(Req.READ_SHARED, line)
        await evicting.finished.wait()
        await reader.finished.wait()
        env.model.cluster_request(2, Req.READ_SHARED, other)
        outcome = env.model.cluster_request(1, Req.READ_SHARED, line)
        expect_equal(env, f"trial {trial}: model data", outcome.data == value, True)
        await writes.settle()
        reads.check(trial, 1, reader, writes, value)
        env.clusters[1].silent_evict(line)
        env.clusters[2].silent_evict(other)
    reads.finish()
    await wind_down(env, tasks, checker, (0, 1, 2))


@cocotb.test()
async def test_mem_read_back_invalidation(dut):
    """Cluster 0 holds eight dirty lines of one filter set in a region that
    fills no SLC way. A MakeUnique of a ninth line by cluster 1
    back-invalidates one of them, whose data goes to the write queue, and
    cluster 2 reads that line as soon as the back-invalidation snoop shows
    which one it is."""
    env, checker = await setup(dut, 302)
    reads = QueueReads(env, checker, "back-invalidated dirty line", hold=lambda terms: terms.back_invalidation)
    tasks = flood(env, (2, 3), 3020, env.cycle + 4 * 3000)
    for trial in range(4):
        lines = [no_fill_line(16 * trial + FILTER_SETS * index) for index in range(9)]
        env.watch_lines(lines)
        for index, line in enumerate(lines[:8]):
            await cluster_step(env, 0, Req.READ_UNIQUE, line, store=tagged_line(0x51, 8 * trial + index, line))

        victims = []
        writes = {line: DramWrites(env, line) for line in lines[:8]}
        readers = []

        def on_snoop(cluster, snoop):
            if snoop.snoop_id & 1 and snoop.line in writes and not victims:
                victims.append(snoop.line)
                reads.sending(snoop.line)
                readers.append(env.clusters[2].request(Req.READ_SHARED, snoop.line))

        env.snoop_listeners.append(on_snoop)
        claim = await env.clusters[1].run_request(Req.MAKE_UNIQUE, lines[8])
        env.snoop_listeners.remove(on_snoop)
        if not victims:
            env.fail(f"trial {trial}: the MakeUnique of {lines[8]:#x} back-invalidated nothing")
        outcome = env.model.cluster_request(1, Req.MAKE_UNIQUE, lines[8])
        expect_equal(env, f"trial {trial}: MakeUnique error", claim.err, outcome.err)
        victim = victims[0]
        expect_equal(env, f"trial {trial}: back-invalidated line", victim, outcome.back_invalidation[0])
        await readers[0].finished.wait()
        expected = env.model.cluster_request(2, Req.READ_SHARED, victim).data
        await env.wait_until(lambda: writes[victim].first_response() is not None, 400, "B of the victim")
        reads.check(trial, 2, readers[0], writes[victim], expected)
        env.clusters[2].silent_evict(victim)
    reads.finish()
    await wind_down(env, tasks, checker, (0, 1, 2))


@cocotb.test()
async def test_mem_read_partial_write(dut):
    """An AXI port writes a few bytes of a line that no SLC way holds. The
    piece reads the line from DRAM, merges its bytes and queues the whole
    line. A cluster reads the line right after the B."""
    env, checker = await setup(dut, 303)
    reads = QueueReads(env, checker, "merged partial write")
    tasks = flood(env, (2, 3), 3030, env.cycle + TRIALS * 700)
    for trial in range(TRIALS):
        line = no_fill_line(700 + trial)
        env.watch_lines([line])
        offset = 4 * trial + 1
        data = bytes(range(0x60 + trial, 0x60 + trial + 3 + trial))
        dram_reads = env.dram.reads_by_line.get(line, 0)
        writes = DramWrites(env, line)
        await io_write_step(env, trial % 2, address_of(line) + offset, data, snoop=bool(trial % 4 < 2))
        expected = env.model.poc_line(line)
        if env.dram.reads_by_line.get(line, 0) != dram_reads + 1:
            env.fail(f"trial {trial}: the partial write of {line:#x} read DRAM "
                     f"{env.dram.reads_by_line.get(line, 0) - dram_reads} times, not once")
        reads.sending(line)
        reader = await env.clusters[trial % 4 // 2 + 2].run_request(Req.READ_SHARED, line)
        outcome = env.model.cluster_request(trial % 4 // 2 + 2, Req.READ_SHARED, line)
        expect_equal(env, f"trial {trial}: model data", outcome.data, expected)
        await env.wait_until(lambda: writes.first_response() is not None, 400, "B of the merged line")
        logged = writes.writes()
        expect_equal(env, f"trial {trial}: DRAM writes of the merged line", [item[2] for item in logged], [expected])
        reads.check(trial, trial % 4 // 2 + 2, reader, writes, expected)
        env.clusters[trial % 4 // 2 + 2].silent_evict(line)
    reads.finish()
    await wind_down(env, tasks, checker, (2, 3))


@cocotb.test()
async def test_mem_read_persist_copy(dut):
    """Cluster 0 holds a line dirty and cluster 1 cleans it to physical
    storage. The snoop data goes to the write queue (the region fills no
    way), and cluster 2 reads the line once the clean has been admitted."""
    env, checker = await setup(dut, 304)
    reads = QueueReads(env, checker, "clean to physical storage copy", hold=lambda terms: terms.hold)
    tasks = flood(env, (2, 3), 3040, env.cycle + TRIALS * 900)
    for trial in range(TRIALS):
        line = no_fill_line(900 + trial)
        env.watch_lines([line])
        value = tagged_line(0x53, trial, line)
        await cluster_step(env, 0, Req.READ_UNIQUE, line, store=value)

        writes = DramWrites(env, line)
        clean = env.clusters[1].request(Req.CLEAN_PHYSICAL, line)
        await env.wait_until(lambda: clean.issue_cycle is not None, 100, "clean sent")
        pins = checker.clusters[1]
        index = pins.requests.index(clean)
        await env.wait_until(lambda: pins.admitted(index) is not None, 300, "clean admitted")
        await env.cycles(trial % 4)
        reads.sending(line)
        reader = env.clusters[2].request(Req.READ_SHARED, line)
        await clean.finished.wait()
        await reader.finished.wait()
        persist = env.model.cluster_request(1, Req.CLEAN_PHYSICAL, line)
        outcome = env.model.cluster_request(2, Req.READ_SHARED, line)
        expect_equal(env, f"trial {trial}: clean error", clean.err, persist.err)
        expect_equal(env, f"trial {trial}: model data", outcome.data == value, True)
        expect_equal(env, f"trial {trial}: DRAM writes of the copy", [item[2] == value for item in writes.writes()],
                     [True])
        response = writes.first_response()
        if response is None or clean.end_cycle <= response:
            env.fail(f"trial {trial}: the clean of {line:#x} answered in cycle {clean.end_cycle}, "
                     f"before the B of its copy ({response})")
        reads.check(trial, 2, reader, writes, value)
        env.clusters[2].silent_evict(line)
    reads.finish()
    await wind_down(env, tasks, checker, (0, 1, 2))
