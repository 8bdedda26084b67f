"""Long random same-line chains under filter set pressure, with DRAM reads counted per chain."""

import random

import cocotb

from lib.axi_bursts import attach
from lib.chain_cases import expect_no_timeouts, normal_timing, sometimes_late
from lib.latency import LatencyChecker, saturate
from lib.registers import ALL_REQUESTERS, CLUSTERS, RegionSetting
from lib.setstress import back_invalidation_rounds, set_lines
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    final_image, start
from lib.traffic import ClusterTraffic
from model.encodings import Req, State

CYCLES = 20_000
LINES = 10
# The first lines are picked this many times as often, so that chains grow
# on them while the others keep the filter set overfull
HOT_LINES = 3
HOT_WEIGHT = 5
IO_LINES = 64
LATE_SHARE = 0.7
LONG_CHAIN = 4
MIN_REQUESTS = 100
RESPONSE_STAGES = 4

# Only requests that leave the whole line with their entry, so that every
# entry passes the line to the next (Interface, "Where requests meet")
KEEPING = {
    State.I: [(Req.READ_SHARED, 55), (Req.READ_UNIQUE, 45)],
    State.SC: [(Req.READ_UNIQUE, 40), ("drop", 60)],
    State.SD: [(Req.WRITE_BACK_FULL, 50), (Req.WRITE_CLEAN_FULL, 50)],
    State.UC: [("store", 50), ("drop", 50)],
    State.UD: [("store", 40), (Req.WRITE_BACK_FULL, 35), (Req.WRITE_CLEAN_FULL, 25)],
    State.UCE: [("store", 100)],
}


def regions():
    """The chain lines fill no SLC way, so the first entry of a chain that
    needs the line reads DRAM, and every later one takes the passed line."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS, shareable=True, time_critical=True, way_mask=0),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, ALL_REQUESTERS, shareable=True,
                      time_critical=False),
    ]


def busy_periods(intervals):
    """Merge (start, end, kind) intervals of one line into the periods in
    which the line surely always had something in the tracker."""
    periods = []
    for start, end, kind in sorted(intervals):
        if periods and start < periods[-1]["end"]:
            period = periods[-1]
            period["end"] = max(period["end"], end)
            period["items"].append((start, end, kind))
        else:
            periods.append({"start": start, "end": end, "items": [(start, end, kind)]})
    return periods


@cocotb.test()
async def test_chain_long_random(dut):
    """The four clusters, two requests in flight each, read, store and write
    back 10 lines of one filter set, three of them hot, so chains grow long
    and the filter keeps evicting lines that hold entries. Most snoops are answered
    late in the contract. The AXI ports saturate best-effort lines. Every
    read is checked by the scoreboard, every requester against its bound
    at the pins and in MAX_LATENCY, and each chain may read a line from
    DRAM once, plus once after every back-invalidation inside it."""
    env = await start(dut, regions=regions(), seed=651, watchdog=CYCLES + 80_000)
    env.track_model = False
    rng = random.Random(env.seed)
    checker = LatencyChecker(env)
    await checker.program_bounds(env.model.regions)
    lines = set_lines(LINES, base=260)
    env.watch_lines(lines)

    late = sometimes_late(lines, LATE_SHARE, rng)
    for agent in env.clusters:
        agent.snoop_hooks = [late]

    sent = []
    env.request_listeners.append(lambda cluster, txn: sent.append((cluster, txn)) if txn.line in lines else None)
    errors = []
    env.response_listeners.append(lambda cluster, txn: errors.append((cluster, txn)) if txn.err else None)

    end = env.cycle + CYCLES
    weighted = lines[:HOT_LINES] * HOT_WEIGHT + lines[HOT_LINES:]
    clusters = [ClusterTraffic(env, cluster, weighted, env.seed * 10 + cluster, workers=2, gap=(0, 6),
                               choices=KEEPING) for cluster in range(4)]
    io_lines = [[best_effort_line(1024 * port + index) for index in range(IO_LINES)] for port in range(4)]
    io, io_tasks = saturate(env, attach(env), io_lines, env.seed + 40, end)
    tasks = [cocotb.start_soon(agent.run(end)) for agent in clusters] + io_tasks
    for task in tasks:
        await task
    await env.quiesce(limit=20_000)
    normal_timing(env)
    if errors:
        cluster, txn = errors[0]
        env.fail(f"{len(errors)} error responses, first cluster {cluster} {txn.opcode.name} of {txn.line:#x} "
                 f"{txn.err.name}")

    # Periods in which each line was surely held by the tracker. A request
    # left its admission queue before its credit is on the pins, and a line
    # is handed over after its CompAck arrives, or up to RESPONSE_STAGES
    # cycles before a last response beat without CompAck reaches the pins.
    # A back-invalidation runs from before its snoop to after its answer.
    intervals = {line: [] for line in lines}
    for cluster, txn in sent:
        if txn.cancelled or txn.admit_credit_cycle is None or txn.end_cycle is None:
            continue
        finish = txn.compack_cycle if txn.compack_cycle is not None else txn.end_cycle - RESPONSE_STAGES
        intervals[txn.line].append((txn.admit_credit_cycle, finish, txn.opcode.name))
    back = [(cluster, snoop) for cluster, snoop in env.snoops if snoop.snoop_id & 1 and snoop.line in intervals]
    for cluster, snoop in back:
        finish = max(snoop.response_cycle or snoop.cycle, snoop.last_beat_cycle or 0)
        intervals[snoop.line].append((snoop.cycle, finish, "back-invalidation"))
    reads = {line: [] for line in lines}
    for cycle, _, line in env.dram.ar_log:
        if line in reads:
            reads[line].append(cycle)

    longest, chained_backs, periods_seen, excess = 0, 0, 0, []
    for line in lines:
        for period in busy_periods(intervals[line]):
            items = period["items"]
            cluster_items = [item for item in items if item[2] != "back-invalidation"]
            longest = max(longest, len(cluster_items))
            first = items[0][0]
            # A back-invalidation passes nothing, so the entry after it reads again
            backs = {start for start, _, kind in items if kind == "back-invalidation" and start > first}
            if len(cluster_items) > 1:
                periods_seen += 1
                chained_backs += len(backs)
            count = sum(1 for cycle in reads[line] if period["start"] <= cycle <= period["end"])
            if count > 1 + len(backs):
                excess.append((line, period["start"], period["end"], count, len(backs),
                               [(start, kind) for start, _, kind in items]))
    rounds = back_invalidation_rounds(back)
    env.log.info(f"{sum(agent.requests for agent in clusters)} cluster requests, {len(rounds)} back-invalidation "
                 f"rounds on the chain lines, {periods_seen} chains of two or more, {chained_backs} "
                 f"back-invalidations inside a chain, longest chain {longest}, {len(env.dram.ar_log)} DRAM reads")
    for line, begin, finish, count, backs, items in excess[:5]:
        env.log.error(f"line {line:#x}: {count} DRAM reads in cycles {begin} to {finish} with {backs} "
                      f"back-invalidations inside, items {items}")
        ars = [cycle for cycle in reads[line] if begin <= cycle <= finish]
        env.log.error(f"  DRAM reads accepted in cycles {ars}")
        for cluster, txn in sent:
            admitted = txn.admit_credit_cycle
            if txn.line == line and admitted is not None and begin <= admitted <= finish:
                env.log.error(f"  cluster {cluster} {txn.opcode.name}: sent {txn.issue_cycle}, admitted "
                              f"{txn.admit_credit_cycle}, write data done {txn.data_done_cycle}, crossing answer "
                              f"{txn.crossing_cycle}, last response beat {txn.end_cycle}, CompAck "
                              f"{txn.compack_cycle}, {txn.err.name} {txn.state.name}, data {txn.with_data}")
        for cluster, snoop in env.snoops_between(begin, finish, line):
            env.log.error(f"  snoop {snoop.opcode.name} id {snoop.snoop_id} to cluster {cluster} in "
                          f"{snoop.cycle}, held {snoop.state_before.name}, answered {snoop.response_cycle}, "
                          f"last beat {snoop.last_beat_cycle}")
    if excess:
        env.fail(f"{len(excess)} chains read their line from DRAM more often than the passed line allows")
    if longest < LONG_CHAIN or not chained_backs:
        env.fail(f"chains not reached: longest {longest}, {chained_backs} back-invalidations inside a chain")
    if any(agent.requests < MIN_REQUESTS for agent in clusters):
        env.fail(f"too few cluster requests: {[agent.requests for agent in clusters]}")

    checker.check(minimum=MIN_REQUESTS)
    await checker.check_monitors()
    await expect_no_timeouts(env)
    await final_image(env, sample=256, rng=random.Random(env.seed))
