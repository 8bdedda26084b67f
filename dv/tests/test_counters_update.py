"""When the counters take their events, and what reads and clearing writes see of them."""

import cocotb

from lib.latency import CLUSTER_ELIGIBLE, PIN_DELAY
from lib.maint import BUSY, CMD_START, DONE, MAINT_CMD, MAINT_ERRORS, MAINT_LINES, Maintenance, by_address
from lib.registers import BOUND, IDLE_SLOTS, OVER_COUNT, RECLAIMED_SLOTS, SNOOPS_SENT, STATUS
from lib.steps import UNMAPPED_BASE, cluster_step, expect_equal, shared_line, start
from model.encodings import FRAME_CYCLES, NUM_SLOTS, SLOT_CYCLES, Err, Req, line_of, reset_slot_owner, tagged_line
from model.maint_model import MaintOp
from test_monitors import ApbAccesses

# A read sees an event of cycle b from the access phase in b + 2 on, and a
# clearing write keeps an event of the cycle before its access phase
SEEN_AFTER = 2
KEPT_BEFORE = 1
# The one phase of a slot in which a read or a clear tells whether a slot
# event is folded two cycles after the slot start or one cycle later. The
# slot timing test checks that phase, this one keeps out of it.
FOLD_PHASE = 2
OUTSIDE_FOLD = [phase for phase in range(SLOT_CYCLES) if phase != FOLD_PHASE]

TIMING_TRIALS = 24
READS_PER_TRIAL = 6
PROBES = 24
# 0x100 slots and a few more, so the count carries into its second byte
CARRY_SLOTS = 0x100 + 8
COMMAND_LINES = 0x140
CLUSTER = 0


class SlotClock:
    """Slot starts in cycle numbers, from STATUS reads at every phase of a slot."""

    def __init__(self, frame_start):
        self.frame_start = frame_start

    def phase(self, cycle):
        return (cycle - self.frame_start) % SLOT_CYCLES

    def slot_of(self, cycle):
        return ((cycle - self.frame_start) % FRAME_CYCLES) // SLOT_CYCLES

    def next_start(self, cycle):
        return cycle + (self.frame_start - cycle) % SLOT_CYCLES

    def starts(self, first, last):
        """Slot starts from cycle first to cycle last, both included."""
        return list(range(self.next_start(first), last + 1, SLOT_CYCLES))


async def access(env, accesses, operation):
    """Run one APB transfer and return its value and the cycle of its access phase."""
    first = len(accesses.cycles)
    value = await operation
    return value, accesses.cycles[first]


async def find_slot_clock(env, accesses):
    candidates = set(range(FRAME_CYCLES))
    for attempt in range(64):
        status, cycle = await access(env, accesses, env.regs.read(STATUS))
        slot = (status >> 8) & (NUM_SLOTS - 1)
        candidates = {start for start in candidates
                      if SLOT_CYCLES * slot <= (cycle - start) % FRAME_CYCLES < SLOT_CYCLES * (slot + 1)}
        if len(candidates) == 1:
            return SlotClock(candidates.pop())
        await env.cycles(1 + attempt % 5)
    env.fail(f"STATUS reads leave {len(candidates)} frame phases open")


def window(clock, cleared, read):
    """Slot starts that a read in cycle read counts after a clearing write in cycle cleared."""
    return clock.starts(cleared - KEPT_BEFORE, read - SEEN_AFTER)


async def clear(env, accesses, clock, register, phases):
    """A clearing write whose access phase is one of the given slot phases."""
    for attempt in range(4 * SLOT_CYCLES):
        _, cycle = await access(env, accesses, env.regs.write(register, 0))
        if clock.phase(cycle) in phases:
            return cycle
        await env.cycles(1 + attempt % 2)
    env.fail(f"no clearing write of {register:#x} landed in the slot phases {sorted(phases)}")


async def idle_slot_timing(env, accesses, clock, phases):
    """On an idle home no owner is ever eligible, so every slot start is an
    IDLE_SLOTS event. Clears and reads in the given slot phases are checked
    against the exact count."""
    regs = env.regs
    cases = set()
    for trial in range(TIMING_TRIALS):
        cleared = await clear(env, accesses, clock, IDLE_SLOTS, {phases[trial % len(phases)]})
        cases.add(("write", clock.phase(cleared)))
        for _ in range(READS_PER_TRIAL):
            value, cycle = await access(env, accesses, regs.read(IDLE_SLOTS))
            if clock.phase(cycle) not in phases:
                continue
            expect_equal(env, f"IDLE_SLOTS read in slot phase {clock.phase(cycle)}, {cycle - cleared} cycles "
                         f"after a clear in slot phase {clock.phase(cleared)}", value,
                         len(window(clock, cleared, cycle)))
            cases.add(("read", clock.phase(cycle)))
    wanted = {(kind, phase) for kind in ("write", "read") for phase in phases}
    if not wanted <= cases:
        env.fail(f"the slot phases {sorted(wanted - cases)} were never met by a read or a write")


async def idle_slot_carry(env, accesses, clock):
    """Reads all the way while the count passes 0xFF, none of them torn."""
    regs = env.regs
    cleared = await clear(env, accesses, clock, IDLE_SLOTS, OUTSIDE_FOLD)
    reads = 0
    while True:
        value, cycle = await access(env, accesses, regs.read(IDLE_SLOTS))
        expected = len(window(clock, cleared, cycle))
        if clock.phase(cycle) != FOLD_PHASE:
            expect_equal(env, f"IDLE_SLOTS read {cycle - cleared} cycles after its clear", value, expected)
            reads += 1
        if expected >= CARRY_SLOTS:
            break
    env.log.info(f"{reads} reads of IDLE_SLOTS up to {CARRY_SLOTS:#x}")


async def probe_slots(env, accesses, clock):
    """ReadShared requests of cluster 0 at every offset of the frame. Each is
    eligible 3 cycles after it is on the pins and is admitted at the next
    slot start, in its own slot or in a reclaimed one. IDLE_SLOTS counts
    every other slot start, RECLAIMED_SLOTS the reclaimed admissions."""
    regs = env.regs
    agent = env.clusters[CLUSTER]
    line = shared_line(40)
    await env.quiesce()
    await env.cycles(64)
    cleared = await clear(env, accesses, clock, IDLE_SLOTS, OUTSIDE_FOLD)
    await clear(env, accesses, clock, RECLAIMED_SLOTS, OUTSIDE_FOLD)
    admissions = []
    for probe in range(PROBES):
        await env.cycles(5 * probe % 11 + 60)
        txn = await agent.run_request(Req.READ_SHARED, line)
        if not txn.with_data:
            env.fail(f"probe read of {line:#x} answered {txn.err.name}")
        agent.silent_evict(line)
        admissions.append(clock.next_start(txn.issue_cycle + CLUSTER_ELIGIBLE))
    await env.cycles(64)
    while True:
        idle, idle_read = await access(env, accesses, regs.read(IDLE_SLOTS))
        if clock.phase(idle_read) != FOLD_PHASE:
            break
    reclaimed = await regs.read(RECLAIMED_SLOTS)

    owned = [start for start in admissions if reset_slot_owner(clock.slot_of(start)) == CLUSTER]
    taken = [start for start in admissions if start not in owned]
    if not owned or not taken:
        env.fail(f"the probes met {len(owned)} own and {len(taken)} reclaimed slots, both are needed")
    expect_equal(env, f"IDLE_SLOTS after {PROBES} probes",
                 idle, len(window(clock, cleared, idle_read)) - len(owned))
    expect_equal(env, f"RECLAIMED_SLOTS after {PROBES} probes", reclaimed, len(taken))
    env.log.info(f"{len(owned)} probes in their own slot, {len(taken)} in reclaimed slots")


async def over_count_timing(env, accesses):
    """With BOUND[0] at 1 every request of cluster 0 counts in OVER_COUNT[0]
    at its completion d, one cycle before its last beat is on the pins."""
    regs = env.regs
    agent = env.clusters[CLUSTER]
    over = OVER_COUNT
    await regs.write(BOUND, 1)
    await regs.write(over, 0)
    cases = set()
    for trial in range(2 * SLOT_CYCLES):
        line = shared_line(48 + trial % 2)
        await env.quiesce()
        await env.cycles(40)
        _, cleared = await access(env, accesses, regs.write(over, 0))
        await env.cycles(trial // 2)
        txn = agent.request(Req.READ_SHARED, line)
        samples = []
        clearing = trial % 2 == 1
        while not txn.answered.is_set() or (not clearing and env.cycle < txn.end_cycle + 4):
            if clearing:
                _, cycle = await access(env, accesses, regs.write(over, 0))
                samples.append((cycle, None))
            else:
                value, cycle = await access(env, accesses, regs.read(over))
                samples.append((cycle, value))
        await txn.finished.wait()
        agent.silent_evict(line)
        done = txn.end_cycle - PIN_DELAY
        if clearing:
            last = samples[-1][0]
            kept = await regs.read(over)
            expect_equal(env, f"OVER_COUNT[0] after a clearing write {last - done} cycles after d", kept,
                         int(last - done <= KEPT_BEFORE))
            cases.add(("write", last - done))
        else:
            for cycle, value in samples:
                expect_equal(env, f"OVER_COUNT[0] read {cycle - done} cycles after d", value,
                             int(cycle >= done + SEEN_AFTER))
                cases.add(("read", cycle - done))
    await regs.write(BOUND, 0)
    wanted = {("write", 1), ("write", 2), ("read", 1), ("read", 2)}
    if not wanted <= cases:
        env.fail(f"the OVER_COUNT cases {sorted(wanted - cases)} were never reached")


async def snoop_count_timing(env, accesses):
    """A ReadShared of cluster 1 snoops cluster 0, the owner. SNOOPS_SENT
    takes the snoop as an event of the cycle it is on the pins."""
    regs = env.regs
    cases = set()
    for trial in range(2 * SLOT_CYCLES):
        line = shared_line(70 + trial)
        await cluster_step(env, 0, Req.READ_UNIQUE, line, store=tagged_line(0x82, trial, line))
        await env.quiesce()
        await env.cycles(trial // 2)
        await regs.write(SNOOPS_SENT, 0)
        clearing = trial % 2 == 1
        before = len(env.snoops)
        txn = env.clusters[1].request(Req.READ_SHARED, line)
        samples = []
        while len(env.snoops) == before or samples[-1][0] < env.snoops[before][1].cycle + (1 if clearing else 4):
            if clearing:
                _, cycle = await access(env, accesses, regs.write(SNOOPS_SENT, 0))
                samples.append((cycle, None))
            else:
                value, cycle = await access(env, accesses, regs.read(SNOOPS_SENT))
                samples.append((cycle, value))
        await txn.finished.wait()
        snooped = env.snoops[before][1].cycle
        if clearing:
            last = samples[-1][0]
            expect_equal(env, f"SNOOPS_SENT after a clear {last - snooped} cycles after the snoop",
                         await regs.read(SNOOPS_SENT), int(last - KEPT_BEFORE <= snooped))
            cases.add(("write", last - snooped))
        else:
            for cycle, value in samples:
                expect_equal(env, f"SNOOPS_SENT read {cycle - snooped} cycles after the snoop", value,
                             int(cycle - SEEN_AFTER >= snooped))
                cases.add(("read", cycle - snooped))
    wanted = {("write", 1), ("write", 2), ("read", 1), ("read", 2)}
    if not wanted <= cases:
        env.fail(f"the SNOOPS_SENT cases {sorted(wanted - cases)} were never reached")


async def maintenance_carry(env, accesses, clock):
    """A command over 0x140 lines in no region. Every line fails with cause 3.
    MAINT_LINES and MAINT_ERRORS only grow while the count passes 0xFF, and
    no more lines are done than slots have started since the start write."""
    maint = Maintenance(env)
    await maint.enable_done_irq()
    first = line_of(UNMAPPED_BASE)
    command = by_address(MaintOp.CLEAN_POC, first, first + COMMAND_LINES - 1)
    await maint.program(command)
    maint.watch.arm()
    _, started = await access(env, accesses, env.regs.write(MAINT_CMD, CMD_START))
    maint.start_cycle = env.cycle
    previous = {MAINT_LINES: 0, MAINT_ERRORS: 0}
    near_carry = 0
    while maint.watch.cycle is None:
        for register in (MAINT_LINES, MAINT_ERRORS):
            value, cycle = await access(env, accesses, env.regs.read(register))
            slots = len(clock.starts(started + 1, cycle))
            if not previous[register] <= value <= min(slots, COMMAND_LINES):
                env.fail(f"maintenance counter {register:#x} read {value:#x} in cycle {cycle}, after "
                         f"{previous[register]:#x} and {slots} slot starts since the start write")
            previous[register] = value
            near_carry += 0xF8 <= value <= 0x108
    await maint.wait_done(limit=10)
    lines, errors, low, high = await maint.counters()
    expect_equal(env, "MAINT_LINES and MAINT_ERRORS at the end", (lines, errors), (COMMAND_LINES, COMMAND_LINES))
    expect_equal(env, "first failing line", (low, high),
                 ((UNMAPPED_BASE & 0xFFFF_FFC0) | int(Err.DECODE), UNMAPPED_BASE >> 32))
    if near_carry < 4:
        env.fail(f"only {near_carry} counter reads near the carry into the second byte")
    env.log.info(f"{COMMAND_LINES:#x} failing lines, {near_carry} counter reads near the carry")

    # The next accepted start clears the counters, the error log and the error bit
    line = shared_line(60)
    await maint.start(by_address(MaintOp.CLEAN_POC, line, line))
    expect_equal(env, "MAINT_STATUS right after the next start", await maint.status(), BUSY)
    expect_equal(env, "counters and error log right after the next start", await maint.counters(), (0, 0, 0, 0))
    await maint.wait_done()
    expect_equal(env, "counters after the next command", await maint.counters(), (1, 0, 0, 0))
    expect_equal(env, "MAINT_STATUS after the next command", await maint.status(), DONE)


async def admission_phase(env):
    """Slot starts modulo 8 as admission shows them at the pins. A request
    that becomes eligible one cycle after a slot start waits longest."""
    agent = env.clusters[CLUSTER]
    line = shared_line(41)
    await agent.run_request(Req.READ_SHARED, line)
    agent.silent_evict(line)
    delays = {}
    for offset in range(2 * SLOT_CYCLES):
        await env.quiesce()
        await env.cycles(40 + (offset - env.cycle - 40) % SLOT_CYCLES)
        txn = await agent.run_request(Req.READ_SHARED, line)
        agent.silent_evict(line)
        delays.setdefault(txn.issue_cycle % SLOT_CYCLES, set()).add(txn.end_cycle - txn.issue_cycle)
    env.log.info(f"probe delays by issue cycle modulo 8: {delays}")
    longest = max(delays, key=lambda offset: max(delays[offset]))
    return (longest + CLUSTER_ELIGIBLE - 1) % SLOT_CYCLES


@cocotb.test()
async def test_counters_update(dut):
    """Slot counters, OVER_COUNT and the maintenance counters, read and
    cleared while they count, away from the one slot phase whose timing is
    in question."""
    env = await start(dut, seed=82, watchdog=60_000)
    accesses = ApbAccesses(env)
    clock = await find_slot_clock(env, accesses)
    env.log.info(f"frames start in cycles {clock.frame_start} modulo {FRAME_CYCLES}")
    expect_equal(env, "slot starts modulo 8 from admission at the pins and from STATUS",
                 await admission_phase(env), clock.frame_start % SLOT_CYCLES)
    await idle_slot_timing(env, accesses, clock, OUTSIDE_FOLD)
    await idle_slot_carry(env, accesses, clock)
    await probe_slots(env, accesses, clock)
    await over_count_timing(env, accesses)
    await snoop_count_timing(env, accesses)
    await maintenance_carry(env, accesses, clock)
    accesses.running = False
    env.finish()
