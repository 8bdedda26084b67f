"""SNOOP_TIMEOUT and COMPACK_TIMEOUT programmed away from reset, checked on the edge of each contract."""

import cocotb

from lib.apb_access import ApbPins
from lib.cluster_agent import SnoopPlan
from lib.env import Env
from lib.registers import COMPACK_LOG, COMPACK_TIMEOUT, IRQ_STATUS, RegionSetting, SNOOP_LOG, SNOOP_TIMEOUT
from lib.steps import cluster_step
from model.encodings import Err, Req, State, line_of, tagged_line

BASE = 0x0010_0000
LIMIT = 0x0010_FFFF
IRQ_SNOOP = 1 << 0
IRQ_COMPACK = 1 << 1
# The port's input register and the three replay cycles, past the contract
PORT_STAGES = 3
BEATS_AFTER_FIRST = 3


def line(index):
    return line_of(BASE) + index


def answer_at(target, delay):
    def hook(agent, snoop):
        if snoop.line == target:
            return SnoopPlan(delay=delay, late=True, exact=True)
        return None
    return hook


@cocotb.test()
async def test_reg_contracts(dut):
    env = Env(dut, seed=1001, watchdog=60_000)
    await env.init([RegionSetting(0, BASE, LIMIT)])
    apb = ApbPins(env, env.seed)
    clusters = env.clusters
    index = 0
    outcomes = []

    for contract in (40, 12):
        await apb.write(SNOOP_TIMEOUT, contract)

        # A data answer is in time while its last beat is on the pins by t + contract + 3
        for delay, in_time in ((contract + PORT_STAGES - BEATS_AFTER_FIRST, True),
                               (contract + PORT_STAGES - BEATS_AFTER_FIRST + 1, False)):
            index += 1
            target = line(index)
            await cluster_step(env, 1, Req.READ_UNIQUE, target, store=tagged_line(1, index, target))
            await apb.write(IRQ_STATUS, IRQ_SNOOP)
            clusters[1].snoop_hooks = [answer_at(target, delay)]
            txn = await clusters[0].run_request(Req.READ_SHARED, target)
            clusters[1].snoop_hooks = []
            env.model.cluster_request(0, Req.READ_SHARED, target, late=() if in_time else (1,))
            await env.cycles(delay + 12)
            irq = (await apb.read(IRQ_STATUS)).data & IRQ_SNOOP
            outcomes.append((contract, "data", delay, txn.err.name, irq))
            if in_time and (txn.err, txn.state, txn.data) != (Err.OKAY, State.SC, tagged_line(1, index, target)):
                env.fail(f"SNOOP_TIMEOUT {contract}: data answer with its last beat on t + {delay + 3} answered "
                         f"{txn.err.name} {txn.state.name}")
            if not in_time and txn.err != Err.NON_DATA:
                env.fail(f"SNOOP_TIMEOUT {contract}: data answer one cycle past the edge answered {txn.err.name}")
            if bool(irq) == in_time:
                env.fail(f"SNOOP_TIMEOUT {contract}: IRQ_STATUS[0] {irq} after a data answer at t + {delay}")
            await apb.write(SNOOP_LOG, 1)

        # A dataless answer is in time while it is on the pins by t + contract + 3
        for delay, in_time in ((contract + PORT_STAGES, True), (contract + PORT_STAGES + 1, False)):
            index += 1
            target = line(index)
            await cluster_step(env, 1, Req.READ_SHARED, target)
            await cluster_step(env, 2, Req.READ_SHARED, target)
            await apb.write(IRQ_STATUS, IRQ_SNOOP)
            clusters[1].snoop_hooks = [answer_at(target, delay)]
            txn = await clusters[0].run_request(Req.READ_UNIQUE, target)
            clusters[1].snoop_hooks = []
            env.model.cluster_request(0, Req.READ_UNIQUE, target, late=() if in_time else (1,))
            await env.cycles(delay + 12)
            irq = (await apb.read(IRQ_STATUS)).data & IRQ_SNOOP
            outcomes.append((contract, "dataless", delay, txn.err.name, irq))
            if in_time != (txn.err == Err.OKAY) or bool(irq) == in_time:
                env.fail(f"SNOOP_TIMEOUT {contract}: dataless answer at t + {delay} answered {txn.err.name}, "
                         f"IRQ_STATUS[0] {irq}")
            await apb.write(SNOOP_LOG, 1)
            if in_time:
                await cluster_step(env, 0, Req.EVICT, target)

    # CompAck on the last cycle of a raised contract and one cycle after it
    await apb.write(SNOOP_TIMEOUT, 24)
    await apb.write(COMPACK_TIMEOUT, 6)
    for delay, in_time in ((6, True), (7, False)):
        index += 1
        target = line(index)
        await apb.write(IRQ_STATUS, IRQ_COMPACK)
        await apb.write(COMPACK_LOG, 1)
        clusters[3].compack_hook = lambda agent, txn, delay=delay: delay
        txn = await clusters[3].run_request(Req.READ_SHARED, target)
        clusters[3].compack_hook = None
        env.model.cluster_request(3, Req.READ_SHARED, target)
        await env.cycles(12)
        irq = (await apb.read(IRQ_STATUS)).data & IRQ_COMPACK
        logged = (await apb.read(COMPACK_LOG)).data & 1
        outcomes.append((6, "CompAck", delay, txn.err.name, irq))
        if bool(irq) == in_time or bool(logged) == in_time:
            env.fail(f"COMPACK_TIMEOUT 6: CompAck {delay} cycles after the last beat gave IRQ_STATUS[1] {irq}, "
                     f"COMPACK_LOG valid {logged}")
    env.log.info(f"(contract, answer, delay, error, interrupt): {outcomes}")
    env.finish()
