"""AXI port limit of 16 outstanding transactions and per-ID order."""

import cocotb

from lib.steps import expect_equal, final_image, io_read_step, shared_line, start
from model.encodings import LINE_BYTES, address_of
from test_io_requests import WATCHDOG, pattern


@cocotb.test()
async def test_io_outstanding(dut):
    """More reads than a port takes at once, all with one ARID, some hitting
    the SLC and some going to DRAM, while the master pauses R, and writes
    on other IDs. The port holds reads and writes together to 16 and returns
    the read data in AR order."""
    env = await start(dut, seed=24, watchdog=WATCHDOG)
    lines = [shared_line(600 + index) for index in range(32)]
    for line in lines[::2]:
        await io_read_step(env, 1, address_of(line), LINE_BYTES)
    env.ports[0].backpressure(seed=24, busy=0.6)
    tasks = [cocotb.start_soon(env.ports[0].read(address_of(line), LINE_BYTES, arid=5)) for line in lines]
    others = [shared_line(640 + index) for index in range(4)]
    writes = [cocotb.start_soon(env.ports[0].write(address_of(line), pattern(index, LINE_BYTES)))
              for index, line in enumerate(others)]
    for task in writes:
        await task
    for task, line in zip(tasks, lines):
        result = await task
        expect_equal(env, f"read of {line:#x}", (int(result.resp), result.data == env.scoreboard.current(line)),
                     (0, True))
    await final_image(env)
