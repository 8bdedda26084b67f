"""Directed worst case of a cluster's latency on a same-line chain that passes its line."""

import random

import cocotb

from lib.admission import TC_ENTRIES
from lib.bounds import line_bound, reset_table
from lib.chain_cases import at_cycle, check_max_latency, expect_no_timeouts, log_worst_case, normal_timing, round_of, \
    slow_chain, snoops_to
from lib.cluster_agent import SNOOP_CONTRACT
from lib.latency import LatencyChecker
from lib.maint import CMD_START, MAINT_CMD, Maintenance, by_address
from lib.registers import CLUSTERS, IO_PORTS, MAX_LATENCY, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, NONSHARED_BASE, NONSHARED_LIMIT, SHARED_BASE, \
    SHARED_LIMIT, best_effort_line, cluster_step, expect_equal, expect_outcome, final_image, shared_line, start
from lib.traffic import IoTraffic
from model.encodings import FRAME_CYCLES, LINE_BYTES, MAINT_REQUESTER, SLOT_CYCLES, Req, Snp, address_of, line_of, \
    tagged_line
from model.maint_model import MaintOp
from test_latency_worst_case import frame_start, slot_phase

FILTER_SETS = 512
MEASURED = 0
PREDECESSORS = (1, 2, 3)
CLUSTER_NUMBERS = (MEASURED,) + PREDECESSORS
REQUIRED_BOUND = 384
DRAM_LIMIT = 40

# Pin cycles relative to the start of the frame, as in the first worst
# case: the engine's clean gets slot 31, the evicting read slot 0, the
# predecessors slots 2, 4 and 6, and the measured ReadUnique, held in the
# port behind the evicting read, becomes eligible two cycles after slot 0
# started and waits for slot 8. The other clusters' second entries take
# slots 26, 28 and 30 with reads of lines of their own.
ENGINE_START = -56
EVICTING_REQUEST = -5
MEASURED_REQUEST = -4
PREDECESSOR_REQUEST = {1: 10, 2: 26, 3: 42}
BUSY_REQUEST = {1: -52, 2: -36, 3: -20}
ELIGIBLE = 2
OWN_SLOT = 8

IO_LINES = 48
SATURATING_WORKERS = 16
CHAIN_INDEX = 96
BUSY_INDEX = 700

# The measured read becomes eligible behind its own cluster's evicting read,
# which is time-critical too, so every cluster gets two time-critical entries
TC_LIMIT = 2
ALL_CLUSTERS_TWO = 0xAA

# Contract and structure figures (latency bound section)
LOOKUP, SNOOP_ROUND, DRAM_READ, SLC_READ, RESPONSE, COMPACK, WRITE = 3, 32, 46, 4, 2, 5, 5
VICTIM_PATH, ADMISSION, URGENT_RUN = 6, 2, 8
LOOKUP_GRANT, DRAM_GRANT, BUFFER_READ, PASS, VICTIM_CLAIM = 1, 2, 1, 2, 2
# Turn cycles on one chain entry's critical path and on a back-invalidation's
ENTRY_TURNS, BACK_INVAL_TURNS = 7, 4


def regions():
    """L's region fills no SLC way, so the chain's one read of L goes to
    DRAM. The AXI ports run time-critical work on lines of their own, in one
    region that fills no way (write-queue writes) and one that stays in the
    SLC (SLC data port)."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, CLUSTERS | 1 << MAINT_REQUESTER, shareable=True,
                      time_critical=True, way_mask=0),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, IO_PORTS, shareable=False, time_critical=True,
                      way_mask=0),
        RegionSetting(2, NONSHARED_BASE, NONSHARED_LIMIT, IO_PORTS, shareable=False, time_critical=True),
    ]


def cluster_read_bound(slot_gap):
    """Whole-transaction bound of a cluster read on L, worked out here from
    the terms of the latency bound section for this test's region table.
    Every cluster (two time-critical entries each), AXI port and the engine
    is time critical, so up to 12 older time-critical transactions, 4 of
    them on the chain (three clusters and the engine) and a
    back-invalidation ahead. Nothing ahead drops snoop data and the
    back-invalidation passes the line it takes, so L is read once."""
    lookup = LOOKUP_GRANT + LOOKUP
    settled = lookup + SNOOP_ROUND
    cluster_channel = 4 * (TC_LIMIT + 1)
    engine_channel = 4 * 2
    hold = max(settled + BUFFER_READ + RESPONSE + cluster_channel + COMPACK,
               settled + BUFFER_READ + VICTIM_PATH + WRITE)
    engine_hold = max(settled + RESPONSE + engine_channel, settled + VICTIM_PATH + WRITE)
    back_invalidation = SNOOP_ROUND + lookup + VICTIM_PATH + WRITE + lookup
    service = settled + RESPONSE + cluster_channel
    reads = 1
    dram = DRAM_GRANT + DRAM_READ - SNOOP_ROUND
    chain = len(PREDECESSORS) + 1
    older = 4 * TC_LIMIT + 4 + 1 - 1
    # Grant cycles per resource: buffer, lookup, round, SLC, DRAM address,
    # write queue. At the SLC data port an older transaction also brings the
    # victim read of its fill, two victim reads that take its key as a
    # waiter, and the victim read of the entry whose back-invalidation it
    # waits for.
    off_chain = (3, 5, 3, 10, 2, 3)
    on_chain = (1, 2, 2, 6, 0, 2)
    own_back = (0, 1, 1, 1, 0, 1)
    grants = [(older - chain) * x + chain * y + z for x, y, z in zip(off_chain, on_chain, own_back)]
    fractions = [g // URGENT_RUN for g in grants]
    fractions[4] = (grants[4] // DRAM_GRANT) // URGENT_RUN * DRAM_GRANT
    turns = (chain + 1) * ENTRY_TURNS + BACK_INVAL_TURNS + sum(fractions)
    after = (ADMISSION + len(PREDECESSORS) * hold + engine_hold + back_invalidation + service + reads * dram
             + (chain + 2) * VICTIM_CLAIM + sum(grants) + turns)
    wait = SLOT_CYCLES * slot_gap - 1
    terms = {"W": wait, "A": ADMISSION, "P": len(PREDECESSORS), "H": hold, "Hm": engine_hold,
             "B": back_invalidation, "S": service, "D": reads * dram, "interference": sum(grants) + turns}
    return wait + after, terms


@cocotb.test()
async def test_latency_worst_case_chain(dut):
    """Cluster 0's ReadUnique of L becomes eligible just after its slot
    started. Ahead of it on L are the engine's clean of L, whose snoop of
    the owner is answered on the contract's edge without data, the
    back-invalidation of L started by cluster 0's own first read, and a
    ReadUnique of L from each other cluster. The first of these is the
    first entry that needs L's data and reads it from DRAM at the 40-cycle
    limit. Each later one snoops the cluster ahead on the contract's edge
    and takes its dirty line, CompAck comes in its contract's last cycle,
    and nothing on the chain may read L again. The other clusters' second
    entries and all four AXI ports keep time-critical work on their own
    lines running meanwhile."""
    env = await start(dut, regions=regions(), seed=59, watchdog=60_000)
    await env.regs.write(TC_ENTRIES, ALL_CLUSTERS_TWO)
    checker = LatencyChecker(env)
    clusters = env.clusters
    chain_line = shared_line(CHAIN_INDEX)
    fillers = [shared_line(CHAIN_INDEX + FILTER_SETS * index) for index in range(1, 8)]
    evicting = shared_line(CHAIN_INDEX + FILTER_SETS * 8)
    busy = {cluster: shared_line(BUSY_INDEX + cluster) for cluster in PREDECESSORS}
    values = {cluster: tagged_line(0x30 + cluster, 1, chain_line) for cluster in PREDECESSORS}
    env.watch_lines([chain_line, evicting] + fillers + list(busy.values()))

    phase = await slot_phase(env, shared_line(CHAIN_INDEX + 1))

    # L clean in clusters 3 and 2, with 3 recorded as owner, and first in
    # its full filter set, so that it is the next victim
    await cluster_step(env, 3, Req.READ_SHARED, chain_line)
    await cluster_step(env, 2, Req.READ_SHARED, chain_line)
    for line in fillers:
        await cluster_step(env, 1, Req.READ_SHARED, line)
        clusters[1].silent_evict(line)

    # Each busy line dirty in another cluster, so its read snoops
    for cluster, line in busy.items():
        owner = PREDECESSORS[cluster % len(PREDECESSORS)]
        await cluster_step(env, owner, Req.READ_UNIQUE, line, store=tagged_line(0x3A, cluster, line))
    await env.quiesce()

    # The AXI ports write lines that go to the write queue and read and
    # write lines that stay in the SLC. They read nothing from DRAM, because
    # the testbench DRAM can hold a read to exactly 40 cycles only while no
    # other read shares the R channel.
    queued = {port: [best_effort_line(256 * port + index) for index in range(IO_LINES // 2)] for port in range(4)}
    cached = {port: [line_of(NONSHARED_BASE) + 256 * port + index for index in range(IO_LINES // 2)]
              for port in range(4)}
    fills = [cocotb.start_soon(read_all(env, port, lines)) for port, lines in cached.items()]
    for task in fills:
        await task

    maint = Maintenance(env)
    await maint.enable_done_irq()
    frame = await frame_start(env, phase)
    first = frame + FRAME_CYCLES * ((env.cycle - frame) // FRAME_CYCLES + 3)
    io = [IoTraffic(env, port, queued[port], 680 + port, workers=SATURATING_WORKERS // 2, write_share=1.0)
          for port in range(4)]
    io += [IoTraffic(env, port, cached[port], 690 + port, workers=SATURATING_WORKERS // 2, write_share=0.5)
           for port in range(4)]
    io_tasks = [cocotb.start_soon(traffic.run(first + 2 * FRAME_CYCLES)) for traffic in io]

    env.track_model = False
    watched = [chain_line] + list(busy.values())
    slow_chain(env, watched)
    # The evicting read is held to the limit too, so that no read of the
    # case holds the R channel when another one is due
    env.dram.exact_lines.update(watched + [evicting])
    reads_before = env.dram.reads_by_line.get(chain_line, 0)
    exact_before = len(env.dram.exact_latencies)
    await maint.program(by_address(MaintOp.CLEAN_POC, chain_line, chain_line))
    await env.regs.write(MAX_LATENCY, 0)

    plan = [(first + EVICTING_REQUEST, MEASURED, Req.READ_SHARED, evicting, None),
            (first + MEASURED_REQUEST, MEASURED, Req.READ_UNIQUE, chain_line, None)]
    plan += [(first + PREDECESSOR_REQUEST[cluster], cluster, Req.READ_UNIQUE, chain_line, values[cluster])
             for cluster in PREDECESSORS]
    plan += [(first + BUSY_REQUEST[cluster], cluster, Req.READ_SHARED, busy[cluster], None)
             for cluster in PREDECESSORS]
    plan += [(first + ENGINE_START, None, None, chain_line, None)]
    plan.sort(key=lambda item: item[0])
    txns = {}
    planned = {}
    for cycle, cluster, opcode, line, store in plan:
        await at_cycle(env, cycle)
        if cluster is None:
            maint.watch.arm()
            maint.start_cycle = env.cycle
            cocotb.start_soon(env.regs.write(MAINT_CMD, CMD_START))
            continue
        clusters[cluster].make_room(line)
        txns[(cluster, line)] = clusters[cluster].request(opcode, line, store=store)
        planned[(cluster, line)] = cycle
    for txn in txns.values():
        await txn.finished.wait()
    await maint.wait_done(limit=4000)
    for task in io_tasks:
        await task
    normal_timing(env)
    env.dram.exact_lines.clear()

    # The case must be the one we built
    for (cluster, line), txn in txns.items():
        if txn.issue_cycle != planned[(cluster, line)]:
            env.fail(f"cluster {cluster} request of {line:#x} went out in cycle {txn.issue_cycle}")
        if txn.err:
            env.fail(f"cluster {cluster} request of {line:#x} answered {txn.err.name}")
    measured = txns[(MEASURED, chain_line)]
    chain = [txns[(cluster, chain_line)] for cluster in PREDECESSORS] + [measured]
    credits = [cycle for cycle in clusters[MEASURED].request_credit_cycles if cycle > measured.issue_cycle]
    if len(credits) < 2 or not first + OWN_SLOT * SLOT_CYCLES <= credits[1] < first + (OWN_SLOT + 1) * SLOT_CYCLES:
        env.fail(f"the measured read was not admitted in slot {OWN_SLOT}: request credits in cycles {credits[:2]}, "
                 f"frame start {first}")
    ends = [txn.end_cycle for txn in chain]
    if ends != sorted(ends):
        env.fail(f"the chain on L did not run in slot order: last beats {ends}")
    engine = snoops_to(env, 3, chain_line, first - FRAME_CYCLES // 2, first + ELIGIBLE)
    back = [snoop for _, snoop in env.snoops_between(first - FRAME_CYCLES // 2, line=chain_line)
            if snoop.snoop_id & 1]
    if not engine or engine[0].cycle < first - SLOT_CYCLES:
        env.fail(f"the engine's clean of L did not snoop cluster 3 in slot 31: {engine}")
    if not back:
        victims = sorted({snoop.line for _, snoop in env.snoops_between(first) if snoop.snoop_id & 1})
        env.fail(f"the evicting read did not back-invalidate L ({chain_line:#x}), it chose "
                 f"{[hex(line) for line in victims]}")
    if min(snoop.cycle for snoop in back) <= engine[0].response_cycle:
        env.fail("the back-invalidation of L did not wait for the engine's clean")
    holders = [None] + list(PREDECESSORS)
    for holder, txn, ahead in zip(holders, chain, [None] + chain):
        if holder is None:
            continue
        rounds = snoops_to(env, holder, chain_line, ahead.compack_cycle, txn.end_cycle)
        if not rounds or Snp(rounds[0].opcode) != Snp.UNIQUE:
            env.fail(f"the ReadUnique behind cluster {holder} did not snoop it after its CompAck: {rounds}")
        if rounds[0].last_beat_cycle is None or rounds[0].last_beat_cycle - rounds[0].cycle != SNOOP_CONTRACT:
            env.fail(f"the snoop of cluster {holder} did not end on the contract's edge: {rounds[0]}")

    # Exactly one DRAM read of L, at the limit
    chain_reads = env.dram.reads_by_line.get(chain_line, 0) - reads_before
    exact = [latency for line, latency in env.dram.exact_latencies[exact_before:] if line == chain_line]
    env.log.info(f"DRAM reads of L: {chain_reads}, latencies {exact}")

    # Data and states against the model, in chain order
    model = env.model
    result = maint.model.line_operation(MaintOp.CLEAN_POC, chain_line)
    expect_equal(env, "engine clean snoops", round_of(env, chain_line, first - FRAME_CYCLES // 2, first),
                 result.outcome.snoops)
    for cluster in PREDECESSORS:
        outcome = model.cluster_request(cluster, Req.READ_SHARED, busy[cluster])
        expect_outcome(env, f"cluster {cluster} busy read", txns[(cluster, busy[cluster])], outcome)
    outcome = model.cluster_request(MEASURED, Req.READ_SHARED, evicting)
    expect_outcome(env, "evicting read", txns[(MEASURED, evicting)], outcome)
    expect_equal(env, "filter victim", (outcome.back_invalidation or (None,))[0], chain_line)
    for holder, txn, ahead in zip(holders, chain, [None] + chain):
        cluster = PREDECESSORS[chain.index(txn)] if txn is not measured else MEASURED
        outcome = model.cluster_request(cluster, Req.READ_UNIQUE, chain_line)
        expect_outcome(env, f"cluster {cluster} ReadUnique of L", txn, outcome)
        since = max(snoop.response_cycle for snoop in back) if ahead is None else ahead.compack_cycle
        expect_equal(env, f"cluster {cluster} ReadUnique snoops", round_of(env, chain_line, since, txn.end_cycle),
                     outcome.snoops)
        if cluster in values:
            model.note_store(cluster, chain_line, values[cluster])
    expect_equal(env, "the measured read gets cluster 3's store", measured.data == values[3], True)
    env.check_copies_against_model([chain_line, evicting] + list(busy.values()))
    env.track_model = True

    # Report
    eligible = first + ELIGIBLE
    latency = measured.end_cycle - 1 - eligible
    bound, terms = cluster_read_bound(slot_gap=8)
    shared_bound = line_bound(MEASURED, env.model.region_for(chain_line)[1], reset_table(), env.model.regions,
                              write_data=False, tc_entries={cluster: TC_LIMIT for cluster in CLUSTER_NUMBERS})
    monitored = await env.regs.read(MAX_LATENCY)
    log_worst_case(env, first, eligible, engine[0], maint.watch.cycle, back, txns, busy, chain_line, PREDECESSORS,
                   MEASURED)
    env.log.info(f"  gaps between the chain's last response beats: "
                 f"{[later - earlier for earlier, later in zip(ends, ends[1:])]}, against H = {terms['H']}")
    env.log.info(f"worst case on a passing chain: measured {monitored} cycles (MAX_LATENCY), {latency} from the "
                 f"second cycle after the slot start, bound {bound} ({terms}) from this test's own derivation, "
                 f"{shared_bound} from the shared bound table, required at most {REQUIRED_BOUND}")
    check_max_latency(env, MEASURED, monitored, latency, bound)
    if monitored > REQUIRED_BOUND:
        env.fail(f"cluster {MEASURED} took {monitored} cycles, over the required {REQUIRED_BOUND}")
    await expect_no_timeouts(env)
    checker.check(minimum=1)

    await final_image(env, sample=64, rng=random.Random(59))

    # Checked last, so that every other check of the case has run
    if chain_reads != 1 or exact != [DRAM_LIMIT]:
        env.fail(f"{chain_reads} DRAM reads of L on the chain (latencies {exact}), expected exactly one at "
                 f"{DRAM_LIMIT} cycles")


async def read_all(env, port, lines):
    for line in lines:
        result = await env.ports[port].read(address_of(line), LINE_BYTES, snoop=False)
        if result.resp != 0:
            env.fail(f"AXI port {port} fill of {line:#x} answered {int(result.resp)}")
