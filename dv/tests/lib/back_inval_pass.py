"""Back-invalidations on a chain: the line they take and pass on.

Every trial fills one filter set with eight lines that cluster 0 reads, so
that cluster 2's read of a ninth line of the set evicts the first one (V)
and back-invalidates it. The shared region fills no SLC way in these tests,
so every line that the chain does not pass on is read from DRAM, and the
reads of V are counted at the pins and where the tracker asks for them."""

import dataclasses

import cocotb

from model.encodings import Err, Req, initial_line, tagged_line

from .chain_cases import at_cycle
from .cluster_agent import SnoopPlan
from .line_reads import LineReads
from .setstress import FILTER_SETS
from .steps import expect_equal, shared_line, standard_regions, start

OWNER, AHEAD, EVICTOR, READER = 0, 1, 2, 3
# The eight clusters' slots repeat every 64 cycles, so eight start phases
# 8 cycles apart give every admission order of the requests of one trial.
PHASES = range(0, 64, 8)


def no_fill_regions():
    regions = standard_regions()
    regions[0] = dataclasses.replace(regions[0], way_mask=0)
    return regions


async def start_no_fill(dut, seed):
    env = await start(dut, regions=no_fill_regions(), seed=seed, watchdog=400_000)
    env.track_model = False
    env.dram.slowest = True
    reads = LineReads(env)
    cocotb.start_soon(reads.run())
    return env, reads


def set_lines(base):
    return [shared_line(base + FILTER_SETS * way) for way in range(9)]


def fill_value(base, line):
    return tagged_line(0x40 + (base & 0x3F), 0, line)


async def fill_set(env, base, lines, dirty):
    """Cluster 0 reads the first eight lines, and stores to each when dirty."""
    for line in lines[:8]:
        if dirty:
            await env.clusters[OWNER].run_request(Req.READ_UNIQUE, line, store=fill_value(base, line))
        else:
            await env.clusters[OWNER].run_request(Req.READ_SHARED, line)
    env.watch_lines(lines)


def answer_late(line, back):
    """Snoops of line, of back-invalidations or of own rounds, answered on the
    contract's edge, so that the chain stays long enough to join."""
    def plan(agent, snoop):
        if snoop.line != line or bool(snoop.snoop_id & 1) != back:
            return None
        return SnoopPlan(delay=21, exact=True)
    return plan


def back_snoops(env, line, start):
    return [snoop for _, snoop in env.snoops_between(start, None, line) if snoop.snoop_id & 1]


class Counts:
    """Reads of one line from a start point on."""

    def __init__(self, env, reads, line):
        self.env, self.reads, self.line = env, reads, line
        self.pins = env.dram.reads_by_line.get(line, 0)
        self.home = reads.reads(line)

    def check(self, what, expected):
        pins = self.env.dram.reads_by_line.get(self.line, 0) - self.pins
        home = self.reads.reads(self.line) - self.home
        expect_equal(self.env, f"{what}: DRAM reads of V at the pins", pins, expected)
        expect_equal(self.env, f"{what}: DRAM and SLC reads of V asked by the tracker", home, expected)


async def run_chain(env, reads, base, phase, ahead_opcode, ahead_store, dirty_fill, read_error=False):
    """One trial. The entry ahead (cluster 1) is optional. With read_error
    every DRAM read of V fails, and both requests of V must answer ErrData.
    Returns what the checks need: V, the requests, the counts and the first
    back-invalidation snoop of V."""
    lines = set_lines(base)
    victim = lines[0]
    await fill_set(env, base, lines, dirty_fill)
    if ahead_opcode is not None and not dirty_fill:
        # The filter keeps cluster 0 as owner, so the entry ahead snoops it,
        # gets nothing and reads DRAM
        env.clusters[OWNER].silent_evict(victim)
    counts = Counts(env, reads, victim)
    if read_error:
        env.dram.read_errors.add(victim)
    env.clusters[OWNER].snoop_hooks = [answer_late(victim, back=False)]
    for agent in env.clusters:
        agent.snoop_hooks.append(answer_late(victim, back=True))

    begin = env.cycle - env.cycle % 64 + 64 + phase
    await at_cycle(env, begin)
    start = env.cycle
    ahead = None
    if ahead_opcode is not None:
        ahead = env.clusters[AHEAD].request(ahead_opcode, victim, store=ahead_store)
    evictor = env.clusters[EVICTOR].request(Req.READ_SHARED, lines[8])
    reader = env.clusters[READER].request(Req.READ_SHARED, victim)
    for txn in (ahead, evictor, reader):
        if txn is not None:
            await txn.finished.wait()
            expected = Err.DATA if read_error and txn.line == victim else Err.OKAY
            expect_equal(env, f"phase {phase}: {txn.opcode.name} of {txn.line:#x} error", txn.err, expected)
    env.dram.read_errors.discard(victim)
    for agent in env.clusters:
        agent.snoop_hooks = []
    back = back_snoops(env, victim, start)
    return victim, ahead, reader, counts, (back[0] if back else None)


def behind_back_invalidation(reader, back):
    """The reader answered after the back-invalidation's round ended, so it
    waited behind it on V."""
    return back is not None and back.response_cycle is not None and reader.end_cycle > back.response_cycle


def expect_initial(env, what, txn, line):
    expect_equal(env, f"{what} gets the DRAM line", txn.data == initial_line(line), True)
