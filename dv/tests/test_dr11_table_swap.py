"""Review finding DR-11: schedule table swap."""

import random

import cocotb

from lib.bounds import line_bound, reset_table, swap_wait
from lib.registers import ACTIVE_SLOT, STATUS, STATUS_SWAP_PENDING
from lib.steps import expect_equal, final_image, start
from model.encodings import MAINT_REQUESTER, NUM_SLOTS, reset_slot_owner
from test_latency_random import CLUSTER_BOUND, regions, run_latency

OLD_SLOTS = (0, 8, 16, 24)
NEW_SLOTS = (7, 15, 23, 31)
AXI_PORT_3 = 7


def new_table():
    owners = [reset_slot_owner(slot) for slot in range(NUM_SLOTS)]
    for slot in NEW_SLOTS:
        owners[slot] = 0
    for slot in OLD_SLOTS[:3]:
        owners[slot] = AXI_PORT_3
    owners[OLD_SLOTS[3]] = MAINT_REQUESTER
    return owners


# Across the swap W grows to 8 x (32 - 24 + 7) - 1 for cluster 0
SWAP_BOUND = line_bound(0, regions()[0], None, regions(), wait=swap_wait(reset_table(), new_table(), 0))


@cocotb.test()
async def test_dr11_table_swap(dut):
    """A table swap with traffic in flight. Cluster 0 moves from slots
    0, 8, 16 and 24 to 7, 15, 23 and 31. Across the swap its bound grows to
    the gap from its last old slot to its first new one."""
    env = await start(dut, regions=regions(), seed=72, watchdog=60_000)
    env.track_model = False
    table = new_table()
    await env.regs.set_shadow_table(table)
    traffic = cocotb.start_soon(run_latency(env, 72, 9000))
    await env.cycles(3000)

    # The swap waits for a frame boundary, and the active table is the shadow after it
    requested = env.cycle
    await env.regs.swap()
    swapped = env.cycle
    status = await env.regs.read(STATUS)
    expect_equal(env, "swap pending after the swap", status & STATUS_SWAP_PENDING, 0)
    expect_equal(env, "active table", [await env.regs.read(ACTIVE_SLOT + 4 * slot) & 0xF
                                       for slot in range(NUM_SLOTS)], table)
    env.log.info(f"swap requested at {requested}, done by {swapped}")
    await traffic

    # Cluster 0 within its bound across the swap, every other cluster within its own
    settled = swapped + 2 * 256
    worst = {}
    for agent in env.clusters:
        for txn in agent_latencies(agent):
            bound = CLUSTER_BOUND
            if agent.index == 0 and txn[0] < settled:
                bound = SWAP_BOUND
            worst[agent.name] = max(worst.get(agent.name, 0), txn[1])
            if txn[1] > bound:
                env.fail(f"{agent.name} took {txn[1]} cycles at cycle {txn[0]}, bound {bound}")
    env.log.info(f"maximum latency per cluster across the swap: {worst}")
    await final_image(env, sample=64, rng=random.Random(72))


def agent_latencies(agent):
    return [(txn.complete_cycle, txn.pin_latency) for txn in agent.measured if txn.pin_latency is not None]
