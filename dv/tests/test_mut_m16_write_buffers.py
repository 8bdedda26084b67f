"""Mutant m16: each AXI write keeps the line buffer its data went to."""

import cocotb

from lib.steps import final_image, io_read_step, io_write_step, shared_line, start
from model.encodings import LINE_BYTES, address_of


def pattern(seed, length):
    return bytes((seed * 53 + index * 7) & 0xFF for index in range(length))


@cocotb.test()
async def test_mut_m16_write_buffers(dut):
    """One AXI port sends four full-line writes back to back, so their
    data fills several write buffers before the first is admitted. Every
    line must then hold its own write's data."""
    env = await start(dut, seed=116, watchdog=30_000)
    lines = [shared_line(316 + index) for index in range(4)]
    env.watch_lines(lines)

    writes = [cocotb.start_soon(io_write_step(env, 0, address_of(line), pattern(index + 1, LINE_BYTES)))
              for index, line in enumerate(lines)]
    for write in writes:
        await write

    for line in lines:
        await io_read_step(env, 1, address_of(line), LINE_BYTES)
    await final_image(env)
