"""Class and age order of contending transactions, seen at the pins."""

import cocotb

from lib.admission import TC_ENTRIES
from lib.cluster_agent import SnoopPlan
from lib.dram import READ_LIMIT
from lib.registers import ALL_REQUESTERS, SNOOP_TIMEOUT, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    expect_equal, final_image, shared_line, start
from model.encodings import FILTER_WAYS, LINE_BYTES, Err, Req, State, address_of, tagged_line

TWO_FOR_EVERY_CLUSTER = 0xAA
# Requests sent this far apart are admitted one per slot in the order sent
SPACING = 12
HOLD_MARGIN = 60
URGENT_RUN = 8
# A longer snoop contract lets the owners hold their answers until every
# read of the round is admitted
CONTRACT = 200
HOLD = CONTRACT - 20
RELEASE_AFTER = 4
PRIMER_MARGIN = 30
IDLE_BETWEEN = 300
READER = 0
OWNERS = (1, 2, 3)


def regions(way_mask=0xFF):
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                      way_mask=way_mask),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, ALL_REQUESTERS, shareable=True,
                      time_critical=False, way_mask=way_mask),
    ]


# DRAM read address order

async def dram_read_order(env):
    """Every cluster sends two time-critical reads, every AXI port one, and
    three AXI ports a best-effort read each, 15 transactions admitted one
    per slot while DRAM holds ARREADY low. None of the lines is cached
    anywhere, so each needs a DRAM read. Once ARREADY rises, the reads
    must go out time-critical first and oldest first within a class, with
    a best-effort read after at most 8 time-critical reads in a row."""
    await env.regs.write(TC_ENTRIES, TWO_FOR_EVERY_CLUSTER)
    plan = []
    for cluster in range(4):
        plan.append(("cluster", cluster, shared_line(7000 + cluster), True))
    for port in range(4):
        plan.append(("port", port, shared_line(7010 + port), True))
    for cluster in range(4):
        plan.append(("cluster", cluster, shared_line(7020 + cluster), True))
    for port in range(3):
        plan.append(("port", port, best_effort_line(7030 + port), False))
    order = {line: (index, urgent) for index, (_, _, line, urgent) in enumerate(plan)}

    dram = env.dram
    # The controller breaks its acceptance rule on purpose, and its reads
    # behind the held one may then take longer than 40 cycles
    dram.read_limit = 4 * READ_LIMIT
    dram.at_limit = True
    begin = env.cycle + 4
    dram.hold_reads_until = begin + SPACING * len(plan) + HOLD_MARGIN
    pending = []
    for kind, index, line, _ in plan:
        if kind == "cluster":
            pending.append(env.clusters[index].request(Req.READ_SHARED, line))
        else:
            pending.append(cocotb.start_soon(env.ports[index].read(address_of(line), LINE_BYTES, snoop=False)))
        await env.cycles(SPACING)
    for item in pending:
        if hasattr(item, "finished"):
            await item.finished.wait()
            expect_equal(env, f"read of {item.line:#x}", (item.err, item.with_data), (Err.OKAY, True))
        else:
            result = await item
            expect_equal(env, "AXI read response", int(result.resp), 0)

    issued = [(cycle, line) for cycle, _, line in dram.ar_log if line in order]
    if len(issued) != len(plan):
        env.fail(f"{len(issued)} DRAM reads of the {len(plan)} lines")
    held = [item for item in issued if item[0] < dram.hold_reads_until]
    if held:
        env.fail(f"DRAM took reads while ARREADY was held low: {held}")
    sequence = [order[line] for _, line in issued]
    env.log.info("AR order after the hold (send index, time critical): " +
                 ", ".join(f"{index}{'T' if urgent else 'B'}" for index, urgent in sequence))

    # The first read was already offered when the hold began, so the order
    # is judged from the second on
    offered, rest = sequence[0], sequence[1:]
    expect_equal(env, "read offered first", offered, (0, True))
    for urgent in (True, False):
        indices = [index for index, kind in rest if kind == urgent]
        expect_equal(env, f"{'time-critical' if urgent else 'best-effort'} reads in admission order",
                     indices, sorted(indices))
    urgent_waiting = sum(1 for _, urgent in rest if urgent)
    if urgent_waiting <= URGENT_RUN:
        env.fail(f"only {urgent_waiting} time-critical reads waited, so the best-effort turn is not reached")
    run, longest = 0, 0
    left = {True: urgent_waiting, False: len(rest) - urgent_waiting}
    for index, urgent in rest:
        if urgent:
            run += 1
            if left[False]:
                longest = max(longest, run)
        else:
            if left[True] and run < URGENT_RUN:
                env.deviation(f"best-effort read {index} went out after {run} time-critical reads in a row "
                              f"while {left[True]} time-critical reads still waited")
            run = 0
        left[urgent] -= 1
    env.log.info(f"longest run of time-critical reads with a best-effort read waiting: {longest}")
    if longest > URGENT_RUN:
        env.fail(f"{longest} time-critical DRAM reads in a row while a best-effort read waited, at most "
                 f"{URGENT_RUN} allowed")


# Data and response channels of one cluster

class HeldAnswers:
    """Hold every snoop of lines until all of them have arrived, then answer
    them together, each line its own skew cycles after the release."""

    def __init__(self, skews):
        self.skews = dict(skews)
        self.held = []
        self.release = None

    def hook(self, agent, snoop):
        if snoop.line not in self.skews or snoop.snoop_id & 1:
            return None
        self.held.append((agent, snoop))
        if len(self.held) < len(self.skews):
            return SnoopPlan(delay=HOLD, late=True, exact=True)
        self.release = snoop.cycle + RELEASE_AFTER
        for holder, held in self.held[:-1]:
            holder.move_answer(held, self.release + self.skews[held.line])
        return SnoopPlan(delay=RELEASE_AFTER + self.skews[snoop.line], late=True, exact=True)


async def channel_round(env, name, opcode, lines, primer, skews):
    """Cluster 0 sends opcode for every line, one per slot, and the owners
    answer together, so the requests of one class wait for the channel
    together. A primer read sent first holds cluster 0's lowest entry
    until all but the last request are admitted, so that the last and
    youngest request takes a lower entry than the older ones. The last
    beats or responses must still come in the order sent."""
    reader = env.clusters[READER]
    for number, line in enumerate(lines + [primer]):
        owner = OWNERS[number % len(OWNERS)]
        value = tagged_line(0x70 + owner, env.cycle & 0xFFFF, line)
        txn = await env.clusters[owner].read_unique(line, store=value)
        expect_equal(env, f"{name}: owner {owner} of {line:#x}", (txn.err, env.clusters[owner].state(line)),
                     (Err.OKAY, State.UD))
    held = HeldAnswers(zip(lines, skews))
    primer_delay = SPACING * len(lines) + PRIMER_MARGIN

    def hook(agent, snoop):
        if snoop.line == primer and not snoop.snoop_id & 1:
            return SnoopPlan(delay=primer_delay, late=True, exact=True)
        return held.hook(agent, snoop)
    for agent in env.clusters[1:]:
        agent.snoop_hooks = [hook]
    first = reader.request(Req.READ_SHARED, primer)
    await env.cycles(SPACING)
    txns = []
    for line in lines[:-1]:
        txns.append(reader.request(opcode, line))
        await env.cycles(SPACING)
    await first.finished.wait()
    if any(txn.answered.is_set() for txn in txns):
        env.fail(f"{name}: a request was answered before the primer")
    txns.append(reader.request(opcode, lines[-1]))
    for txn in txns:
        await txn.finished.wait()
    for agent in env.clusters[1:]:
        agent.snoop_hooks = []
    if len(held.held) != len(lines) or any(snoop.response_cycle < held.release for _, snoop in held.held):
        env.fail(f"{name}: the answers were not held together")
    for txn in txns:
        expect_equal(env, f"{name}: {opcode.name} of {txn.line:#x}", txn.err, Err.OKAY)

    # Tracker entries from the snoop identifiers: the youngest must sit
    # below an older one, or the round does not tell age from entry order
    entries = {snoop.line: snoop.snoop_id >> 1 for _, snoop in held.held}
    order_entries = [entries[txn.line] for txn in txns]
    if order_entries[-1] > min(order_entries[:-1]):
        env.fail(f"{name}: entries {order_entries} in admission order, the youngest is not below an older one")
    ends = sorted((txn.end_cycle, index) for index, txn in enumerate(txns))
    served = [index for _, index in ends]
    env.log.info(f"{name}: entries {order_entries}, skews {list(skews)}, served in order {served}, ends "
                 f"{[cycle for cycle, _ in ends]}")
    if len({cycle for cycle, _ in ends}) != len(ends):
        env.fail(f"{name}: two responses ended in one cycle on one channel")
    if served != sorted(served):
        env.deviation(f"{name}: a later admission of the same class finished first, order {served} with "
                      f"entries {order_entries} and skews {list(skews)} (answers released together in cycle "
                      f"{held.release})")
    for line in lines + [primer]:
        if reader.state(line) in (State.SC, State.UC, State.UCE):
            reader.silent_evict(line)


async def channel_order(env):
    await env.regs.write(SNOOP_TIMEOUT, CONTRACT)
    await env.regs.write(TC_ENTRIES, TWO_FOR_EVERY_CLUSTER)
    for agent in env.clusters:
        agent.compack_delay = (1, 2)
    number = 0
    for skews in ((0, 0, 0), (0, 1, 2), (0, 0, 1), (0, 0, 0)):
        # Three best-effort reads (reserved, reserved, pool entry)
        lines = [best_effort_line(7100 + 4 * number + index) for index in range(4)]
        env.watch_lines(lines)
        await channel_round(env, f"best-effort data {number}", Req.READ_SHARED, lines[:3], lines[3], skews)
        await env.cycles(IDLE_BETWEEN)
        # Two time-critical reads in the two reserved entries
        lines = [shared_line(7100 + 4 * number + index) for index in range(3)]
        env.watch_lines(lines)
        await channel_round(env, f"time-critical data {number}", Req.READ_SHARED, lines[:2], lines[2], skews[:2])
        await env.cycles(IDLE_BETWEEN)
        # Three best-effort MakeUniques on the dataless response channel
        lines = [best_effort_line(7200 + 4 * number + index) for index in range(4)]
        env.watch_lines(lines)
        await channel_round(env, f"best-effort response {number}", Req.MAKE_UNIQUE, lines[:3], lines[3], skews)
        await env.cycles(IDLE_BETWEEN)
        number += 1


# Lookups released in one cycle

FILTER_SETS = 512
# One holder for each victim line, so that both answers can come in one
# cycle. Either each holder allocates in the other's set, so that the two
# back-invalidations swap entries when the holders swap, or cluster 2
# allocates in both sets with best-effort reads.
HOLDER_PAIRS = ((3, 2), (2, 3))
FILLER = 2
LOOKUP_ROUNDS = [
    (True, True, "crossed"), (False, False, "crossed"), (False, True, "crossed"), (False, True, "filler"),
]
# Cluster 1's reserved entries lie above cluster 0's, so the older waiter
# comes from cluster 1
OLDER, YOUNGER = 1, 0


async def lookup_round(env, number, older_urgent, younger_urgent, holders, allocation):
    """Lines V1 and V2 head two full filter sets, held by clusters 3 and 2
    in either order, and allocation tells who evicts them.
    Two reads of new lines evict them, and the holders keep both
    back-invalidation answers. Cluster 1's ReadShared of V1 and then
    cluster 0's ReadShared of V2 queue behind them. Both answers then come
    in one cycle, so the two waiters ask for the lookup together. Their
    lines are in no SLC way, so the order of their DRAM reads on AR shows
    the order of their lookups. The older must go first unless only the
    younger is time critical."""
    allocators = holders[::-1] if allocation == "crossed" else (FILLER, FILLER)
    rows = []
    for which, urgent in ((0, older_urgent), (1, younger_urgent)):
        index = 7300 + 2 * number + which
        line_at = shared_line if urgent else best_effort_line
        newcomer_at = line_at if allocation == "crossed" else best_effort_line
        rows.append([line_at(index + FILTER_SETS * way) for way in range(FILTER_WAYS)] +
                    [newcomer_at(index + FILTER_SETS * FILTER_WAYS)])
    victims = [row[0] for row in rows]
    env.watch_lines(victims)
    for holder, row in zip(holders, rows):
        txn = await env.clusters[holder].read_shared(row[0])
        expect_equal(env, f"lookup round {number}: holder of {row[0]:#x}", (txn.err, txn.state), (Err.OKAY, State.UC))
        for line in row[1:FILTER_WAYS]:
            await env.clusters[FILLER].read_shared(line)
            env.clusters[FILLER].silent_evict(line)

    held = []

    def hold(agent, snoop):
        if snoop.line in victims and snoop.snoop_id & 1:
            held.append((agent, snoop))
            return SnoopPlan(delay=HOLD, late=True, exact=True)
        return None
    for holder in holders:
        env.clusters[holder].snoop_hooks = [hold]
    allocations = []
    for allocator, row in zip(allocators, rows):
        allocations.append(env.clusters[allocator].request(Req.READ_SHARED, row[-1]))
        await env.cycles(SPACING)
    await env.wait_until(lambda: len(held) == 2, 400, f"lookup round {number}: both back-invalidations")
    waiters = []
    for cluster, victim in ((OLDER, victims[0]), (YOUNGER, victims[1])):
        waiters.append(env.clusters[cluster].request(Req.READ_SHARED, victim))
        await env.cycles(SPACING)
    await env.wait_until(lambda: all(txn.admit_credit_cycle is not None for txn in waiters), 400,
                         f"lookup round {number}: both waiters admitted")
    release = env.cycle + RELEASE_AFTER
    for agent, snoop in held:
        agent.move_answer(snoop, release)
    mark = env.cycle
    for txn in waiters + allocations:
        await txn.finished.wait()
    for holder in holders:
        env.clusters[holder].snoop_hooks = []
    if any(snoop.response_cycle != release for _, snoop in held):
        env.fail(f"lookup round {number}: the answers did not come together in cycle {release}: "
                 f"{[(agent.index, snoop.cycle, snoop.response_cycle) for agent, snoop in held]}")
    for txn in waiters:
        expect_equal(env, f"lookup round {number}: ReadShared of {txn.line:#x}", (txn.err, txn.with_data),
                     (Err.OKAY, True))
    reads = [(cycle, ident, line) for cycle, ident, line in env.dram.ar_log if cycle >= mark and line in victims]
    if len(reads) != 2:
        env.fail(f"lookup round {number}: expected one DRAM read of each victim line, seen {reads}")
    order = [victims.index(line) for _, _, line in reads]
    entries = [ident for _, ident, _ in sorted(reads, key=lambda item: victims.index(item[2]))]
    env.log.info(f"lookup round {number}: holders {holders}, {allocation} allocations, older "
                 f"{'urgent' if older_urgent else 'best-effort'} in entry {entries[0]}, younger {'urgent' if younger_urgent else 'best-effort'} in entry {entries[1]}, "
                 f"answers in {release}, DRAM reads (cycle, ARID, line) {reads}")
    if entries[1] > entries[0]:
        env.fail(f"lookup round {number}: the younger waiter is in entry {entries[1]}, above the older's "
                 f"{entries[0]}, so the round does not tell age from entry order")
    expected = [1, 0] if younger_urgent and not older_urgent else [0, 1]
    if order != expected:
        env.deviation(f"lookup round {number}: DRAM reads in the order {order} (0 = older waiter), expected "
                      f"{expected}")
    for cluster, txn in zip((OLDER, YOUNGER) + allocators, waiters + allocations):
        if env.clusters[cluster].state(txn.line) in (State.SC, State.UC):
            env.clusters[cluster].silent_evict(txn.line)


async def lookup_order(env):
    await env.regs.write(SNOOP_TIMEOUT, CONTRACT)
    number = 0
    for older_urgent, younger_urgent, allocation in LOOKUP_ROUNDS:
        for holders in HOLDER_PAIRS:
            await lookup_round(env, number, older_urgent, younger_urgent, holders, allocation)
            await env.cycles(IDLE_BETWEEN)
            number += 1


@cocotb.test()
async def test_age_order(dut):
    """+case=dram_read: the DRAM read address channel under a backlog of
    both classes. +case=lookup: two waiters released to the lookup in one
    cycle. +case=channels: one cluster's data and response channels, with
    the answers of one class released together."""
    case = cocotb.plusargs.get("case", "dram_read")
    if case == "dram_read":
        env = await start(dut, regions=regions(way_mask=0), seed=631, watchdog=40_000)
        env.track_model = False
        await dram_read_order(env)
    elif case == "lookup":
        env = await start(dut, regions=regions(way_mask=0), seed=671, watchdog=60_000)
        env.track_model = False
        await lookup_order(env)
    elif case == "channels":
        env = await start(dut, regions=regions(), seed=641, watchdog=80_000)
        env.track_model = False
        await channel_order(env)
    else:
        raise ValueError(f"unknown case {case}")
    await final_image(env)
