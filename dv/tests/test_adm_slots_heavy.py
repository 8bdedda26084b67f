"""Slot admission against the admission model with every reserved entry in use."""

import cocotb

from test_adm_slots import run


@cocotb.test()
async def test_adm_slots_heavy(dut):
    """Every cluster three reads deep and every AXI port busy in each round,
    so best-effort heads go to the pool and time-critical ones wait for
    their own entries."""
    await run(dut, seed=481, rounds=24, heavy=True)
