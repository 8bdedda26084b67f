"""A DRAM read still outstanding when a newer write of its line reaches the home."""

import cocotb

from lib.registers import ALL_REQUESTERS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    expect_equal, final_image, shared_line, start
from model.encodings import LINE_BYTES, Err, Req, Snp, State, address_of, tagged_line

IO_PORT = 0
READ_LIMIT = 40


def regions():
    """Region 0 fills no SLC way, so a write of its lines goes to DRAM
    through the write queue. Region 1 allocates in the SLC."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True, way_mask=0),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True),
    ]


class DramWatch:
    """AR handshakes, last R beats and applied writes of every line at the
    DRAM pins, in the cycle numbering of the agents."""

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.ends = []
        dram = env.dram
        accept, finish = dram.accept_read, dram.finish_read

        def accept_read(cycle, ident, address):
            accept(cycle, ident, address)
            self.reads.append((cycle, address // LINE_BYTES))

        def finish_read(read, cycle):
            finish(read, cycle)
            self.ends.append((cycle, read.line))

        dram.accept_read = accept_read
        dram.finish_read = finish_read

    def reads_of(self, line, since):
        return [cycle for cycle, read in self.reads if read == line and cycle >= since]

    def ends_of(self, line, since):
        return [cycle for cycle, read in self.ends if read == line and cycle >= since]

    def writes_of(self, line, since):
        return [cycle for cycle, written, _ in self.env.dram.write_log if written == line and cycle >= since]


async def wait_admitted(env, agent, txn, credits_before):
    """The request credit comes back when the request leaves the admission
    queue, which is its admission."""
    await env.wait_until(lambda: txn.issue_cycle is not None and agent.request_credits >= credits_before, 200,
                         "admission of the request")
    return env.cycle


async def later_reads(env, line, newest, what):
    """Every later read of the line, by clusters and by AXI, returns the
    newest data."""
    for cluster in (2, 3, 0):
        txn = await env.clusters[cluster].run_request(Req.READ_SHARED, line)
        expect_equal(env, f"{what}: cluster {cluster} ReadShared error", txn.err, Err.OKAY)
        expect_equal(env, f"{what}: cluster {cluster} ReadShared data is the newer write", txn.data == newest, True)
    for snoop in (True, False):
        result = await env.ports[1].read(address_of(line), LINE_BYTES, snoop=snoop)
        expect_equal(env, f"{what}: AXI read (snoopable {snoop}) data is the newer write",
                     (int(result.resp), bytes(result.data) == newest), (0, True))


async def read_meets_io_write(env, watch, line, with_slc):
    """Cluster 1 took the line with MakeUnique, so it is in no SLC way, and
    holds it UD. Cluster 0's ReadShared then snoops it and reads DRAM beside
    the snoop. DRAM returns that read at its 40-cycle
    limit. The owner answers at once, so the ReadShared hands the line on
    while its DRAM read is still out, and the full-line IO write admitted
    right behind it writes the newer line before the read returns."""
    what = f"ReadShared, then IO write of {line:#x}" + (" in the SLC" if with_slc else " to DRAM")
    v1 = tagged_line(0x21, 1, line)
    v2 = tagged_line(0x40, 2, line)
    txn = await env.clusters[1].make_unique(line, store=v1)
    expect_equal(env, f"{what}: setup", (txn.err, env.clusters[1].state(line)), (Err.OKAY, State.UD))

    env.dram.exact_lines.add(line)
    reader = env.clusters[0]
    mark = env.cycle
    overlaps = env.dram.checker.overlaps
    credits = reader.request_credits
    read = reader.request(Req.READ_SHARED, line)
    admitted = await wait_admitted(env, reader, read, credits)
    write = cocotb.start_soon(env.ports[IO_PORT].write(address_of(line), v2, snoop=True))
    await read.finished.wait()
    result = await write
    b_cycle = env.cycle
    expect_equal(env, f"{what}: ReadShared", (read.err, read.state, read.data == v1), (Err.OKAY, State.SC, True))
    expect_equal(env, f"{what}: IO write response", int(result.resp), 0)
    snooped = {cluster: Snp(snoop.opcode) for cluster, snoop in env.snoops_between(mark, line=line)
               if snoop.cycle <= read.end_cycle}
    expect_equal(env, f"{what}: ReadShared round", snooped, {1: Snp.SHARED})

    # The case is reached only when the ReadShared's DRAM read was still out
    # when the write reached the home
    await env.wait_until(lambda: len(watch.ends_of(line, mark)) >= len(watch.reads_of(line, mark)), 200,
                         "end of the DRAM reads")
    reads, ends = watch.reads_of(line, mark), watch.ends_of(line, mark)
    if not reads:
        env.fail(f"{what}: the ReadShared issued no DRAM read, so the case was not reached")
    first_end = ends[0]
    env.log.info(f"{what}: admitted {admitted}, DRAM read AR {reads[0]} last beat {first_end}, ReadShared answered "
                 f"{read.end_cycle}, IO write B {b_cycle}, DRAM writes {watch.writes_of(line, mark)}")
    if with_slc:
        if b_cycle >= first_end:
            env.fail(f"{what}: the IO write was answered in cycle {b_cycle}, after the DRAM read ended in "
                     f"{first_end}, so the case was not reached")
    else:
        if env.dram.checker.overlaps == overlaps:
            env.fail(f"{what}: no DRAM write of the line started before the read ended in {first_end} (writes "
                     f"applied in {watch.writes_of(line, mark)}), so the case was not reached")
    env.dram.exact_lines.discard(line)
    await later_reads(env, line, v2, what)
    if not with_slc:
        await env.cycles(2 * READ_LIMIT)
        expect_equal(env, f"{what}: DRAM holds the newer write", env.dram.line(line) == v2, True)


async def read_meets_write_back(env, watch, line, with_slc):
    """Cluster 0 takes the line from cluster 1 with ReadUnique while its
    DRAM read is out at the limit, stores v2 and writes it back at once. The
    write-back is admitted in a reclaimed slot and its line goes to the
    write queue, which can be before the old read returns."""
    what = f"ReadUnique, then write-back of {line:#x}"
    v1 = tagged_line(0x21, 3, line)
    v2 = tagged_line(0x20, 4, line)
    txn = await env.clusters[1].make_unique(line, store=v1)
    expect_equal(env, f"{what}: setup", (txn.err, env.clusters[1].state(line)), (Err.OKAY, State.UD))
    env.dram.exact_lines.add(line)
    reader = env.clusters[0]
    mark = env.cycle
    overlaps = env.dram.checker.overlaps
    txn = await reader.read_unique(line, store=v2)
    expect_equal(env, f"{what}: ReadUnique", (txn.err, txn.state, txn.data == v1), (Err.OKAY, State.UD, True))
    back = await reader.write_back(line)
    expect_equal(env, f"{what}: write-back", back.err, Err.OKAY)
    await env.wait_until(lambda: len(watch.ends_of(line, mark)) >= len(watch.reads_of(line, mark)), 200,
                         "end of the DRAM reads")
    reads, ends, written = watch.reads_of(line, mark), watch.ends_of(line, mark), watch.writes_of(line, mark)
    if with_slc:
        overlapped = bool(reads and back.end_cycle < ends[0])
    else:
        overlapped = env.dram.checker.overlaps > overlaps
    env.log.info(f"{what}: DRAM read AR {reads} last beat {ends}, write-back answered {back.end_cycle}, "
                 f"DRAM writes {written}, write before the read ended: {overlapped}")
    env.dram.exact_lines.discard(line)
    await later_reads(env, line, v2, what)
    return overlapped


@cocotb.test()
async def test_dram_read_overtaken(dut):
    """A DRAM read whose transaction has handed its line on meets a newer
    write of the line. Its data must be dropped, so every later read of the
    line returns the newer data."""
    env = await start(dut, regions=regions(), seed=231, watchdog=60_000)
    env.track_model = False
    watch = DramWatch(env)
    for agent in env.clusters:
        agent.snoop_delay = (1, 1)
        agent.compack_delay = (1, 1)
    lines = [shared_line(5000 + index) for index in range(4)] + [best_effort_line(5000 + index) for index in range(4)]
    env.watch_lines(lines)

    for line in lines[:3]:
        await read_meets_io_write(env, watch, line, with_slc=False)
    for line in lines[4:7]:
        await read_meets_io_write(env, watch, line, with_slc=True)
    overlapped = await read_meets_write_back(env, watch, lines[3], with_slc=False)
    overlapped_slc = await read_meets_write_back(env, watch, lines[7], with_slc=True)
    env.log.info(f"write-back variants reached the case: to DRAM {overlapped}, in the SLC {overlapped_slc}")
    if env.dram.checker.overlaps < 3:
        env.fail(f"only {env.dram.checker.overlaps} DRAM writes started over a read of their line")
    await final_image(env)
