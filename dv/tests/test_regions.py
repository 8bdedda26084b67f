"""Private regions, and accesses that a region refuses."""

import cocotb

from lib.steps import RESTRICTED_BASE, UNMAPPED_BASE, cluster_step, expect_equal, final_image, \
    io_read_step, io_write_step, private_line, shared_line, start
from model.encodings import LINE_BYTES, AxiResp, Err, Req, State, address_of, line_of, tagged_line

WATCHDOG = 30_000


@cocotb.test()
async def test_private_regions(dut):
    env = await start(dut, seed=31, watchdog=WATCHDOG)
    lines = [private_line(index) for index in range(4)]

    # No filter, no snoop, unique grants only
    txn, outcome = await cluster_step(env, 0, Req.READ_SHARED, lines[0])
    expect_equal(env, "private ReadShared", (txn.state, outcome.snoops), (State.UC, {}))
    txn, _ = await cluster_step(env, 0, Req.READ_UNIQUE, lines[1], store=tagged_line(0, 1, lines[1]))
    expect_equal(env, "private ReadUnique", txn.state, State.UC)
    await cluster_step(env, 0, Req.WRITE_BACK_FULL, lines[1])
    txn, _ = await cluster_step(env, 0, Req.MAKE_UNIQUE, lines[2])
    expect_equal(env, "private MakeUnique", txn.state, State.UCE)
    env.clusters[0].store(lines[2], tagged_line(0, 2, lines[2]))
    await cluster_step(env, 0, Req.EVICT, lines[0])

    # Another cluster is outside the host mask
    txn, _ = await cluster_step(env, 1, Req.READ_SHARED, lines[3])
    expect_equal(env, "cluster outside the host mask", txn.err, Err.NON_DATA)

    # AXI port 0 is a host and reads the SLC copy
    await io_read_step(env, 0, address_of(lines[1]), LINE_BYTES, snoop=False)
    result = await env.ports[1].read(address_of(lines[1]), LINE_BYTES, check=False)
    expect_equal(env, "AXI port outside the host mask", int(result.resp), int(AxiResp.SLVERR))

    txn, _ = await cluster_step(env, 0, Req.WRITE_CLEAN_FULL, lines[2])
    expect_equal(env, "private WriteCleanFull", txn.state, State.UC)
    await final_image(env)


@cocotb.test()
async def test_region_errors(dut):
    env = await start(dut, seed=32, watchdog=WATCHDOG)
    unmapped = line_of(UNMAPPED_BASE)
    restricted = line_of(RESTRICTED_BASE)
    reads_before = dict(env.dram.reads_by_line)

    # Cluster errors come as one response with state I, and CompAck follows
    txn, _ = await cluster_step(env, 0, Req.READ_SHARED, unmapped)
    expect_equal(env, "unmapped ReadShared", (txn.err, txn.state, txn.with_data), (Err.DECODE, State.I, False))
    txn, _ = await cluster_step(env, 2, Req.READ_UNIQUE, unmapped + 1)
    expect_equal(env, "unmapped ReadUnique", txn.err, Err.DECODE)
    txn, _ = await cluster_step(env, 0, Req.READ_SHARED, restricted)
    expect_equal(env, "ReadShared outside the host mask", txn.err, Err.NON_DATA)
    txn, _ = await cluster_step(env, 3, Req.MAKE_UNIQUE, restricted + 1)
    expect_equal(env, "MakeUnique outside the host mask", txn.err, Err.NON_DATA)

    # A refused request leaves the holder of the line alone
    await cluster_step(env, 1, Req.READ_UNIQUE, restricted, store=tagged_line(1, 1, restricted))
    txn, outcome = await cluster_step(env, 0, Req.READ_UNIQUE, restricted)
    expect_equal(env, "refused ReadUnique", (txn.err, outcome.snoops), (Err.NON_DATA, {}))
    expect_equal(env, "holder untouched", env.clusters[1].state(restricted), State.UD)

    # AXI gets DECERR and SLVERR on every beat and changes nothing
    for port in range(4):
        await io_read_step(env, port, UNMAPPED_BASE + 64 * port, LINE_BYTES)
        await io_write_step(env, port, UNMAPPED_BASE + 64 * port, bytes(range(LINE_BYTES)))
    for port in range(3):
        await io_write_step(env, port, RESTRICTED_BASE + 64 * (port + 4), bytes(range(16)))
        await io_read_step(env, port, RESTRICTED_BASE + 64 * (port + 4), 16)
    for line in (unmapped, unmapped + 1, restricted + 1):
        if env.dram.reads_by_line.get(line, 0) != reads_before.get(line, 0) or line in env.dram.writes_by_line:
            env.fail(f"refused access to {line:#x} reached DRAM")
    for port in range(3):
        line = restricted + 4 + port
        await cluster_step(env, 1, Req.READ_SHARED, line)
        if env.clusters[1].data(line) != env.scoreboard.initial(line):
            env.fail(f"refused AXI write changed {line:#x}")

    await final_image(env, lines=[shared_line(0), restricted])
