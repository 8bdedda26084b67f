"""Lookup requests that wait for their grant while their line becomes a victim."""

import cocotb

from lib.admission import TC_ENTRIES
from lib.cluster_agent import COMPACK_CONTRACT, SnoopPlan
from lib.registers import ALL_REQUESTERS, SNOOP_TIMEOUT, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, best_effort_line, cluster_step, \
    expect_equal, final_image, shared_line, start
from model.encodings import LINE_BYTES, Err, Req, State, address_of, tagged_line

# Fills of the one-way region all go into SLC way 0
ONE_WAY_BASE = SHARED_BASE + 0x8_0000
ONE_WAY_LIMIT = SHARED_BASE + 0xF_FFFF
ONE_WAY_INDEX = (ONE_WAY_BASE - SHARED_BASE) // 64

# Lines this far apart share a filter set, or an SLC set, at both sizes
FILTER_SETS = 512
SLC_SETS = 256
FILTER_WAYS = 8

# The snoop contract is raised so that the heads' rounds stay open until
# every waiter is admitted, one per slot
CONTRACT = 250
HOLD = CONTRACT - 20
SPACING = 10
SETTLE = 40
TRIAL_LIMIT = 3000
TWO_FOR_EVERY_CLUSTER = 0xAA

# Answer of the skewed snoops after the first one, in cycles
SLC_SKEWS = range(7)
# Answer of the back-invalidation that releases the evicting read, and of
# the round ahead of the youngest waiter, after the other heads' answers.
# Near a taker offset of 6 the evicting lookup runs while the waiter still
# waits for its grant behind the four time-critical reads, and above it the
# waiter is already in the lookup pipeline.
FILTER_OFFSETS = [(taker, waiter) for taker in range(4, 8) for waiter in range(-8, -2)]


def regions():
    return [
        RegionSetting(0, SHARED_BASE, ONE_WAY_BASE - 1, ALL_REQUESTERS, shareable=True, time_critical=True),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, ALL_REQUESTERS, shareable=True,
                      time_critical=False),
        RegionSetting(2, ONE_WAY_BASE, ONE_WAY_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                      way_mask=0x01),
    ]


def one_way_line(index):
    return shared_line(ONE_WAY_INDEX + index)


class HeldRounds:
    """Snoops of the heads' rounds, and of the back-invalidations of
    back_lines, held until the test answers them."""

    def __init__(self, lines, back_lines=()):
        self.lines = set(lines)
        self.back_lines = set(back_lines)
        self.held = {}

    def hook(self, agent, snoop):
        wanted = self.back_lines if snoop.snoop_id & 1 else self.lines
        if snoop.line not in wanted or snoop.line in self.held:
            return None
        self.held[snoop.line] = (agent, snoop)
        return SnoopPlan(delay=HOLD, late=True, exact=True)

    def answer(self, line, cycle):
        agent, snoop = self.held[line]
        agent.move_answer(snoop, cycle)


def hold_rounds(env, held):
    for agent in env.clusters:
        agent.snoop_hooks = [held.hook]
        agent.compack_delay = (1, 1)


def normal_rounds(env):
    for agent in env.clusters:
        agent.snoop_hooks = []
        agent.compack_delay = (1, COMPACK_CONTRACT)


async def slc_trial(env, number, skew):
    """Clusters 0 to 3 each hold one of M, A, B and V shared with the next
    cluster, and V is dirty in SLC way 0 of the one-way region. Each
    cluster sends CleanUnique of its line, and an AXI read of each line
    waits behind it: port 1 on A, port 2 on B, port 3 on V and port 0 on
    M, in that order. The snoop of M is answered first and those of A, B
    and V skew cycles later. The read of M misses the SLC and makes V the
    victim of its fill, while the read of V, the youngest, may still wait
    for its lookup grant behind the reads of A and B. It must return the
    value in the SLC."""
    index = 1 + number
    m_line = one_way_line(index)
    v_line = one_way_line(index + SLC_SETS)
    a_line = shared_line(16 + 2 * index)
    b_line = shared_line(17 + 2 * index)
    lines = [m_line, a_line, b_line, v_line]
    env.watch_lines(lines)
    env.track_model = True

    await cluster_step(env, 0, Req.READ_SHARED, m_line)
    await cluster_step(env, 1, Req.READ_SHARED, m_line)
    value = tagged_line(0x90, number, v_line)
    await cluster_step(env, 3, Req.READ_UNIQUE, v_line, store=value)
    await cluster_step(env, 3, Req.WRITE_BACK_FULL, v_line)
    await cluster_step(env, 3, Req.READ_SHARED, v_line)
    await cluster_step(env, 0, Req.READ_SHARED, v_line)
    await cluster_step(env, 1, Req.READ_SHARED, a_line)
    await cluster_step(env, 2, Req.READ_SHARED, a_line)
    await cluster_step(env, 2, Req.READ_SHARED, b_line)
    await cluster_step(env, 3, Req.READ_SHARED, b_line)
    await env.quiesce()
    env.track_model = False

    held = HeldRounds(lines)
    hold_rounds(env, held)
    heads = [env.clusters[cluster].request(Req.CLEAN_UNIQUE, line) for cluster, line in enumerate(lines)]
    await env.cycles(SPACING * len(heads))
    readers = {}
    for port, line in ((1, a_line), (2, b_line), (3, v_line), (0, m_line)):
        readers[line] = cocotb.start_soon(env.ports[port].read(address_of(line), LINE_BYTES, snoop=True))
        await env.cycles(SPACING)
    await env.cycles(SETTLE)
    if len(held.held) != len(lines):
        env.fail(f"trial {number}: {len(held.held)} of {len(lines)} head rounds held")
    release = env.cycle + 2
    held.answer(m_line, release)
    for line in (a_line, b_line, v_line):
        held.answer(line, release + skew)
    normal_rounds(env)

    for head in heads:
        await head.finished.wait()
        if head.err != Err.OKAY or head.state not in (State.UC, State.UD):
            env.fail(f"trial {number} CleanUnique of {head.line:#x} answered {head.err.name} {head.state.name}")
    results = {}
    for line, task in readers.items():
        results[line] = await task
        expect_equal(env, f"trial {number} AXI read response of {line:#x}", int(results[line].resp), 0)
    expect_equal(env, f"trial {number} read of V returns its written value", results[v_line].data, value)


def filter_line(index, way, urgent=True):
    return (shared_line if urgent else best_effort_line)(index + FILTER_SETS * way)


async def filter_trial(env, number, taker_offset, waiter_offset):
    """Filter set S holds M in way 0, V in way 1 and six filler lines. V is
    best-effort and shared by clusters 3 and 0. Cluster 3 sends ReadUnique
    of V, which stores into V once granted, and cluster 2's ReadShared of V
    (E) waits behind it. Four CleanUniques of lines A to D each have an
    AXI read waiting behind them. A read of a ninth line N evicts M, whose
    back-invalidation is held, and cluster 0's ReadShared of M (F) waits
    for it. The heads of A to D are answered together, the
    back-invalidation of M and the head of V at the given offsets from
    them. F then evicts V from the filter while E waits for its lookup
    grant behind the four time-critical reads. E must wait for the
    back-invalidation of V and return cluster 3's store. Returns whether
    the back-invalidation of V met E in flight."""
    index = 2 + 5 * number
    m_line = filter_line(index, 0)
    v_line = filter_line(index, 1, urgent=False)
    fillers = [filter_line(index, way) for way in range(2, FILTER_WAYS)]
    n_line = filter_line(index, FILTER_WAYS)
    others = [shared_line(index + 1 + offset) for offset in range(4)]
    env.watch_lines([m_line, v_line, n_line] + fillers + others)
    env.track_model = True

    # M, V and the fillers take the ways of S in order
    await cluster_step(env, 2, Req.READ_SHARED, m_line)
    await cluster_step(env, 3, Req.READ_SHARED, v_line)
    await cluster_step(env, 0, Req.READ_SHARED, v_line)
    for line in fillers:
        await cluster_step(env, 1, Req.READ_SHARED, line)
        env.clusters[1].silent_evict(line)
    for offset, line in enumerate(others):
        await cluster_step(env, offset, Req.READ_SHARED, line)
        await cluster_step(env, (offset + 1) % 4, Req.READ_SHARED, line)
    await env.quiesce()
    env.track_model = False

    held = HeldRounds(others + [v_line], back_lines=[m_line])
    hold_rounds(env, held)
    value = tagged_line(0x91, number, v_line)
    heads = [env.clusters[offset].request(Req.CLEAN_UNIQUE, line) for offset, line in enumerate(others)]
    heads.append(env.clusters[3].request(Req.READ_UNIQUE, v_line, store=value))
    await env.cycles(SPACING * len(heads))
    evicting = env.clusters[1].request(Req.READ_SHARED, n_line)
    await env.wait_until(lambda: m_line in held.held, TRIAL_LIMIT, f"trial {number}: back-invalidation of M")
    taker = env.clusters[0].request(Req.READ_SHARED, m_line)
    await env.cycles(SPACING)
    readers = []
    for port, line in enumerate(others):
        readers.append(cocotb.start_soon(env.ports[port].read(address_of(line), LINE_BYTES, snoop=True)))
        await env.cycles(SPACING)
    waiter = env.clusters[2].request(Req.READ_SHARED, v_line)
    await env.cycles(SPACING + SETTLE)
    if len(held.held) != len(others) + 2:
        env.fail(f"trial {number}: {len(held.held)} of {len(others) + 2} rounds held")
    release = env.cycle + 2
    held.answer(m_line, release + taker_offset)
    for line in others:
        held.answer(line, release)
    held.answer(v_line, release + waiter_offset)
    normal_rounds(env)

    for txn in [evicting, taker, waiter] + heads:
        await txn.finished.wait()
        if txn.err != Err.OKAY:
            env.fail(f"trial {number}: {txn.opcode.name} of {txn.line:#x} answered {txn.err.name}")
    for task in readers:
        result = await task
        expect_equal(env, f"trial {number} AXI read response", int(result.resp), 0)
    expect_equal(env, f"trial {number} read of V returns the value stored before it", waiter.data, value)

    # A back-invalidation of V that took cluster 3's copy while E was in
    # flight must have been answered before E's data
    back = [snoop for cluster, snoop in env.snoops
            if cluster == 3 and snoop.line == v_line and snoop.snoop_id & 1
            and waiter.issue_cycle <= snoop.cycle <= waiter.end_cycle]
    for snoop in back:
        if snoop.response_cycle is None or snoop.response_cycle >= waiter.end_cycle:
            env.fail(f"trial {number}: E ended in cycle {waiter.end_cycle} before cluster 3 answered the "
                     f"back-invalidation of V sent in cycle {snoop.cycle}")
    return bool(back)


@cocotb.test()
async def test_held_lookup_slc_victim(dut):
    """Runs the SLC trial at every skew from 0 to 6 cycles. The scoreboard
    also checks every read and the final image."""
    env = await start(dut, regions=regions(), seed=951, watchdog=200_000)
    await env.regs.write(SNOOP_TIMEOUT, CONTRACT)
    for number, skew in enumerate(SLC_SKEWS):
        await slc_trial(env, number, skew)
    await env.regs.write(SNOOP_TIMEOUT, 24)
    await final_image(env)


@cocotb.test()
async def test_held_lookup_filter_victim(dut):
    """Runs the filter trial at every pair of offsets. The back-invalidation
    of V must meet E in flight in at least one trial, or the case was not
    reached. The scoreboard also checks every read and the final image."""
    env = await start(dut, regions=regions(), seed=952, watchdog=400_000)
    await env.regs.write(SNOOP_TIMEOUT, CONTRACT)
    await env.regs.write(TC_ENTRIES, TWO_FOR_EVERY_CLUSTER)
    met = []
    for number, (taker_offset, waiter_offset) in enumerate(FILTER_OFFSETS):
        if await filter_trial(env, number, taker_offset, waiter_offset):
            met.append((taker_offset, waiter_offset))
    env.log.info(f"the back-invalidation of V met E in flight at offsets {met}")
    if not met:
        env.fail("in no trial did the back-invalidation of V meet the read of V in flight")
    await env.regs.write(SNOOP_TIMEOUT, 24)
    await final_image(env)
