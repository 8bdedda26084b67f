"""Review finding DR-19: every tracker entry on lines of one filter set."""

import random

import cocotb

from lib.chain_cases import at_cycle, expect_no_timeouts, normal_timing
from lib.cluster_agent import SnoopPlan
from lib.maint import CMD_START, MAINT_CMD, Maintenance, by_address
from lib.registers import SNOOP_TIMEOUT
from lib.setstress import back_invalidation_rounds
from lib.steps import best_effort_line, cluster_step, final_image, start
from model.cluster_cache import ClusterCache
from model.encodings import LINE_BYTES, Req, address_of
from model.maint_model import MaintOp

FILTER_SETS = 512
SET_INDEX = 40
# The snoop contract is raised so that the holders keep their lines while
# all sixteen entries are admitted, one per slot
CONTRACT = 250
HOLD_DELAY = 200
# The engine's clean of its line waits behind that line's back-invalidation,
# which must stay open until the sixteenth admission, two slots later
BACK_DELAY = 40
SPACING = 8
ENTRIES = 16

# Owner of each held line, and the reader that holds it and the one that
# waits behind it (a cluster number, or "axi" and a port)
OWNERS = {2: 1, 3: 2, 4: 3, 5: 0, 6: 2, 7: 3}
HOLDERS = {2: ("cluster", 0), 3: ("cluster", 1), 4: ("cluster", 2), 5: ("cluster", 3), 6: ("axi", 0), 7: ("axi", 1)}
WAITERS = {2: ("cluster", 2), 3: ("cluster", 3), 4: ("cluster", 0), 5: ("cluster", 1), 6: ("axi", 2), 7: ("axi", 3)}
PRESENT = {8: 3, 0: 1}


def set_line(index):
    return best_effort_line(SET_INDEX + FILTER_SETS * index)


def wide_caches(env):
    """Every line of the test maps to one set of a cluster cache, so the
    caches keep their 512 lines as 32 sets of 16 ways."""
    for agent in env.clusters:
        agent.cache = ClusterCache(sets=32, ways=16, rng=random.Random(219 + agent.index))


@cocotb.test()
async def test_dr19_full_filter_set(dut):
    """Six lines of a full filter set each get a holder, whose snoop of the
    line's dirty owner is answered late in a raised contract, and a waiter
    behind it: twelve entries. A cluster read of a new line of the set then
    evicts one of the two lines without waiters, the engine and a cluster
    read those two lines, and a sixteenth entry, a cluster read of another
    new line of the set, must still find a victim. Every transaction must
    complete without error, meet at most one back-invalidation, and every
    read must carry the newest data."""
    env = await start(dut, seed=219, watchdog=60_000, before=wide_caches)
    await env.regs.write(SNOOP_TIMEOUT, CONTRACT)
    lines = {index: set_line(index) for index in range(10)}
    env.watch_lines(list(lines.values()))
    clusters, ports = env.clusters, env.ports

    # A full filter set: six lines dirty in their owners and two clean
    for index, owner in OWNERS.items():
        await cluster_step(env, owner, Req.READ_UNIQUE, lines[index], store=bytes([0x19, index]) * 32)
    for index, holder in PRESENT.items():
        await cluster_step(env, holder, Req.READ_SHARED, lines[index])
    await env.quiesce()
    env.track_model = False

    held = {lines[index] for index in OWNERS}
    phase = {"long": True}

    def late_owner(agent, snoop):
        if snoop.snoop_id & 1 or snoop.line not in held or not phase["long"]:
            return None
        return SnoopPlan(delay=HOLD_DELAY, late=True, exact=True)

    def slow_victim(agent, snoop):
        if not snoop.snoop_id & 1 or snoop.line not in victims or not phase["long"]:
            return None
        return SnoopPlan(delay=BACK_DELAY, late=True, exact=True)
    victims = {lines[index] for index in PRESENT}
    for agent in clusters:
        agent.snoop_hooks = [late_owner, slow_victim]

    maint = Maintenance(env)
    await maint.enable_done_irq()
    await maint.program(by_address(MaintOp.CLEAN_POC, lines[8], lines[8]))
    plan = [(index, HOLDERS[index]) for index in OWNERS] + [(index, WAITERS[index]) for index in OWNERS]
    plan += [(1, ("cluster", 0)), (8, ("engine", None)), (0, ("cluster", 1)), (9, ("cluster", 2))]
    begin = env.cycle + 4
    cluster_txns = []
    axi_tasks = []
    finished = {}
    for number, (index, (kind, who)) in enumerate(plan):
        await at_cycle(env, begin + SPACING * number)
        line = lines[index]
        if kind == "cluster":
            cluster_txns.append((who, clusters[who].request(Req.READ_SHARED, line)))
        elif kind == "axi":
            axi_tasks.append(cocotb.start_soon(axi_read(env, who, line, finished)))
        else:
            maint.watch.arm()
            maint.start_cycle = env.cycle
            cocotb.start_soon(env.regs.write(MAINT_CMD, CMD_START))
    last_cluster, last = cluster_txns[-1]
    await env.wait_until(lambda: last.issue_cycle is not None and
                         any(cycle > last.issue_cycle for cycle in clusters[last_cluster].request_credit_cycles),
                         600, "admission of the sixteenth transaction")
    admitted = min(cycle for cycle in clusters[last_cluster].request_credit_cycles if cycle > last.issue_cycle)
    phase["long"] = False
    for _, txn in cluster_txns:
        await txn.finished.wait()
    for task in axi_tasks:
        await task
    await maint.wait_done(limit=6000)
    normal_timing(env)

    # All sixteen were in flight when the last one was admitted
    in_flight = sum(1 for _, txn in cluster_txns if txn.end_cycle >= admitted)
    in_flight += sum(1 for cycle in finished.values() if cycle >= admitted)
    in_flight += int(maint.watch.cycle >= admitted)
    env.log.info(f"sixteenth transaction admitted in cycle {admitted} with {in_flight} transactions in flight")
    if in_flight != ENTRIES:
        env.fail(f"only {in_flight} of {ENTRIES} transactions were in flight at the last admission")

    # Errors, back-invalidations and the order checks of the scoreboard
    for cluster, txn in cluster_txns:
        if txn.err or not txn.with_data:
            env.fail(f"cluster {cluster} ReadShared of {txn.line:#x} answered {txn.err.name} "
                     f"{'with' if txn.with_data else 'without'} data")
    back = [(cluster, snoop) for cluster, snoop in env.snoops if snoop.snoop_id & 1 and snoop.cycle >= begin]
    rounds = back_invalidation_rounds(back)
    env.log.info(f"back-invalidation rounds: {[(hex(line), cycle) for line, cycle in rounds]}")
    if not rounds:
        env.fail("no back-invalidation was started")
    for cluster, txn in cluster_txns:
        met = [cycle for line, cycle in rounds if line == txn.line and txn.issue_cycle <= cycle <= txn.end_cycle]
        if len(met) > 1:
            env.fail(f"cluster {cluster} read of {txn.line:#x} met {len(met)} back-invalidations")
    await env.regs.write(SNOOP_TIMEOUT, 24)
    await expect_no_timeouts(env)
    await final_image(env)


async def axi_read(env, port, line, finished):
    result = await env.ports[port].read(address_of(line), LINE_BYTES, snoop=True)
    if result.resp != 0:
        env.fail(f"AXI port {port} read of {line:#x} answered {int(result.resp)}")
    finished[(port, line)] = env.cycle
