"""Snoop answers on the last cycle the contract allows."""

import random

import cocotb

from lib.cluster_agent import SnoopPlan, SNOOP_CONTRACT
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS
from lib.steps import expect_equal, final_image, shared_line, start
from lib.traffic import ClusterTraffic
from model.encodings import Req, State

CYCLES = 6000


# No write-backs, so that write data never holds the data channel
CHOICES = {
    State.I: [(Req.READ_SHARED, 50), (Req.READ_UNIQUE, 30), (Req.MAKE_UNIQUE, 20)],
    State.SC: [(Req.CLEAN_UNIQUE, 50), (Req.READ_UNIQUE, 20), (Req.EVICT, 15), ("drop", 15)],
    State.SD: [(Req.CLEAN_UNIQUE, 100)],
    State.UC: [("store", 50), (Req.EVICT, 25), ("drop", 25)],
    State.UD: [("store", 100)],
    State.UCE: [("store", 100)],
}


def edge_plan(agent, snoop):
    """Dataless answers on cycle t + 24, data answers with their last beat
    there, unless another snoop is open. The other answers keep short
    delays, so they always fit around an answer on the edge."""
    with_data = agent.cache.state(snoop.line) in (State.UD, State.SD, State.UC)
    if with_data and (agent.transfers or agent.current_transfer or len(agent.snoops_open) > 1):
        return None
    return SnoopPlan(delay=SNOOP_CONTRACT - 3 if with_data else SNOOP_CONTRACT, exact=True)


@cocotb.test()
async def test_snoop_contract_edge(dut):
    """Every cluster answers every snoop as late as the contract allows. No
    round may time out, and the traffic stays coherent."""
    env = await start(dut, seed=87, watchdog=CYCLES + 40_000)
    env.track_model = False
    for agent in env.clusters:
        agent.snoop_hooks = [edge_plan]
        agent.snoop_delay = (1, 10)
    lines = [shared_line(400 + index) for index in range(8)]
    env.watch_lines(lines)
    end = env.cycle + CYCLES
    errors = []
    env.response_listeners.append(lambda cluster, txn: errors.append(txn) if txn.err else None)
    traffic = [ClusterTraffic(env, cluster, lines, 870 + cluster, workers=2, gap=(0, 8), choices=CHOICES)
               for cluster in range(4)]
    tasks = [cocotb.start_soon(agent.run(end)) for agent in traffic]
    for task in tasks:
        await task
    edge = [snoop for _, snoop in env.snoops
            if max(snoop.response_cycle or 0, snoop.last_beat_cycle or 0) == snoop.cycle + SNOOP_CONTRACT]
    env.log.info(f"{len(env.snoops)} snoops, {len(edge)} answered on the contract's last cycle")
    if len(edge) < 50:
        env.fail("too few snoops answered on the edge of the contract")
    if errors:
        env.fail(f"{len(errors)} requests got errors, first {errors[0].opcode.name} of {errors[0].line:#x} "
                 f"{errors[0].err.name}")
    expect_equal(env, "no snoop timeout", await env.regs.read(IRQ_STATUS) & IRQ_SNOOP_TIMEOUT, 0)
    for agent in env.clusters:
        agent.snoop_hooks = []
    await final_image(env, rng=random.Random(env.seed))
