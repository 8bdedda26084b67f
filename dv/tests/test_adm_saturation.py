"""Monitor, event and maintenance counters at their top, and log overflow with the interrupt."""

import cocotb
from cocotb.triggers import FallingEdge

from lib.deposit import EVENT_INDEX, deposit
from lib.maint import MAINT_ERRORS, MAINT_LINES, Maintenance, by_address
from lib.registers import (
    BACK_INVALS, BOUND, COMPACK_LOG, FILTER_HITS, IDLE_SLOTS, IRQ_BOUND_VIOLATION, IRQ_COMPACK_TIMEOUT, IRQ_ENABLE,
    IRQ_STATUS, LOG_OVERFLOW, LOG_VALID, MONITOR_STRIDE, OVER_COUNT, RECLAIMED_SLOTS, SNOOPS_SENT,
)
from lib.setstress import FILTER_SETS
from lib.steps import UNMAPPED_BASE, cluster_step, expect_equal, io_read_step, shared_line, start
from model.encodings import (
    FIRST_IO_REQUESTER, LINE_BYTES, MAINT_REQUESTER, NUM_CLUSTERS, NUM_IO_PORTS, SLOT_CYCLES, Req, State, address_of,
    line_of, reset_slot_owner,
)
from model.maint_model import MaintOp
from test_counters_update import access, find_slot_clock, window
from test_latency_worst_case import at_cycle
from test_monitors import ApbAccesses, quiet
from test_monitors_logs import late_compack

TOP16 = 0xFFFF
TOP32 = 0xFFFF_FFFF
COMMAND_LINES = 48
# The cluster field holds the cluster number, so cluster 3 tells it from a bit mask
LATE_CLUSTER = 3


def monitor(offset, requester):
    return offset + MONITOR_STRIDE * requester


class Transactions:
    """One transaction of any requester on an idle home, each on a new line."""

    def __init__(self, env):
        self.env = env
        self.next_line = 0
        self.maint = Maintenance(env)

    def line(self):
        self.next_line += 1
        return shared_line(2400 + self.next_line)

    async def run(self, requester):
        env = self.env
        line = self.line()
        if requester < NUM_CLUSTERS:
            txn, _ = await cluster_step(env, requester, Req.READ_SHARED, line)
            if env.clusters[requester].state(line) != State.I:
                env.clusters[requester].silent_evict(line)
            return txn
        if requester < FIRST_IO_REQUESTER + NUM_IO_PORTS:
            return await io_read_step(env, requester - FIRST_IO_REQUESTER, address_of(line), LINE_BYTES)
        await self.maint.enable_done_irq()
        await self.maint.run_checked(by_address(MaintOp.CLEAN_POC, line, line), check_dram=False)
        return None


async def deposit_checked(env, name, index, value, register):
    await deposit(env, name, index, value)
    expect_equal(env, f"register {register:#x} after a start at {value:#x}", await env.regs.read(register), value)


async def over_count_at_top(env, runner, requester):
    """Every transaction is over a bound of 1. From 0xFFFD the count goes to
    0xFFFE and 0xFFFF and stays there, and every violation sets
    IRQ_STATUS[4], also after the count has saturated."""
    regs = env.regs
    counter = monitor(OVER_COUNT, requester)
    engine = requester == MAINT_REQUESTER
    await regs.write(monitor(BOUND, requester), 1)
    await regs.write(IRQ_STATUS, IRQ_BOUND_VIOLATION)
    # The engine's runs wait for the done interrupt on irq_o, so the bound
    # interrupt is only read back in IRQ_STATUS there
    if not engine:
        await regs.write(IRQ_ENABLE, IRQ_BOUND_VIOLATION)
    await deposit_checked(env, "OVER_COUNT", requester, TOP16 - 2, counter)

    for expected in (TOP16 - 1, TOP16, TOP16, TOP16):
        await runner.run(requester)
        await env.cycles(4)
        expect_equal(env, f"OVER_COUNT[{requester}] near the top", await regs.read(counter), expected)
        status = await regs.read(IRQ_STATUS)
        if not status & IRQ_BOUND_VIOLATION:
            env.fail(f"IRQ_STATUS[4] clear after a violation of requester {requester} with OVER_COUNT at "
                     f"{expected:#x}")
        if not engine and not int(env.dut.irq.value):
            env.fail(f"irq_o low with IRQ_STATUS[4] set and enabled, requester {requester}")
        await regs.write(IRQ_STATUS, IRQ_BOUND_VIOLATION)
        await env.cycles(2)
        if not engine and int(env.dut.irq.value):
            env.fail("irq_o still high after IRQ_STATUS[4] was cleared")

    # A clear starts again from zero
    await regs.write(counter, 0)
    await runner.run(requester)
    await env.cycles(4)
    expect_equal(env, f"OVER_COUNT[{requester}] after a clear at the top", await regs.read(counter), 1)
    await regs.write(monitor(BOUND, requester), 0)
    await regs.write(IRQ_STATUS, IRQ_BOUND_VIOLATION)
    await regs.write(IRQ_ENABLE, 0)


@cocotb.test()
async def test_adm_over_count_saturation(dut):
    """OVER_COUNT of every requester saturates at 0xFFFF (white-box start
    of the count)."""
    env = await start(dut, seed=451, watchdog=60_000)
    runner = Transactions(env)
    for requester in range(MAINT_REQUESTER + 1):
        await over_count_at_top(env, runner, requester)
        await quiet(env)
    env.finish()


def slots_folded(clock, deposited, access_cycle):
    """Slot starts that a read in access_cycle counts after a deposit in the
    middle of a slot: each slot start b is seen from the access phase in
    b + 2 on."""
    return len(clock.starts(deposited, access_cycle - 2))


async def idle_slots_at_top(env, accesses, clock):
    """An idle home counts every slot. Reads before and after the count
    reaches the top see exactly the folded slots, capped at 0xFFFFFFFF."""
    regs = env.regs
    start_value = TOP32 - 5
    await FallingEdge(env.clock)
    while clock.phase(env.cycle) != 4:
        await FallingEdge(env.clock)
    await deposit(env, "EVENTS", EVENT_INDEX["IDLE_SLOTS"], start_value, now=True)
    deposited = env.cycle
    reads = 0
    while True:
        value, cycle = await access(env, accesses, regs.read(IDLE_SLOTS))
        expected = min(TOP32, start_value + slots_folded(clock, deposited, cycle))
        expect_equal(env, f"IDLE_SLOTS read {cycle - deposited} cycles after a start at {start_value:#x}", value,
                     expected)
        reads += 1
        if cycle - deposited > 16 * SLOT_CYCLES:
            break
    env.log.info(f"{reads} reads of IDLE_SLOTS across its top")

    # Clears of the saturated count in every slot phase start from zero. A
    # clear one cycle after a slot start keeps that slot, as at any count.
    for phase in range(SLOT_CYCLES):
        for attempt in range(4 * SLOT_CYCLES):
            await deposit(env, "EVENTS", EVENT_INDEX["IDLE_SLOTS"], TOP32)
            await env.cycles(attempt % SLOT_CYCLES)
            _, cleared = await access(env, accesses, regs.write(IDLE_SLOTS, 0))
            if clock.phase(cleared) == phase:
                break
        else:
            env.fail(f"no clear of IDLE_SLOTS landed in slot phase {phase}")
        value, cycle = await access(env, accesses, regs.read(IDLE_SLOTS))
        expect_equal(env, f"IDLE_SLOTS read {cycle - cleared} cycles after clearing it at the top in slot phase "
                     f"{phase}", value, len(window(clock, cleared, cycle)))


async def reclaimed_at_top(env, accesses, clock):
    """Cluster 0 reads on an idle home, each admitted in a slot it does not
    own, so each is one reclaimed slot."""
    regs = env.regs
    agent = env.clusters[0]
    await deposit_checked(env, "EVENTS", EVENT_INDEX["RECLAIMED_SLOTS"], TOP32 - 1, RECLAIMED_SLOTS)
    expected = TOP32 - 1
    for index in range(3):
        await quiet(env)
        issued = env.cycle + 20
        while reset_slot_owner(clock.slot_of(clock.next_start(issued + 4))) == 0:
            issued += 1
        await at_cycle(env, issued)
        txn, _ = await cluster_step(env, 0, Req.READ_SHARED, shared_line(2600 + index))
        agent.silent_evict(txn.line)
        await env.cycles(4)
        expected = min(TOP32, expected + 1)
        expect_equal(env, f"RECLAIMED_SLOTS after reclaimed slot {index + 1} from {TOP32 - 1:#x}",
                     await regs.read(RECLAIMED_SLOTS), expected)
    await regs.write(RECLAIMED_SLOTS, 0)
    expect_equal(env, "RECLAIMED_SLOTS cleared at the top on an idle home", await regs.read(RECLAIMED_SLOTS), 0)


async def snoops_at_top(env):
    """A SnpUnique multicast to three sharers counts three in one fold. From
    0xFFFFFFFC it reaches the top exactly, from 0xFFFFFFFD and 0xFFFFFFFE
    it saturates. Reads while the snoops go out never see a wrapped count."""
    regs = env.regs
    for trial, start_value in enumerate((TOP32 - 3, TOP32 - 2, TOP32 - 1)):
        line = shared_line(2700 + trial)
        for cluster in (1, 2, 3):
            await cluster_step(env, cluster, Req.READ_SHARED, line)
        await quiet(env)
        await deposit_checked(env, "EVENTS", EVENT_INDEX["SNOOPS_SENT"], start_value, SNOOPS_SENT)
        since = env.cycle
        txn = env.clusters[0].request(Req.READ_UNIQUE, line)
        seen = []
        while not txn.finished.is_set():
            seen.append(await regs.read(SNOOPS_SENT))
        await env.cycles(4)
        snoops = len(env.snoops_between(since))
        outcome = env.model.cluster_request(0, Req.READ_UNIQUE, line)
        expect_equal(env, f"snoops of a ReadUnique of a line three clusters share", snoops, len(outcome.snoops))
        expected = min(TOP32, start_value + snoops)
        expect_equal(env, f"SNOOPS_SENT after {snoops} snoops from {start_value:#x}", await regs.read(SNOOPS_SENT),
                     expected)
        wrong = [value for value in seen if value not in (start_value, expected)]
        if wrong:
            env.fail(f"SNOOPS_SENT read {wrong[0]:#x} while going from {start_value:#x} to {expected:#x}")
        for cluster in (1, 2, 3):
            if env.clusters[cluster].state(line) != State.I:
                env.fail(f"cluster {cluster} keeps {line:#x} after a SnpUnique")
        if env.clusters[0].state(line) in (State.UC, State.UCE):
            env.clusters[0].silent_evict(line)
        await quiet(env)
        await regs.write(SNOOPS_SENT, 0)
        expect_equal(env, f"SNOOPS_SENT cleared at {expected:#x} on an idle home", await regs.read(SNOOPS_SENT), 0)


class Reader:
    """Reads one register back to back while events go on, to catch a
    read that sees a count half updated."""

    def __init__(self, env, register):
        self.env = env
        self.register = register
        self.values = []
        self.running = True
        self.task = cocotb.start_soon(self.loop())

    async def loop(self):
        while self.running:
            self.values.append(await self.env.regs.read(self.register))

    async def check(self, name, start_value, final):
        self.running = False
        await self.task
        previous = start_value
        for value in self.values:
            if not previous <= value <= final:
                self.env.fail(f"{name} read {value:#x} between {previous:#x} and {final:#x}, going from "
                              f"{start_value:#x} to {final:#x}")
            previous = value


async def filter_hits_from(env, start_value, index):
    regs = env.regs
    line = shared_line(2800 + index)
    await cluster_step(env, 1, Req.READ_SHARED, line)
    await quiet(env)
    await deposit_checked(env, "EVENTS", EVENT_INDEX["FILTER_HITS"], start_value, FILTER_HITS)
    reader = Reader(env, FILTER_HITS)
    hits = 0
    for _ in range(3):
        hits += env.model.filter.entry(line) is not None
        await cluster_step(env, 2, Req.READ_SHARED, line)
        env.clusters[2].silent_evict(line)
    await env.cycles(4)
    final = min(TOP32, start_value + hits)
    await reader.check("FILTER_HITS", start_value, final)
    expect_equal(env, f"FILTER_HITS after {hits} hits from {start_value:#x}", await regs.read(FILTER_HITS), final)
    await regs.write(FILTER_HITS, 0)
    expect_equal(env, f"FILTER_HITS cleared at {final:#x} on an idle home", await regs.read(FILTER_HITS), 0)
    if hits < 2:
        env.fail(f"only {hits} filter hits, too few to pass {start_value:#x} + 1")


async def back_invals_from(env, start_value, index):
    """One filter set overfull, so that every new line back-invalidates one."""
    regs = env.regs
    await deposit_checked(env, "EVENTS", EVENT_INDEX["BACK_INVALS"], start_value, BACK_INVALS)
    reader = Reader(env, BACK_INVALS)
    since = env.cycle
    for step in range(12):
        line = shared_line(3000 + 4 * index + FILTER_SETS * step)
        await cluster_step(env, step % NUM_CLUSTERS, Req.READ_SHARED, line)
        env.clusters[step % NUM_CLUSTERS].silent_evict(line)
    await quiet(env)
    rounds = {(snoop.snoop_id, snoop.line) for _, snoop in env.snoops_between(since) if snoop.snoop_id & 1}
    if len(rounds) < 2:
        env.fail(f"only {len(rounds)} back-invalidations, too few to pass {start_value:#x} + 1")
    final = min(TOP32, start_value + len(rounds))
    await reader.check("BACK_INVALS", start_value, final)
    expect_equal(env, f"BACK_INVALS after {len(rounds)} back-invalidations from {start_value:#x}",
                 await regs.read(BACK_INVALS), final)
    await regs.write(BACK_INVALS, 0)
    expect_equal(env, f"BACK_INVALS cleared at {final:#x} on an idle home", await regs.read(BACK_INVALS), 0)


@cocotb.test()
async def test_adm_event_saturation(dut):
    """The five event counters saturate at 0xFFFFFFFF (white-box start of
    each count)."""
    env = await start(dut, seed=453, watchdog=60_000)
    accesses = ApbAccesses(env)
    clock = await find_slot_clock(env, accesses)
    await idle_slots_at_top(env, accesses, clock)
    await reclaimed_at_top(env, accesses, clock)
    await snoops_at_top(env)
    await filter_hits_from(env, TOP32 - 1, 0)
    await back_invals_from(env, TOP32 - 1, 0)
    accesses.running = False
    env.finish()


@cocotb.test()
async def test_adm_event_carries(dut):
    """Reads while FILTER_HITS and BACK_INVALS carry into a higher byte
    never see a count half updated (white-box start of each count)."""
    env = await start(dut, seed=456, watchdog=80_000)
    for index, start_value in enumerate((0x0000_00FF, 0x0000_FFFF, 0x00FF_FFFF, 0x7FFF_FFFF)):
        await filter_hits_from(env, start_value, 1 + index)
        await back_invals_from(env, start_value, 1 + index)
    env.finish()


async def maint_counter_at_top(env, maint, name, register, first_line):
    """A long command with the counter started near the top just after the
    start write. Reads during the command never see a wrapped value."""
    regs = env.regs
    start_value = TOP32 - 2
    await maint.enable_done_irq()
    command = by_address(MaintOp.CLEAN_POC, first_line, first_line + COMMAND_LINES - 1)
    await maint.start(command)
    await deposit(env, name, 0, start_value)
    seen = []
    while maint.watch.cycle is None:
        seen.append(await regs.read(register))
        if env.cycle - maint.start_cycle > 20_000:
            env.fail("maintenance command did not finish")
    await maint.wait_done()
    low = [value for value in seen[1:] if value < start_value]
    if low:
        env.fail(f"{name} read {low[0]:#x} during a command after a start at {start_value:#x}")
    expect_equal(env, f"{name} at the end of a {COMMAND_LINES}-line command", await regs.read(register), TOP32)
    lines = await regs.read(MAINT_LINES)
    errors = await regs.read(MAINT_ERRORS)
    if name == "MAINT_ERRORS":
        expect_equal(env, "MAINT_LINES of a command whose lines all fail", lines, COMMAND_LINES)
    else:
        expect_equal(env, "MAINT_ERRORS of a command on mapped lines", errors, 0)
    await regs.write(IRQ_STATUS, 0x60)

    # A new start clears both counters
    await maint.start(by_address(MaintOp.CLEAN_POC, shared_line(3990), shared_line(3990)))
    await maint.wait_done()
    expect_equal(env, "MAINT_LINES after a one-line command", await regs.read(MAINT_LINES), 1)
    expect_equal(env, "MAINT_ERRORS after a one-line command", await regs.read(MAINT_ERRORS), 0)


@cocotb.test()
async def test_adm_maint_counter_saturation(dut):
    """MAINT_LINES and MAINT_ERRORS stop at 0xFFFFFFFF (white-box start of
    each count)."""
    env = await start(dut, seed=454, watchdog=60_000)
    maint = Maintenance(env)
    await maint_counter_at_top(env, maint, "MAINT_LINES", MAINT_LINES, shared_line(3100))
    await maint_counter_at_top(env, maint, "MAINT_ERRORS", MAINT_ERRORS, line_of(UNMAPPED_BASE) + 16)
    env.finish()


@cocotb.test()
async def test_adm_log_overflow_irq(dut):
    """A full COMPACK_LOG keeps its first event while later timeouts set
    overflow, and each timeout sets IRQ_STATUS[1] again after software
    cleared it. After the log is cleared the next timeout is logged."""
    env = await start(dut, seed=455, watchdog=30_000)
    regs = env.regs
    await regs.write(IRQ_ENABLE, IRQ_COMPACK_TIMEOUT)
    lines = [shared_line(3200 + index) for index in range(4)]
    tags = []
    for index, line in enumerate(lines):
        tags.append(await late_compack(env, LATE_CLUSTER, line))
        if env.clusters[LATE_CLUSTER].state(line) != State.I:
            env.clusters[LATE_CLUSTER].silent_evict(line)
        status = await regs.read(IRQ_STATUS)
        if not status & IRQ_COMPACK_TIMEOUT or not int(env.dut.irq.value):
            env.fail(f"CompAck timeout {index + 1} did not raise IRQ_STATUS[1] and irq_o")
        await regs.write(IRQ_STATUS, IRQ_COMPACK_TIMEOUT)
        first, logged = await regs.read_log(COMPACK_LOG)
        kept = 0 if index < 3 else 3
        expect_equal(env, f"COMPACK_LOG valid and overflow after timeout {index + 1}",
                     first & (LOG_VALID | LOG_OVERFLOW),
                     LOG_VALID | (LOG_OVERFLOW if index not in (0, 3) else 0))
        expect_equal(env, f"COMPACK_LOG tag after timeout {index + 1}", (first >> 8) & 0x3F, tags[kept])
        expect_equal(env, f"COMPACK_LOG cluster after timeout {index + 1}", (first >> 4) & 0xF, LATE_CLUSTER)
        expect_equal(env, f"COMPACK_LOG line after timeout {index + 1}", logged, lines[kept])
        if index == 2:
            await regs.write(COMPACK_LOG, LOG_VALID)
    await regs.write(IRQ_ENABLE, 0)
    env.finish()
