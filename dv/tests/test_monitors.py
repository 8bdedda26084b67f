"""Latency monitors, bound registers, event counters and the bound-violation interrupt."""

import cocotb
from cocotb.triggers import FallingEdge

from lib.latency import AXI_ELIGIBLE, AXI_PIN_DELAY, CLUSTER_ELIGIBLE, PIN_DELAY, LatencyChecker
from lib.registers import (
    BACK_INVALS, BOUND, FILTER_HITS, IDLE_SLOTS, IRQ_BOUND_VIOLATION, IRQ_ENABLE, IRQ_STATUS, MAX_LATENCY,
    MONITOR_STRIDE, OVER_COUNT, RECLAIMED_SLOTS, SNOOPS_SENT,
)
from lib.setstress import FILTER_SETS, back_invalidation_rounds
from lib.steps import best_effort_line, cluster_step, expect_equal, final_image, io_read_step, io_write_step, \
    shared_line, start
from lib.traffic import ClusterTraffic, IoTraffic
from test_latency_worst_case import at_cycle
from model.encodings import (
    FIRST_IO_REQUESTER, LINE_BYTES, NUM_CLUSTERS, NUM_IO_PORTS, NUM_REQUESTERS, SLOT_CYCLES, Req, State, address_of,
    tagged_line,
)

COUNTERS = {"FILTER_HITS": FILTER_HITS, "SNOOPS_SENT": SNOOPS_SENT, "BACK_INVALS": BACK_INVALS,
            "RECLAIMED_SLOTS": RECLAIMED_SLOTS, "IDLE_SLOTS": IDLE_SLOTS}
# Offsets of the monitor window that the register map leaves out
HOLES = [0x80C + MONITOR_STRIDE * requester for requester in range(NUM_REQUESTERS)] + \
    [0x890, 0x894, 0x898, 0x89C, 0x8B4, 0x8FC]
BOUND_MASK = 0xFFFF
LEGAL = {State.I: (Req.READ_SHARED, Req.READ_UNIQUE, Req.MAKE_UNIQUE),
         State.SC: (Req.READ_UNIQUE, Req.CLEAN_UNIQUE, Req.MAKE_UNIQUE),
         State.SD: (Req.CLEAN_UNIQUE,), State.UC: (), State.UD: (), State.UCE: ()}
STORING = (Req.READ_UNIQUE, Req.CLEAN_UNIQUE, Req.MAKE_UNIQUE)
# Slots that the reset table gives the clusters and the maintenance engine in a frame
NON_AXI_SLOTS = 17
TRAFFIC_CYCLES = 6000
FRAMES = 12


def monitor(offset, requester):
    return offset + MONITOR_STRIDE * requester


def idle_latency(txn):
    """The monitor's latency of a request sent to an idle home with its
    credits already granted."""
    return txn.end_cycle - PIN_DELAY - (txn.issue_cycle + CLUSTER_ELIGIBLE)


async def quiet(env):
    await env.quiesce()
    await env.cycles(60)


async def reset_values_and_access(env):
    regs = env.regs
    for requester in range(NUM_REQUESTERS):
        for name, offset in (("MAX_LATENCY", MAX_LATENCY), ("BOUND", BOUND), ("OVER_COUNT", OVER_COUNT)):
            expect_equal(env, f"{name}[{requester}] after reset", await regs.read(monitor(offset, requester)), 0)
    for name in ("FILTER_HITS", "SNOOPS_SENT", "BACK_INVALS", "RECLAIMED_SLOTS"):
        expect_equal(env, f"{name} after reset", await regs.read(COUNTERS[name]), 0)

    # No owner is eligible yet, so every slot since reset counts as idle
    before = env.cycle
    idle = await regs.read(IDLE_SLOTS)
    low, high = (before - env.reset_cycle) // SLOT_CYCLES - 1, (env.cycle - env.reset_cycle) // SLOT_CYCLES + 1
    if not low <= idle <= high:
        env.fail(f"IDLE_SLOTS is {idle} after about {(before - env.reset_cycle) // SLOT_CYCLES} idle slots")

    await regs.write(monitor(BOUND, 3), 0xFFFF_FFFF)
    expect_equal(env, "BOUND keeps 16 bits", await regs.read(monitor(BOUND, 3)), BOUND_MASK)
    await regs.host.write(monitor(BOUND, 3), 0x0000_1234, strb=0b0001)
    expect_equal(env, "BOUND byte strobes", await regs.read(monitor(BOUND, 3)), 0xFF34)
    await regs.write(monitor(BOUND, 3), 0)
    for address in HOLES:
        await regs.read(address, error=True)
        await regs.write(address, 0, error=True)


async def exact_latency(env, checker):
    """On an idle home the monitor's latency of a request is known from the
    pins. MAX_LATENCY keeps the largest, and a write clears it."""
    regs = env.regs
    for cluster in range(NUM_CLUSTERS):
        agent = env.clusters[cluster]
        await regs.write(monitor(MAX_LATENCY, cluster), 0)
        values = []
        for index in range(4):
            line = shared_line(64 * cluster + index)
            await quiet(env)
            await env.cycles(index * 3)
            txn, _ = await cluster_step(env, cluster, Req.READ_SHARED, line)
            values.append(idle_latency(txn))
        expect_equal(env, f"MAX_LATENCY[{cluster}] after reads of {values} cycles",
                     await regs.read(monitor(MAX_LATENCY, cluster)), max(values))
        await regs.write(monitor(MAX_LATENCY, cluster), 0x1234)
        expect_equal(env, f"MAX_LATENCY[{cluster}] cleared", await regs.read(monitor(MAX_LATENCY, cluster)), 0)
        await quiet(env)
        txn, _ = await cluster_step(env, cluster, Req.READ_SHARED, shared_line(64 * cluster + 8))
        expect_equal(env, f"MAX_LATENCY[{cluster}] after one read", await regs.read(monitor(MAX_LATENCY, cluster)),
                     idle_latency(txn))
        agent.silent_evict(shared_line(64 * cluster + 8))

    # An AXI read or write on an idle port: eligible two cycles after AR or
    # the last W beat, last R beat 6 cycles and B 2 cycles after the end
    for port in range(NUM_IO_PORTS):
        requester = FIRST_IO_REQUESTER + port
        for kind in ("read", "write"):
            await regs.write(monitor(MAX_LATENCY, requester), 0)
            await quiet(env)
            address = address_of(shared_line(300 + port))
            if kind == "read":
                await io_read_step(env, port, address, LINE_BYTES)
            else:
                await io_write_step(env, port, address, tagged_line(0x44, port, shared_line(300 + port)))
            access = checker.ports[port].accesses[-1]
            expected = access.end_cycle - AXI_PIN_DELAY[kind] - (access.complete_cycle + AXI_ELIGIBLE[kind])
            expect_equal(env, f"MAX_LATENCY[{requester}] after an AXI {kind} alone",
                         await regs.read(monitor(MAX_LATENCY, requester)), expected)


async def read_at_offset(env, agent, line, offset):
    """A ReadShared of an SLC line on an idle home, sent in a cycle that is
    offset modulo 8, so its latency depends on the offset only."""
    await quiet(env)
    cycle = env.cycle + 2
    await at_cycle(env, cycle + (offset - cycle) % SLOT_CYCLES)
    txn = await agent.run_request(Req.READ_SHARED, line)
    agent.silent_evict(line)
    return idle_latency(txn)


class ApbAccesses:
    """Cycle of the access phase of every APB transfer, in order."""

    def __init__(self, env):
        self.env = env
        self.cycles = []
        self.running = True
        cocotb.start_soon(self.loop())

    async def loop(self):
        dut = self.env.dut
        while self.running:
            await FallingEdge(self.env.clock)
            if int(dut.apb_psel.value) and int(dut.apb_penable.value):
                self.cycles.append(self.env.cycle)


async def update_timing(env):
    """A completion with its last beat on the pins in cycle p (d = p - 1) is
    seen by reads whose access phase is in d + 2 or later, and survives a
    clearing write whose access phase is in d + 1 or earlier."""
    regs = env.regs
    agent = env.clusters[0]
    accesses = ApbAccesses(env)
    seen = set()
    for trial in range(2 * SLOT_CYCLES):
        line = shared_line(520 + trial % 2)
        clear_writes = trial % 2 == 1
        await quiet(env)
        await regs.write(monitor(MAX_LATENCY, 0), 0)
        await env.cycles(trial // 2)
        txn = agent.request(Req.READ_SHARED, line)
        samples = []
        while not txn.answered.is_set() or (not clear_writes and env.cycle < txn.end_cycle + 4):
            first = len(accesses.cycles)
            if clear_writes:
                await regs.write(monitor(MAX_LATENCY, 0), 0)
                samples.append((accesses.cycles[first], None))
            else:
                value = await regs.read(monitor(MAX_LATENCY, 0))
                samples.append((accesses.cycles[first], value))
        await txn.finished.wait()
        agent.silent_evict(line)
        done = txn.end_cycle - PIN_DELAY
        latency = idle_latency(txn)
        if clear_writes:
            last = samples[-1][0] - done
            kept = await regs.read(monitor(MAX_LATENCY, 0))
            expect_equal(env, f"MAX_LATENCY after a clearing write {last} cycles after d", kept,
                         latency if last <= 1 else 0)
            seen.add(("write", "kept" if last <= 1 else "cleared"))
        else:
            for cycle, value in samples:
                expect_equal(env, f"MAX_LATENCY read {cycle - done} cycles after d", value,
                             latency if cycle >= done + 2 else 0)
                if cycle - done in (1, 2):
                    seen.add(("read", cycle - done))
    accesses.running = False
    env.log.info(f"update timing cases reached: {sorted(seen)}")
    wanted = {("read", 1), ("read", 2), ("write", "kept"), ("write", "cleared")}
    if not wanted <= seen:
        env.fail(f"the update timing cases {sorted(wanted - seen)} were not reached")


async def bound_violations(env):
    """OVER_COUNT counts exactly the transactions whose latency is above a
    non-zero BOUND, and each one sets IRQ_STATUS[4]. The bounds are set
    around the latency that the same slot offset gave before."""
    regs = env.regs
    agent = env.clusters[0]
    await regs.write(IRQ_STATUS, IRQ_BOUND_VIOLATION)
    await regs.write(IRQ_ENABLE, IRQ_BOUND_VIOLATION)
    await regs.write(monitor(OVER_COUNT, 0), 0)
    line = shared_line(500)
    await read_at_offset(env, agent, line, 0)
    by_offset = {offset: await read_at_offset(env, agent, line, offset) for offset in range(SLOT_CYCLES)}
    expected = 0
    seen_over = seen_equal = False
    for step, change in enumerate((0, -1, 1, 0, -8, 8, -1, 0, 0, -1, 1, 0)):
        offset = (3 * step) % SLOT_CYCLES
        bound = by_offset[offset] + change
        await regs.write(monitor(BOUND, 0), bound)
        last = await read_at_offset(env, agent, line, offset)
        if last > bound:
            expected += 1
            seen_over = True
        elif last == bound:
            seen_equal = True
        expect_equal(env, f"OVER_COUNT[0] after {last} cycles against a bound of {bound}",
                     await regs.read(monitor(OVER_COUNT, 0)), expected)
        status = await regs.read(IRQ_STATUS) & IRQ_BOUND_VIOLATION
        expect_equal(env, "IRQ_STATUS[4]", bool(status), expected > 0)
        expect_equal(env, "irq_o", int(env.dut.irq.value), int(expected > 0))
    if not (seen_over and seen_equal):
        env.fail("the bound steps never met a latency equal to the bound and one above it")

    # A zero bound disables the check
    await regs.write(monitor(BOUND, 0), 0)
    await read_at_offset(env, agent, line, 0)
    expect_equal(env, "OVER_COUNT[0] with BOUND 0", await regs.read(monitor(OVER_COUNT, 0)), expected)
    await regs.write(monitor(OVER_COUNT, 0), 0)
    expect_equal(env, "OVER_COUNT[0] cleared", await regs.read(monitor(OVER_COUNT, 0)), 0)
    await regs.write(IRQ_STATUS, IRQ_BOUND_VIOLATION)
    expect_equal(env, "IRQ_STATUS[4] cleared", await regs.read(IRQ_STATUS) & IRQ_BOUND_VIOLATION, 0)
    await regs.write(IRQ_ENABLE, 0)


async def event_counters(env, checker):
    """Filter hits from the reference model, snoops and back-invalidations
    from the pins, idle and reclaimed slots from the schedule."""
    regs = env.regs
    await quiet(env)
    for name in ("FILTER_HITS", "SNOOPS_SENT", "BACK_INVALS"):
        await regs.write(COUNTERS[name], 0)
    since = env.cycle
    hits = 0
    lines = [shared_line(700 + index) for index in range(6)]
    steps = [(0, Req.READ_UNIQUE), (1, Req.READ_SHARED), (2, Req.READ_SHARED), (3, Req.CLEAN_UNIQUE),
             (0, Req.READ_SHARED), (1, Req.MAKE_UNIQUE)]
    for line in lines:
        for cluster, opcode in steps:
            agent = env.clusters[cluster]
            if opcode not in LEGAL[agent.state(line)]:
                continue
            hits += env.model.filter.entry(line) is not None
            store = tagged_line(0x50 + cluster, len(env.snoops), line) if opcode in STORING else None
            await cluster_step(env, cluster, opcode, line, store=store)
        hits += env.model.filter.entry(line) is not None
        await io_read_step(env, 2, address_of(line), LINE_BYTES)
    await quiet(env)
    expect_equal(env, "FILTER_HITS", await regs.read(FILTER_HITS), hits)
    expect_equal(env, "SNOOPS_SENT", await regs.read(SNOOPS_SENT), len(env.snoops_between(since)))

    # One filter set overfull: every new line evicts one with copies
    overfull = [shared_line(900 + FILTER_SETS * index) for index in range(12)]
    for index, line in enumerate(overfull):
        await cluster_step(env, index % NUM_CLUSTERS, Req.READ_SHARED, line)
        env.clusters[index % NUM_CLUSTERS].silent_evict(line)
    await quiet(env)
    rounds = {(snoop.snoop_id, snoop.line) for _, snoop in env.snoops_between(since) if snoop.snoop_id & 1}
    if len(rounds) < 4:
        env.fail(f"only {len(rounds)} back-invalidations in an overfull filter set")
    expect_equal(env, "BACK_INVALS", await regs.read(BACK_INVALS), len(rounds))
    expect_equal(env, "SNOOPS_SENT after back-invalidations", await regs.read(SNOOPS_SENT),
                 len(env.snoops_between(since)))

    # An idle home: every slot is idle and none is reclaimed
    await regs.write(IDLE_SLOTS, 0)
    await regs.write(RECLAIMED_SLOTS, 0)
    start = env.cycle
    await env.cycles(FRAMES * 32 * SLOT_CYCLES)
    idle = await regs.read(IDLE_SLOTS)
    slots = (env.cycle - start) // SLOT_CYCLES
    if abs(idle - slots) > 2:
        env.fail(f"IDLE_SLOTS counted {idle} of about {slots} idle slots")
    expect_equal(env, "RECLAIMED_SLOTS on an idle home", await regs.read(RECLAIMED_SLOTS), 0)

    # Backlogged AXI ports: the cluster and maintenance slots are idle and
    # reclaimed. Every slot admits one transaction unless it is idle and not
    # reclaimed, and the AXI pieces completed in the window differ from the
    # admissions by at most the 16 tracker entries.
    ports = [IoTraffic(env, port, [best_effort_line(64 * port + index) for index in range(24)], 610 + port,
                       workers=16) for port in range(NUM_IO_PORTS)]
    end = env.cycle + (FRAMES + 2) * 32 * SLOT_CYCLES
    tasks = [cocotb.start_soon(traffic.run(end)) for traffic in ports]
    await env.cycles(2 * 32 * SLOT_CYCLES)
    await regs.write(IDLE_SLOTS, 0)
    await regs.write(RECLAIMED_SLOTS, 0)
    start = env.cycle
    await env.cycles(FRAMES * 32 * SLOT_CYCLES)
    idle = await regs.read(IDLE_SLOTS)
    reclaimed = await regs.read(RECLAIMED_SLOTS)
    stop = env.cycle
    for task in tasks:
        await task
    slots = (stop - start) // SLOT_CYCLES
    completed = sum(1 for port in checker.ports for access in port.accesses
                    if access.end_cycle is not None and start <= access.end_cycle < stop)
    env.log.info(f"{slots} slots of backlogged AXI ports: {idle} idle, {reclaimed} reclaimed, "
                 f"{completed} AXI transactions completed")
    if idle < NON_AXI_SLOTS * FRAMES - 2:
        env.fail(f"IDLE_SLOTS {idle} below the {NON_AXI_SLOTS * FRAMES} cluster and maintenance slots")
    if reclaimed > idle + 1:
        env.fail(f"RECLAIMED_SLOTS {reclaimed} above IDLE_SLOTS {idle}")
    admitted = slots - (idle - reclaimed)
    if abs(completed - admitted) > 16 + 2:
        env.fail(f"{completed} AXI transactions completed, but the counters say {admitted} slots admitted one")


async def traffic_against_pins(env, checker):
    """Random traffic with the software bounds programmed, some of it on an
    overfull filter set. Every MAX_LATENCY agrees with the pins, no
    transaction is over its bound, SNOOPS_SENT and BACK_INVALS match the
    snoops at the pins, and a bound of one cycle on the AXI ports counts
    every one of their transactions."""
    regs = env.regs
    await quiet(env)
    await checker.program_bounds(env.model.regions)
    for requester in range(NUM_REQUESTERS):
        await regs.write(monitor(MAX_LATENCY, requester), 0)
        await regs.write(monitor(OVER_COUNT, requester), 0)
    checker.start()
    await regs.write(SNOOPS_SENT, 0)
    await regs.write(BACK_INVALS, 0)
    since = env.cycle
    lines = [shared_line(1200 + index) for index in range(8)]
    lines += [shared_line(1300 + FILTER_SETS * index) for index in range(10)]
    end = env.cycle + TRAFFIC_CYCLES
    agents = [ClusterTraffic(env, cluster, lines, 630 + cluster) for cluster in range(NUM_CLUSTERS)]
    agents += [IoTraffic(env, port, [best_effort_line(64 * port + index) for index in range(32)], 640 + port,
                         workers=16) for port in range(NUM_IO_PORTS)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in agents]
    for task in tasks:
        await task
    await quiet(env)
    checker.check()
    await checker.check_monitors()
    snoops = env.snoops_between(since)
    rounds = back_invalidation_rounds([(cluster, snoop) for cluster, snoop in snoops if snoop.snoop_id & 1])
    env.log.info(f"random traffic: {len(snoops)} snoops, {len(rounds)} back-invalidations")
    if not rounds:
        env.fail("the random traffic made no back-invalidation")
    expect_equal(env, "SNOOPS_SENT after random traffic", await regs.read(SNOOPS_SENT), len(snoops))
    expect_equal(env, "BACK_INVALS after random traffic", await regs.read(BACK_INVALS), len(rounds))

    # Every AXI transaction over a bound of one, while software keeps clearing the interrupt
    for port in range(NUM_IO_PORTS):
        await regs.write(monitor(BOUND, FIRST_IO_REQUESTER + port), 1)
        await regs.write(monitor(OVER_COUNT, FIRST_IO_REQUESTER + port), 0)
    since = env.cycle
    ports = [IoTraffic(env, port, [best_effort_line(64 * port + index) for index in range(32)], 650 + port,
                       workers=16) for port in range(NUM_IO_PORTS)]
    end = env.cycle + TRAFFIC_CYCLES // 2
    tasks = [cocotb.start_soon(traffic.run(end)) for traffic in ports]
    clears = 0
    while env.cycle < end:
        await regs.write(IRQ_STATUS, IRQ_BOUND_VIOLATION)
        clears += 1
    for task in tasks:
        await task
    await quiet(env)
    for port in range(NUM_IO_PORTS):
        done = [access for access in checker.ports[port].accesses
                if access.end_cycle is not None and access.address_cycle >= since]
        expect_equal(env, f"OVER_COUNT[{FIRST_IO_REQUESTER + port}] with a bound of 1",
                     await regs.read(monitor(OVER_COUNT, FIRST_IO_REQUESTER + port)), len(done))
        await regs.write(monitor(BOUND, FIRST_IO_REQUESTER + port), 0)
    env.log.info(f"{clears} clearing writes of IRQ_STATUS under bound violations")
    await regs.write(IRQ_STATUS, IRQ_BOUND_VIOLATION)


@cocotb.test()
async def test_monitors(dut):
    env = await start(dut, seed=61, watchdog=200_000)
    checker = LatencyChecker(env)
    await reset_values_and_access(env)
    await exact_latency(env, checker)
    await update_timing(env)
    await bound_violations(env)
    await event_counters(env, checker)
    env.track_model = False
    await traffic_against_pins(env, checker)
    expect_equal(env, "MAX_LATENCY of the maintenance engine", await env.regs.read(monitor(MAX_LATENCY, 8)), 0)
    await final_image(env, sample=128, rng=env.rng)

    # A reset in mid-traffic clears every monitor
    lines = [shared_line(1400 + index) for index in range(8)]
    end = env.cycle + 4000
    agents = [ClusterTraffic(env, cluster, lines, 660 + cluster) for cluster in range(NUM_CLUSTERS)]
    agents += [IoTraffic(env, port, [best_effort_line(64 * port + index) for index in range(32)], 670 + port,
                         workers=16) for port in range(NUM_IO_PORTS)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in agents]
    await env.cycles(600)
    held = [await env.regs.read(monitor(MAX_LATENCY, requester)) for requester in range(NUM_REQUESTERS)]
    if not any(held) or not await env.regs.read(monitor(BOUND, 0)):
        env.fail(f"nothing for the reset to clear: MAX_LATENCY {held}")
    await env.reset()
    for task in tasks:
        await task
    await env.regs.wait_init()
    await reset_values_and_access(env)
