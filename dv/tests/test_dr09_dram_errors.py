"""Review finding DR-9: DRAM read errors."""

import cocotb

from lib.registers import IRQ_DRAM_READ_ERROR, IRQ_STATUS
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import LINE_BYTES, AxiResp, Req, State, address_of


@cocotb.test()
async def test_dr09_dram_errors(dut):
    """A DRAM read error reaches the requester as an error and leaves no
    copy in the SLC, so the next read goes to DRAM again and gets good data."""
    env = await start(dut, seed=71, watchdog=30_000)
    lines = [shared_line(192 + index) for index in range(3)]
    env.watch_lines(lines)

    # A cluster read gets ErrData with no data and no grant
    line = lines[0]
    env.dram.read_errors.add(line)
    txn = await env.clusters[0].run_request(Req.READ_SHARED, line)
    outcome = env.model.cluster_request(0, Req.READ_SHARED, line, dram_error=True)
    expect_equal(env, "read with a DRAM error", (txn.err, txn.state, txn.with_data), (outcome.err, State.I, False))
    expect_equal(env, "cluster keeps nothing", env.clusters[0].state(line), State.I)
    expect_equal(env, "read error raised", await env.regs.read(IRQ_STATUS) & IRQ_DRAM_READ_ERROR,
                 IRQ_DRAM_READ_ERROR)

    # With DRAM healthy again the line is read from DRAM, not from a bad SLC way
    env.dram.read_errors.clear()
    reads = env.dram.reads_by_line.get(line, 0)
    await cluster_step(env, 1, Req.READ_SHARED, line)
    if env.dram.reads_by_line.get(line, 0) == reads:
        env.fail("second read of the line did not go to DRAM, so the failed fill stayed in the SLC")

    # A ReadUnique and an AXI read see the same
    line = lines[1]
    env.dram.read_errors.add(line)
    txn = await env.clusters[2].run_request(Req.READ_UNIQUE, line)
    outcome = env.model.cluster_request(2, Req.READ_UNIQUE, line, dram_error=True)
    expect_equal(env, "ReadUnique with a DRAM error", (txn.err, txn.with_data), (outcome.err, False))
    env.dram.read_errors.add(lines[2])
    result = await env.ports[0].read(address_of(lines[2]), LINE_BYTES, check=False)
    expect_equal(env, "AXI read with a DRAM error", int(result.resp), int(AxiResp.SLVERR))
    env.model.io_read(0, address_of(lines[2]), LINE_BYTES, dram_error=True)
    env.dram.read_errors.clear()
    await cluster_step(env, 2, Req.READ_UNIQUE, line)
    await cluster_step(env, 3, Req.READ_SHARED, lines[2])
    await env.regs.write(IRQ_STATUS, IRQ_DRAM_READ_ERROR)
    await final_image(env)
