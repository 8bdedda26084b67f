"""A best-effort victim read raised to the key of a time-critical waiter."""

import random

import cocotb
from cocotb.triggers import RisingEdge, Timer

from lib.chain_cases import at_cycle, expect_no_timeouts
from lib.cluster_agent import SnoopPlan
from lib.latency import LatencyChecker
from lib.registers import ALL_REQUESTERS, LOCKED_WAYS, RegionSetting
from lib.steps import NONSHARED_BASE, NONSHARED_LIMIT, SHARED_BASE, SHARED_LIMIT, expect_equal, final_image, \
    shared_line, start
from model.encodings import FIRST_IO_REQUESTER, LINE_BYTES, Err, Req, State, address_of, line_of, tagged_line

SLC_SETS = 256
LOCKED = 0xFE
WRITER, UPGRADER, HOLDER = 3, 1, 2
READER_PORT, FILL_PORT = 1, 0
SETS = range(64, 192)
# The holder answers the upgrade's snoop with its last beat on the contract's edge
HOLD = 21
FILL_DELAYS = (0, 2, 4, 6, 8, 10)
ROUNDS = 2
SEED = 233


def regions():
    """As in DR-20: a time-critical line fills way 0 only, and best-effort
    fills may use way 0 only, so a best-effort fill of a set always evicts
    the time-critical line there."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                      way_mask=0x01),
        RegionSetting(4, NONSHARED_BASE, NONSHARED_LIMIT, ALL_REQUESTERS, shareable=False, time_critical=False),
    ]


def best_effort_line(set_index, number):
    return line_of(NONSHARED_BASE) + set_index + SLC_SETS * (1 + number % 3)


class RaisedVictimReads:
    """Counts the cycles in which an entry asks for a victim read while an
    entry waiting for the victim line has a key ahead of its own. This only
    tells that a trial reached the case."""

    def __init__(self, env):
        self.env = env
        tracker = env.dut.u_dut.u_core.u_tracker
        self.request = tracker.slc_req
        self.victim = tracker.slc_victim
        self.heir_ahead = tracker.sv_heir_ahead
        self.raised_cycles = 0

    async def run(self):
        while True:
            await RisingEdge(self.env.clock)
            await Timer(1, unit="ns")
            if not int(self.env.dut.rst_ni.value):
                continue
            if int(self.request.value) & int(self.victim.value) & int(self.heir_ahead.value):
                self.raised_cycles += 1


@cocotb.test()
async def test_victim_read_raised(dut):
    """L is dirty in the SLC and clean in clusters 1 and 2. Cluster 1's
    CleanUnique of L holds L while cluster 2 answers its snoop at the
    contract's edge, and the time-critical AXI read of L from port 1 is
    admitted behind it. AXI port 0's best-effort read of another line of L's
    set then evicts L, so the reader waits for L's victim read before its
    lookup. The reader must get L's value within its bound."""
    env = await start(dut, regions=regions(), seed=SEED, watchdog=150_000)
    env.track_model = False
    await env.regs.write(LOCKED_WAYS, LOCKED)
    env.model.locked_ways = LOCKED
    checker = LatencyChecker(env)
    await checker.program_bounds(env.model.regions)
    probe = RaisedVictimReads(env)
    cocotb.start_soon(probe.run())
    clusters, ports = env.clusters, env.ports

    rng = random.Random(env.seed)
    sets = rng.sample(SETS, ROUNDS * len(FILL_DELAYS))
    reached = 0
    number = 0
    for _ in range(ROUNDS):
        for fill_delay in rng.sample(FILL_DELAYS, len(FILL_DELAYS)):
            set_index = sets[number]
            line = shared_line(set_index)
            env.watch_lines([line])
            value = tagged_line(0x23, number, line)

            # L dirty in the SLC, clean in clusters 1 and 2
            await clusters[WRITER].read_unique(line, store=value)
            await clusters[WRITER].write_back(line)
            await clusters[UPGRADER].read_shared(line)
            await clusters[HOLDER].read_shared(line)
            await env.quiesce()
            expect_equal(env, f"trial {number}: sharers of L",
                         (clusters[UPGRADER].state(line), clusters[HOLDER].state(line)), (State.SC, State.SC))

            def hold(agent, snoop, line=line):
                if snoop.line == line and not snoop.snoop_id & 1:
                    return SnoopPlan(delay=HOLD, exact=True)
                return None
            clusters[HOLDER].snoop_hooks = [hold]
            raised_before = probe.raised_cycles

            # Upgrade, then the reader and the fill behind it
            upgrade = clusters[UPGRADER].request(Req.CLEAN_UNIQUE, line)
            await env.wait_until(lambda: upgrade.admit_credit_cycle is not None, 400,
                                 f"trial {number}: upgrade admitted")
            reader = cocotb.start_soon(ports[READER_PORT].read(address_of(line), LINE_BYTES, snoop=True))
            await at_cycle(env, env.cycle + 1 + fill_delay)
            fill = cocotb.start_soon(ports[FILL_PORT].read(address_of(best_effort_line(set_index, number)),
                                                           LINE_BYTES, snoop=False))
            await upgrade.finished.wait()
            result = await reader
            filled = await fill
            await env.quiesce()
            clusters[HOLDER].snoop_hooks = []

            # The filter still records cluster 1 as owner after it answered
            # cluster 2's SnpShared, so its CleanUnique is granted UD
            expect_equal(env, f"trial {number}: upgrade", (upgrade.err, upgrade.state, upgrade.with_data),
                         (Err.OKAY, State.UD, False))
            expect_equal(env, f"trial {number}: reader response", int(result.resp), 0)
            expect_equal(env, f"trial {number}: reader gets L's value", bytes(result.data) == value, True)
            expect_equal(env, f"trial {number}: fill response", int(filled.resp), 0)
            raised = probe.raised_cycles - raised_before
            if raised:
                reached += 1
            env.log.info(f"trial {number}: fill {fill_delay} cycles after the reader, victim read raised in "
                         f"{raised} cycles")
            for cluster in (UPGRADER, HOLDER):
                if clusters[cluster].state(line) in (State.SC, State.UC):
                    clusters[cluster].silent_evict(line)
                elif clusters[cluster].state(line) != State.I:
                    await clusters[cluster].write_back(line)
            number += 1

    env.log.info(f"victim read raised in {reached} of {number} trials")
    if reached == 0:
        env.fail("no trial had a time-critical waiter on a pending best-effort victim read")
    # A read that follows its port's last one within the retire allowance
    # has no pin latency, so its upper limit is held to the bound instead
    reader = FIRST_IO_REQUESTER + READER_PORT
    checker.check(minimum=number, requesters=[reader])
    for row in checker.rows():
        if row.requester == reader and (row.bound is None or row.upper > row.bound):
            env.fail(f"reader {row.what}: upper limit {row.upper}, bound {row.bound}")
    await checker.check_monitors()
    await expect_no_timeouts(env)
    await final_image(env, rng=rng)
