"""Same-line chains built at the pins: timing, snoop plans and the checks they share."""

from cocotb.triggers import RisingEdge, Timer

from model.encodings import Snp, State

from .cluster_agent import COMPACK_CONTRACT, SNOOP_CONTRACT, SnoopPlan
from .registers import COMPACK_LOG, IRQ_STATUS, SNOOP_LOG

IRQ_SNOOP_TIMEOUT = 1 << 0
IRQ_COMPACK_TIMEOUT = 1 << 1
IRQ_DRAM_READ_ERROR = 1 << 3
LOG_VALID = 1


async def at_cycle(env, cycle):
    """Return in the given cycle, after the agents' counters moved, so that a
    request made now goes out on the pins in this cycle."""
    if env.cycle >= cycle:
        env.fail(f"cycle {cycle} already passed (now {env.cycle})")
    while env.cycle < cycle:
        await RisingEdge(env.clock)
        await Timer(1, unit="ns")


# Late answers, with room left for the data of other snoops on the same
# channel, which exact answers on the edge would not have
LATE_DATA = 14
LATE_DATALESS = 22


def sometimes_late(lines, share, rng):
    """Snoop plan for the clusters: a share of the snoops of lines, drawn from
    rng, is answered LATE_DATA cycles after the snoop when the cluster sends
    data back and LATE_DATALESS cycles after it when not."""
    def plan(agent, snoop):
        if snoop.line not in lines or rng.random() >= share:
            return None
        with_data = agent.cache.state(snoop.line) in (State.UD, State.SD, State.UC) or \
            snoop.line in agent.writes_pending
        return SnoopPlan(delay=LATE_DATA if with_data else LATE_DATALESS)
    return plan


def on_the_edge(lines):
    """Snoop plan for the clusters: every snoop of lines is answered in the
    contract's last cycle, with the last data beat there when data goes back."""
    def plan(agent, snoop):
        if snoop.line not in lines:
            return None
        with_data = agent.cache.state(snoop.line) in (State.UD, State.SD, State.UC) or \
            snoop.line in agent.writes_pending
        return SnoopPlan(delay=SNOOP_CONTRACT - 3 if with_data else SNOOP_CONTRACT, exact=True)
    return plan


def slow_chain(env, lines):
    """Snoops of lines on the contract's edge and CompAck in its last cycle."""
    for agent in env.clusters:
        agent.snoop_hooks = [on_the_edge(set(lines))]
        agent.compack_hook = lambda agent, txn, lines=set(lines): COMPACK_CONTRACT if txn.line in lines else None


def normal_timing(env):
    for agent in env.clusters:
        agent.snoop_hooks = []
        agent.compack_hook = None


def admission_cycle(agent, txn):
    """The request credit that comes back first after the request went out
    marks its admission, because a port admits its requests in order and
    the test keeps one request of the port in flight at a time."""
    if txn.issue_cycle is None:
        return None
    later = [cycle for cycle in agent.request_credit_cycles if cycle > txn.issue_cycle]
    return later[0] if later else None


def snoops_to(env, cluster, line, start, end=None, back=False):
    return [snoop for number, snoop in env.snoops_between(start, end, line)
            if number == cluster and bool(snoop.snoop_id & 1) == back]


def round_of(env, line, start, end):
    """Snoops of own rounds of line sent in [start, end], as {cluster: opcode}."""
    found = {}
    for cluster, snoop in env.snoops_between(start, end, line):
        if snoop.snoop_id & 1:
            continue
        if cluster in found:
            env.fail(f"cluster {cluster} got two snoops of {line:#x} between cycles {start} and {end}")
        found[cluster] = Snp(snoop.opcode)
    return found


async def expect_no_timeouts(env, dram_read_error=False):
    """No snoop or CompAck timeout was logged, and no DRAM read error unless
    the case makes one."""
    status = await env.regs.read(IRQ_STATUS)
    snoop_log = await env.regs.read(SNOOP_LOG)
    compack_log = await env.regs.read(COMPACK_LOG)
    if status & (IRQ_SNOOP_TIMEOUT | IRQ_COMPACK_TIMEOUT) or snoop_log & LOG_VALID or compack_log & LOG_VALID:
        env.fail(f"a contract timeout was logged: IRQ_STATUS {status:#x}, SNOOP_LOG {snoop_log:#x}, "
                 f"COMPACK_LOG {compack_log:#x}")
    if bool(status & IRQ_DRAM_READ_ERROR) != dram_read_error:
        env.fail(f"IRQ_STATUS {status:#x}: DRAM read error bit expected {int(dram_read_error)}")
    return status


def pin_log(env, name, txn):
    compack = "" if txn.compack_cycle is None else f", CompAck {txn.compack_cycle}"
    env.log.info(f"  {name:10} {txn.opcode.name} of {txn.line:#x}: request {txn.issue_cycle}, "
                 f"last response beat {txn.end_cycle}{compack}, {txn.err.name} {txn.state.name}")


def log_worst_case(env, first, eligible, engine, done_cycle, back, txns, busy, chain_line, predecessors, cluster):
    """Pin cycles of a directed worst case: the engine's clean and the
    back-invalidation of the chain's line, every predecessor's busy read and
    request on the line, and the measured request."""
    env.log.info(f"frame starts in cycle {first}, cluster {cluster} eligible in cycle {eligible}")
    env.log.info(f"  engine clean of L snoops cluster 3 in cycle {engine.cycle}, answered "
                 f"{engine.response_cycle}, done interrupt in cycle {done_cycle}")
    env.log.info(f"  back-inval snoops of L in cycles {sorted(snoop.cycle for snoop in back)}, "
                 f"answered {sorted(snoop.response_cycle for snoop in back)}")
    for other in predecessors:
        pin_log(env, f"cluster {other}", txns[(other, busy[other])])
    for other in predecessors:
        pin_log(env, f"cluster {other}", txns[(other, chain_line)])
    pin_log(env, f"cluster {cluster}", txns[(cluster, chain_line)])


def check_max_latency(env, cluster, monitored, latency, bound):
    """MAX_LATENCY against the latency seen at the pins, which counts from
    the second cycle after the slot start, and against the bound."""
    if not latency - 2 <= monitored <= latency:
        env.fail(f"MAX_LATENCY[{cluster}] is {monitored}, the pins allow {latency - 2} to {latency}")
    if monitored > bound:
        env.fail(f"cluster {cluster} took {monitored} cycles, over its bound of {bound}")
