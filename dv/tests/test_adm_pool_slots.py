"""Slot admission of the pool build against the admission model."""

import cocotb

from test_adm_slots import POOL_TARGET, run


@cocotb.test()
async def test_adm_pool_slots(dut):
    """AXI ports and the engine in time-critical and best-effort regions,
    with tables swapped in mid-round. TC_ENTRIES is rewritten as well, and
    the model gives it no effect on this build."""
    await run(dut, seed=491, rounds=30, target=POOL_TARGET)


@cocotb.test()
async def test_adm_pool_slots_heavy(dut):
    """Three AXI ports four reads deep in every round, so best-effort reads
    go to the pool."""
    await run(dut, seed=492, rounds=20, heavy=True, target=POOL_TARGET)


@cocotb.test()
async def test_adm_pool_round_robin(dut):
    """Reclaimed slots in strict round-robin order, as in the hn build."""
    await run(dut, seed=493, rounds=12, heavy=True, target=POOL_TARGET, round_robin=True)
