"""Write-back crossing on the contract's last cycle while the port replays another crossing."""

import cocotb

from test_crossing_beside_snoop_data import run_crossing_pairs


@cocotb.test()
async def test_crossing_beside_replay(dut):
    """The edge crossing reaches the port while it is replaying the line of a
    second crossing of the same writer, answered two cycles earlier."""
    await run_crossing_pairs(dut, 272, "replay", [(2, 0, 1), (0, 3, 1), (1, 2, 3), (3, 0, 2)])
