"""IO-coherent and non-snoopable AXI accesses of one line, against the reference model."""

import cocotb

from lib.steps import NONSHARED_BASE, cluster_step, expect_equal, final_image, io_read_step, \
    io_write_step, shared_line, start
from model.encodings import LINE_BYTES, AxiResp, Req, State, address_of, line_of, tagged_line

WATCHDOG = 30_000


def pattern(seed, length):
    return bytes((seed * 37 + index * 11) & 0xFF for index in range(length))


@cocotb.test()
async def test_io_coherent(dut):
    env = await start(dut, seed=21, watchdog=WATCHDOG)
    lines = [shared_line(32 + index) for index in range(4)]
    env.watch_lines(lines)

    # Snoopable read of a line held UD moves the writer to SD
    line = lines[0]
    await cluster_step(env, 1, Req.READ_UNIQUE, line, store=tagged_line(1, 1, line))
    await io_read_step(env, 0, address_of(line), LINE_BYTES)
    expect_equal(env, "writer after the IO read", env.clusters[1].state(line), State.SD)

    # Partial write with strobes over a dirty line merges into the cluster's data
    line = lines[1]
    await cluster_step(env, 2, Req.READ_UNIQUE, line, store=tagged_line(2, 1, line))
    await io_write_step(env, 1, address_of(line) + 5, pattern(1, 20))
    expect_equal(env, "writer after the IO write", env.clusters[2].state(line), State.I)
    await cluster_step(env, 3, Req.READ_SHARED, line)

    # Full-line write over two sharers takes ownership without a read
    line = lines[2]
    await cluster_step(env, 0, Req.READ_SHARED, line)
    await cluster_step(env, 1, Req.READ_SHARED, line)
    await io_write_step(env, 2, address_of(line), pattern(2, LINE_BYTES))
    txn, outcome = await cluster_step(env, 0, Req.READ_SHARED, line)
    expect_equal(env, "reader after the full-line write", (txn.state, outcome.snoops), (State.UC, {}))

    # Narrow reads and writes of one beat
    line = lines[3]
    await io_write_step(env, 3, address_of(line) + 48, pattern(3, 16))
    await io_read_step(env, 3, address_of(line) + 48, 16)
    await io_read_step(env, 0, address_of(line) + 8, 4)

    await final_image(env)


@cocotb.test()
async def test_io_noncoherent(dut):
    env = await start(dut, seed=22, watchdog=WATCHDOG)

    # Non-snoopable accesses see only the SLC or DRAM copy
    line = shared_line(40)
    env.watch_lines([line])
    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=tagged_line(0, 1, line))
    start_cycle = env.cycle
    result = await env.ports[1].read(address_of(line), LINE_BYTES, snoop=False, check=False)
    data, responses, _ = env.model.io_read(1, address_of(line), LINE_BYTES, cache=0b0011, user=0)
    expect_equal(env, "non-snoopable read response", int(result.resp), int(AxiResp.OKAY))
    expect_equal(env, "non-snoopable read sees the old line", result.data, data)
    expect_equal(env, "no snoop", env.snoops_between(start_cycle, line=line), [])
    expect_equal(env, "writer untouched", env.clusters[0].state(line), State.UD)

    # Snoopable attribute without a shareable region: no snoop either
    plain = line_of(NONSHARED_BASE) + 3
    await io_write_step(env, 2, address_of(plain), pattern(4, LINE_BYTES))
    await io_read_step(env, 2, address_of(plain) + 16, 32, snoop=False)
    await io_write_step(env, 0, address_of(plain) + 1, pattern(5, 9), snoop=False)
    await io_read_step(env, 3, address_of(plain), LINE_BYTES)

    # A burst that crosses a line boundary becomes one piece per line
    other = shared_line(41)
    data = pattern(6, 32)
    await io_write_step(env, 0, address_of(other) + 48, data)
    env.io_write_done("io0", address_of(other) + 48, data[:16])
    env.io_write_done("io0", address_of(other + 1), data[16:])
    await io_read_step(env, 0, address_of(other) + 48, 32)
    await io_read_step(env, 1, address_of(other), LINE_BYTES)
    await io_read_step(env, 1, address_of(other + 1), LINE_BYTES)

    await final_image(env)


@cocotb.test()
async def test_io_narrow_bursts(dut):
    """Narrow INCR bursts inside one line, merged beat by beat with their strobes."""
    env = await start(dut, seed=23, watchdog=WATCHDOG)
    line = shared_line(44)
    env.watch_lines([line])
    await cluster_step(env, 0, Req.READ_UNIQUE, line, store=tagged_line(0, 1, line))
    steps = [
        ("write", 4, 24, 2), ("read", 10, 8, 0), ("write", 33, 7, 0), ("read", 0, 64, 3),
        ("write", 48, 16, 1), ("read", 32, 32, 2), ("write", 0, 64, 3), ("read", 60, 4, 1),
    ]
    for index, (kind, offset, length, size) in enumerate(steps):
        port = env.ports[index % 4]
        address = address_of(line) + offset
        if kind == "write":
            data = pattern(10 + index, length)
            result = await port.master.write(address, data, size=size, cache=0b0011, user=1)
            responses, _ = env.model.io_write(port.index, address, data, cache=0b0011, user=1)
            if result.resp == 0:
                env.io_write_done(port.name, address, data)
        else:
            result = await port.master.read(address, length, size=size, cache=0b0011, user=1)
            data, responses, _ = env.model.io_read(port.index, address, length, cache=0b0011, user=1)
            expect_equal(env, f"narrow read of {length} bytes at {offset}", result.data, data)
            env.io_read_data(port.name, address, result.data)
        expect_equal(env, f"narrow {kind} of {length} bytes at {offset} size {size}", int(result.resp),
                     int(responses[0]))
    env.check_copies_against_model([line])
    await final_image(env)

