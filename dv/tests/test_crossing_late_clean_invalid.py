"""Write-back crossing of a CleanInvalid answered after the snoop contract."""

import cocotb

from lib.cluster_agent import SNOOP_CONTRACT
from model.encodings import Req
from test_crossing_late_keeps_line import run_late_crossings


@cocotb.test()
async def test_crossing_late_clean_invalid(dut):
    """CleanInvalid and MakeInvalid whose crossing is answered one cycle
    after the contract. The requester gets an error and the written-back
    line reaches memory."""
    await run_late_crossings(dut, 74, [
        (0, 2, Req.CLEAN_INVALID, SNOOP_CONTRACT + 1),
        (1, 3, Req.MAKE_INVALID, SNOOP_CONTRACT + 1),
    ])
