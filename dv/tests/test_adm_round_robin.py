"""Reclaimed slots in strict round-robin order, against the admission model."""

import cocotb

from test_adm_slots import run


@cocotb.test()
async def test_adm_round_robin(dut):
    """The model admits, in a reclaimed slot, the first eligible requester
    after the one admitted in the last reclaimed slot, in requester order.
    An owner admitted in its own slot does not move the turn."""
    await run(dut, seed=501, rounds=24, heavy=True, round_robin=True)

