"""The pool serves best-effort work only, seen through DRAM read IDs and snoop identifiers."""

import cocotb
from cocotb.triggers import RisingEdge

from lib.maint import Maintenance, by_address
from lib.steps import best_effort_line, cluster_step, expect_equal, final_image, io_read_step, shared_line, \
    start
from model.encodings import LINE_BYTES, Req, address_of, tagged_line
from model.maint_model import MaintOp

PORT = 0
PORT_ENTRY = 8
ENGINE_ENTRY = 12
POOL = {13, 14, 15}
READS = 32
WRITES = 4
MAINT_LINES = 16


class ReadIds:
    """ARID of every DRAM read, by line. Reads use the tracker entry as ARID."""

    def __init__(self, env):
        self.env = env
        self.by_line = {}
        self.most_in_flight = 0
        cocotb.start_soon(self.watch())

    async def watch(self):
        dram = self.env.dram
        while True:
            await RisingEdge(self.env.clock)
            for read in dram.reads + ([dram.current] if dram.current is not None else []):
                self.by_line.setdefault(read.line, set()).add(read.ident)
            self.most_in_flight = max(self.most_in_flight, len(dram.reads) + (dram.current is not None))

    def entries(self, lines):
        return set().union(*(self.by_line.get(line, set()) for line in lines))


async def port_reads(env, lines):
    """Reads of every line on one ARID, all issued at once, checked against
    the scoreboard."""
    tasks = [cocotb.start_soon(env.ports[PORT].read(address_of(line), LINE_BYTES, arid=5)) for line in lines]
    for task, line in zip(tasks, lines):
        result = await task
        expect_equal(env, f"read of {line:#x}", (int(result.resp), result.data == env.scoreboard.current(line)),
                     (0, True))


def engine_entries(env, since, lines):
    """Tracker entries of the engine's snoops of these lines. A snoop
    identifier is the entry number above the back-invalidation bit."""
    return {snoop.snoop_id >> 1 for _, snoop in env.snoops_between(since) if snoop.line in lines}


@cocotb.test()
async def test_best_effort_pool(dut):
    """Reads of one AXI port to a best-effort region take the pool as well
    as the port's own entry, and reads of a time-critical region take only
    the port's own entry. The maintenance engine's line operations do the
    same: a best-effort range spreads over the pool and a time-critical one
    stays in entry 12."""
    env = await start(dut, seed=319, watchdog=80_000)
    ids = ReadIds(env)

    # AXI reads under R backpressure. Every other best-effort line is in the
    # SLC first, so later reads on the ID finish before earlier ones.
    best_effort = [best_effort_line(900 + index) for index in range(READS)]
    for line in best_effort[::2]:
        await io_read_step(env, 1, address_of(line), LINE_BYTES)
    env.ports[PORT].backpressure(seed=319, busy=0.6)
    written = [best_effort_line(960 + index) for index in range(WRITES)]
    writes = [cocotb.start_soon(env.ports[PORT].write(address_of(line), bytes([index + 1]) * LINE_BYTES))
              for index, line in enumerate(written)]
    await port_reads(env, best_effort)
    for task in writes:
        await task
    used = ids.entries(best_effort[1::2])
    if not used & POOL:
        env.fail(f"best-effort reads of AXI port {PORT} used entries {sorted(used)}, none of the pool")
    if not used <= POOL | {PORT_ENTRY}:
        env.fail(f"best-effort reads of AXI port {PORT} used entries {sorted(used)}")
    await env.quiesce()

    time_critical = [shared_line(900 + index) for index in range(READS)]
    await port_reads(env, time_critical)
    expect_equal(env, f"entries of time-critical reads of AXI port {PORT}", ids.entries(time_critical),
                 {PORT_ENTRY})
    await env.quiesce()
    env.log.info(f"at most {ids.most_in_flight} DRAM reads in flight")

    # Maintenance over dirty lines of each class
    maint = Maintenance(env)
    await maint.enable_done_irq()
    for make_line, allowed, what in ((best_effort_line, POOL | {ENGINE_ENTRY}, "best-effort"),
                                     (shared_line, {ENGINE_ENTRY}, "time-critical")):
        lines = [make_line(1000 + index) for index in range(MAINT_LINES)]
        for index, line in enumerate(lines):
            await cluster_step(env, index % 4, Req.READ_UNIQUE, line, store=tagged_line(0x5A, index, line))
        since = env.cycle
        await maint.run_checked(by_address(MaintOp.CLEAN_INVALID, lines[0], lines[-1]))
        used = engine_entries(env, since, set(lines))
        if not used or not used <= allowed:
            env.fail(f"{what} line operations snooped from entries {sorted(used)}")
        if what == "best-effort" and not used & POOL:
            env.fail(f"best-effort line operations used entries {sorted(used)}, none of the pool")
        env.log.info(f"{what} line operations snooped from entries {sorted(used)}")
    await final_image(env)
