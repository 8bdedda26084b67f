"""A maintenance command started after a reset, before init done."""

import cocotb

from test_maint_reset import reset_mid_command


@cocotb.test()
async def test_maint_early_start(dut):
    """The start is accepted, and its first line operation waits for init."""
    await reset_mid_command(dut, 74, early=True)
