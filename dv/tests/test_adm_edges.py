"""TC_ENTRIES and region writes in the last cycles before the slot start they should reach."""

import cocotb

from lib.admission import TC_ENTRIES
from lib.registers import ALL_REQUESTERS, REGION, REGION_STRIDE, STATUS, RegionSetting
from lib.steps import start
from model.encodings import SLOT_CYCLES, Req, State, line_of, reset_slot_owner
from test_adm_entries import TC_BASE, admission_regions
from test_counters_update import access, find_slot_clock
from test_latency_worst_case import at_cycle
from test_monitors import ApbAccesses

# TC_ENTRIES writes k cycles before a slot start, 0 being in the slot start itself
LIMIT_LEADS = (3, 2, 1, 0)
# Cluster 0's field at 1 and at 2, the others at 2
ONE_FOR_CLUSTER_0 = 0xA9
TWO_FOR_CLUSTER_0 = 0xAA
# Region writes k cycles before a slot start
REGION_LEADS = (3, 2, 1, 0)
FLIP_BASE = 0x00A0_0000
FLIP_LIMIT = 0x00AF_FFFF


async def host_delay(env, accesses):
    """Cycles from a call of the APB host to the access phase of its write."""
    await at_cycle(env, env.cycle + 2)
    called = env.cycle
    _, cycle = await access(env, accesses, env.regs.read(STATUS))
    return cycle - called


async def write_at(env, accesses, delay, address, value, target):
    """An APB write whose access phase falls in cycle target, or None when
    the host missed it."""
    await at_cycle(env, target - delay)
    _, cycle = await access(env, accesses, env.regs.write(address, value))
    return cycle if cycle == target else None


def owned_start(clock, after):
    """The first slot start of cluster 0 at or after cycle after."""
    cycle = clock.next_start(after)
    while reset_slot_owner(clock.slot_of(cycle)) != 0:
        cycle += SLOT_CYCLES
    return cycle


class EdgeBench:
    """Cluster 0 with a time-critical read A held over its slot start S and
    a read B waiting, and the cycle of the first DRAM ARVALID of each line."""

    def __init__(self, env, accesses, clock, delay):
        self.env = env
        self.accesses = accesses
        self.clock = clock
        self.delay = delay
        self.agent = env.clusters[0]
        self.reads = {}
        accept = env.dram.accept_read

        def accepted(cycle, ident, address):
            self.reads.setdefault(line_of(address), env.dram.ar_since)
            accept(cycle, ident, address)

        env.dram.accept_read = accepted

    @classmethod
    async def create(cls, dut, regions, seed):
        env = await start(dut, regions=regions, seed=seed, watchdog=60_000)
        env.dram.slowest = True
        accesses = ApbAccesses(env)
        clock = await find_slot_clock(env, accesses)
        delay = await host_delay(env, accesses)
        return cls(env, accesses, clock, delay)

    async def trial(self, first, second, name, address, value, lead, lag, opening, what):
        """A on line first and B on line second around cluster 0's next own
        slot start S, with a write of value to register name at address in
        cycle S - lead that
        applies to admissions from the write's cycle + lag. When opening, the
        write lets B in, otherwise it keeps B out. Returns a message when B
        was admitted in the wrong slot, or None."""
        env = self.env
        slot = owned_start(self.clock, env.cycle + 80)

        # A alone in the reclaimed slot three slots before S. B is ready
        # before the slot ahead of S when the write opens, and only for S
        # when it closes.
        await at_cycle(env, slot - 3 * SLOT_CYCLES - 6)
        held = self.agent.request(Req.READ_SHARED, first)
        await at_cycle(env, slot - 18 if opening else slot - 6)
        waiting = self.agent.request(Req.READ_SHARED, second)
        written = await write_at(env, self.accesses, self.delay, address, value, slot - lead)
        if written is None:
            env.fail(f"{name} write missed cycle {slot - lead}")
        await held.finished.wait()
        await waiting.finished.wait()
        for txn in (held, waiting):
            if txn.line not in self.reads:
                env.fail(f"no DRAM read of {txn.line:#x}")
        if held.compack_cycle <= slot:
            env.fail(f"A was no longer live at the slot start in cycle {slot}")
        pipeline = self.reads[first] - (slot - 3 * SLOT_CYCLES)
        if not 0 < pipeline < SLOT_CYCLES:
            env.fail(f"A went to DRAM {pipeline} cycles after the slot it was meant for")
        admitted = self.reads[second] - pipeline
        applies = written + lag <= slot
        message = None
        what = f"{what} by a write {lead} cycles before the slot start in cycle {slot}"
        if opening:
            expected = slot if applies else slot + SLOT_CYCLES
            if admitted != expected:
                message = f"{what}: B admitted in cycle {admitted}, expected {expected}"
        elif applies and admitted <= slot:
            message = f"{what}: B admitted in cycle {admitted}, beside A at limit 1"
        elif not applies and admitted != slot:
            message = f"{what}: B admitted in cycle {admitted}, expected {slot}"
        for txn in (held, waiting):
            if self.agent.state(txn.line) in (State.SC, State.UC):
                self.agent.silent_evict(txn.line)
        return message


@cocotb.test()
async def test_adm_limit_edge(dut):
    """Cluster 0 holds a time-critical read A and has a second one, B,
    waiting on its limit when its own slot starts in cycle S. A TC_ENTRIES
    write in cycle w applies to admissions from w + 1, so raising the limit
    from 1 to 2 with w = S - 1 admits B at S, and with w = S one slot later.
    Lowering it from 2 to 1 with w = S - 1 keeps B out at S, and with w = S
    lets B in at S. Where B was admitted is read from its DRAM ARVALID,
    taking A's delay from admission to ARVALID, because A was admitted alone
    in a known slot."""
    bench = await EdgeBench.create(dut, admission_regions(), 472)
    env = bench.env
    regs = env.regs
    wrong = []
    line = line_of(TC_BASE) + 0x400
    for raising in (True, False):
        for lead in LIMIT_LEADS:
            await env.quiesce()
            await regs.write(TC_ENTRIES, ONE_FOR_CLUSTER_0 if raising else TWO_FOR_CLUSTER_0)
            message = await bench.trial(line, line + 1, "TC_ENTRIES", TC_ENTRIES,
                                        TWO_FOR_CLUSTER_0 if raising else ONE_FOR_CLUSTER_0, lead, 1, raising,
                                        f"limit {'raised' if raising else 'lowered'}")
            line += 2
            if message:
                wrong.append(message)
    await regs.write(TC_ENTRIES, TWO_FOR_CLUSTER_0)
    bench.accesses.running = False
    for message in wrong:
        env.log.error(message)
    if wrong:
        env.fail(f"{len(wrong)} TC_ENTRIES writes took effect in the wrong slot, first: {wrong[0]}")
    env.finish()


@cocotb.test()
async def test_adm_region_edge(dut):
    """A region write in cycle w applies to transactions admitted from
    w + 2, and a waiting head follows the table. Cluster 0 holds a
    time-critical read A at a limit of 1 and has a read B waiting in region
    4 when its own slot starts in cycle S. Turning region 4 best-effort with
    w = S - 2 admits B at S, with w = S - 1 one slot later. Turning it time
    critical again with w = S - 2 keeps B out at S, and with w = S - 1 lets
    B in at S. Slots are read from DRAM ARVALID as in the limit test."""
    flip = RegionSetting(4, FLIP_BASE, FLIP_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True)
    bench = await EdgeBench.create(dut, admission_regions() + [flip], 473)
    env = bench.env
    regs = env.regs
    await regs.write(TC_ENTRIES, ONE_FOR_CLUSTER_0)
    control = REGION + REGION_STRIDE * flip.index
    critical = 1 | (1 << 1) | (1 << 2) | (0xFF << 8) | (ALL_REQUESTERS << 16)
    relaxed = critical & ~(1 << 2)
    wrong = []
    held_line = line_of(TC_BASE) + 0x600
    waiting_line = line_of(FLIP_BASE) + 0x10
    for relaxing in (True, False):
        for lead in REGION_LEADS:
            await env.quiesce()
            await regs.write(control, critical if relaxing else relaxed)
            message = await bench.trial(held_line, waiting_line, "REGION_CTRL", control,
                                        relaxed if relaxing else critical, lead, 2, relaxing,
                                        f"region turned {'best-effort' if relaxing else 'time-critical'}")
            held_line += 1
            waiting_line += 1
            if message:
                wrong.append(message)
    await regs.write(TC_ENTRIES, TWO_FOR_CLUSTER_0)
    bench.accesses.running = False
    for message in wrong:
        env.log.error(message)
    if wrong:
        env.fail(f"{len(wrong)} region writes took effect in the wrong slot, first: {wrong[0]}")
    env.finish()
