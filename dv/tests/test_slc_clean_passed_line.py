"""An SLC clean that takes the line passed on by a ReadUnique ahead of it, followed by a MakeInvalid of the line."""

import cocotb
from cocotb.triggers import RisingEdge

from lib.chain_cases import at_cycle, expect_no_timeouts
from lib.cluster_agent import SnoopPlan
from lib.maint import CMD_START, DONE, MAINT_CMD, Maintenance, way_walk
from lib.steps import best_effort_line, cluster_step, expect_equal, expect_outcome, final_image, io_write_step, \
    own_snoops, start
from model.encodings import Req, address_of, tagged_line
from model.maint_model import MaintOp

WRITER, OWNER, READER, DROPPER = 0, 1, 2, 3
ENTRIES = 16
PHASE_FREE = 0
PHASE_ALLOCATED = 1
PHASE_QUEUED = 2
OP_READ_UNIQUE = 1
OP_SLC_CLEAN = 20
# The owner answers the reader's SnpUnique this many cycles after the snoop,
# which keeps the reader on the line while the engine's walk reaches it
OWNER_ANSWERS = 14
# Cycles from the engine's start write to the reader's request
OFFSETS = range(0, 40, 3)
CLEAN = way_walk(MaintOp.SLC_CLEAN_WAYS, 0xFF)
CLEAN_ALL = way_walk(MaintOp.SLC_CLEAN_INVALID_WAYS, 0xFF)
WATCHDOG = 400_000


class ChainWatch:
    """Notes, per trial line, whether the engine's SLC clean of the line was
    admitted while the reader's ReadUnique still held the line, and whether
    it captured a passed line."""

    def __init__(self, dut, env):
        self.env = env
        tracker = dut.u_dut.u_core.u_tracker
        self.entries = [tracker.gen_entry[index].u_entry for index in range(ENTRIES)]
        self.phase = [PHASE_FREE] * ENTRIES
        self.line = None
        self.behind = False
        self.took_pass = False

    def arm(self, line):
        self.line = line
        self.behind = False
        self.took_pass = False

    async def run(self):
        while True:
            await RisingEdge(self.env.clock)
            if self.line is None:
                continue
            ops = [int(entry.op_q.value) for entry in self.entries]
            lines = [int(entry.line_q.value) for entry in self.entries]
            phases = [int(entry.phase_q.value) for entry in self.entries]
            holding = any(ops[index] == OP_READ_UNIQUE and lines[index] == self.line
                          and int(entry.hold_q.value) for index, entry in enumerate(self.entries))
            for index, entry in enumerate(self.entries):
                if ops[index] != OP_SLC_CLEAN or lines[index] != self.line:
                    continue
                if self.phase[index] == PHASE_ALLOCATED and phases[index] == PHASE_QUEUED and holding:
                    self.behind = True
                if int(entry.pass_capture_q.value) and not int(entry.pass_void_i.value):
                    self.took_pass = True
            self.phase = phases


async def step_without_data(env, cluster, opcode, line):
    """One cluster request alone, compared with the model in everything but
    its data, which the trial checks on its own."""
    start_cycle = env.cycle
    txn = await env.clusters[cluster].run_request(opcode, line)
    outcome = env.model.cluster_request(cluster, opcode, line)
    what = f"cluster {cluster} {Req(opcode).name} of {line:#x}"
    expect_equal(env, f"{what} error", txn.err, outcome.err)
    expect_equal(env, f"{what} state", txn.state, outcome.state)
    expect_equal(env, f"{what} with data", txn.with_data, outcome.with_data)
    expect_equal(env, f"{what} snoops", own_snoops(env, start_cycle, txn.end_cycle, line), outcome.snoops)
    return txn


async def trial(env, maint, watch, line, offset, sequence):
    what = f"SLC clean of {line:#x}, ReadUnique {offset} cycles after its start"
    env.watch_lines([line])
    v1 = tagged_line(0x41, sequence, line)
    v2 = tagged_line(0x42, sequence, line)
    v3 = tagged_line(0x43, sequence, line)

    # The SLC holds v1 dirty and cluster 1 holds v2 dirty
    await cluster_step(env, WRITER, Req.READ_UNIQUE, line, store=v1)
    await cluster_step(env, WRITER, Req.WRITE_BACK_FULL, line)
    await cluster_step(env, OWNER, Req.READ_UNIQUE, line, store=v2)

    # Cluster 2 takes v2 from cluster 1 while the engine cleans the SLC. The
    # line leaves the scoreboard until the trial is over, because the
    # MakeInvalid below drops the only dirty copy.
    env.unchecked.add(line)
    env.clusters[OWNER].snoop_hooks = [
        lambda agent, snoop: SnoopPlan(delay=OWNER_ANSWERS) if snoop.line == line else None
    ]
    watch.arm(line)
    await maint.program(CLEAN)
    maint.watch.arm()
    begin = env.cycle + 4
    await at_cycle(env, begin)
    maint.start_cycle = begin
    start_write = cocotb.start_soon(env.regs.write(MAINT_CMD, CMD_START))
    if offset:
        await at_cycle(env, begin + offset)
    reader = env.clusters[READER].request(Req.READ_UNIQUE, line)
    await reader.wait()
    await start_write
    await maint.wait_done()
    env.clusters[OWNER].snoop_hooks = []
    behind = watch.behind
    env.log.info(f"{what}: the SLC clean was {'' if behind else 'not '}admitted behind the ReadUnique"
                 f"{', and took its line' if watch.took_pass else ''}")
    watch.arm(None)

    outcome = env.model.cluster_request(READER, Req.READ_UNIQUE, line)
    expect_outcome(env, f"{what}: ReadUnique", reader, outcome)
    result = maint.model.run(CLEAN)
    expect_equal(env, f"{what}: MAINT_STATUS", await maint.status(), DONE)
    lines, _, _, _ = await maint.counters()
    expect_equal(env, f"{what}: MAINT_LINES", lines, result.lines_done)
    env.check_copies_against_model([line])

    # Drop the dirty copy, then read before and after an SLC clean and
    # invalidate. Both reads must give the value that the home now holds.
    await cluster_step(env, DROPPER, Req.MAKE_INVALID, line)
    before = await step_without_data(env, DROPPER, Req.READ_SHARED, line)
    await cluster_step(env, DROPPER, Req.EVICT, line)
    await maint.run_checked(CLEAN_ALL, check_dram=False)
    after = await step_without_data(env, WRITER, Req.READ_SHARED, line)
    if before.data not in (v1, v2):
        env.fail(f"{what}: ReadShared after the MakeInvalid: expected v1 or v2, seen {before.data[:16].hex()}..")
    expect_equal(env, f"{what}: ReadShared after the SLC clean and invalidate, against the one before it",
                 after.data, before.data)

    # A whole-line write puts the model and the home on one value again
    await io_write_step(env, 0, address_of(line), v3)
    await maint.run_checked(CLEAN_ALL)
    env.track_again(line)
    env.state_changed(WRITER, line)
    return behind


@cocotb.test()
async def test_slc_clean_passed_line(dut):
    """The SLC holds v1 dirty and cluster 1 holds v2 dirty. Cluster 2's
    ReadUnique takes v2 and hits the SLC, and an SLC clean by partition
    behind it on the chain takes v2 as the passed line. After a MakeInvalid
    drops cluster 2's copy, the reads before and after an SLC clean and
    invalidate must return the same value."""
    env = await start(dut, seed=1290, watchdog=WATCHDOG)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    watch = ChainWatch(dut, env)
    cocotb.start_soon(watch.run())
    orders = []
    for number, offset in enumerate(OFFSETS):
        orders.append(await trial(env, maint, watch, best_effort_line(0x400 + number), offset, number))
    if not any(orders):
        env.fail("the SLC clean was never admitted behind the ReadUnique, so no case was built")
    await expect_no_timeouts(env)
    await final_image(env)
