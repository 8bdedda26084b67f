"""Partial AXI writes: the merge read from DRAM and the line it merges over."""

import cocotb

from lib.mem_queue import SLC_SETS, DramWrites, no_fill_line, one_way_line, queue_regions
from lib.registers import IRQ_DRAM_READ_ERROR, IRQ_STATUS
from lib.steps import cluster_step, expect_equal, final_image, io_read_step, io_write_step, shared_line, start
from model.encodings import LINE_BYTES, AxiResp, Req, address_of, line_of, tagged_line
from model.home_model import worst_response


async def write_with_read_error(env, port, address, data, snoop):
    """One write whose partial pieces get a DRAM read error. Returns the B."""
    lines = sorted({line_of(address), line_of(address + len(data) - 1)})
    env.dram.read_errors.update(lines)
    writes = {line: DramWrites(env, line) for line in lines}
    cache, user = 0b0011, int(snoop)
    result = await env.ports[port].write(address, data, snoop=snoop)
    responses, _ = env.model.io_write(port, address, data, cache=cache, user=user, dram_errors=lines)
    env.dram.read_errors.difference_update(lines)
    what = f"AXI port {port} write of {len(data)} bytes at {address:#x}"
    expect_equal(env, f"{what}: B", int(result.resp), int(worst_response(responses)))
    await env.wait_until(lambda: not env.dram.responses and not env.dram.addresses, 300, "writes done")
    for line, piece in zip(lines, responses):
        if piece != AxiResp.OKAY and writes[line].writes():
            env.fail(f"{what}: the failed piece of {line:#x} was written to DRAM")
    raised = await env.regs.read(IRQ_STATUS) & IRQ_DRAM_READ_ERROR
    expect_equal(env, f"{what}: DRAM read error raised", bool(raised), AxiResp.SLVERR in responses)
    await env.regs.write(IRQ_STATUS, IRQ_DRAM_READ_ERROR)
    return result, responses


@cocotb.test()
async def test_mem_partial_read_error(dut):
    """A partial piece whose DRAM read fails answers SLVERR and leaves its
    line as it was, in a region that fills SLC ways and in one that fills
    none, snoopable or not. In a two-piece burst the full-line piece still
    lands. A read afterwards gets the old line from DRAM, which shows that no
    SLC way kept the failed merge."""
    env = await start(dut, regions=queue_regions(), seed=321, watchdog=40_000)
    cases = [
        (shared_line(3000), 8, 4, False),
        (shared_line(3001), 0, 63, True),
        (no_fill_line(3000), 17, 1, False),
        (no_fill_line(3001), 32, 20, True),
    ]
    for index, (line, offset, length, snoop) in enumerate(cases):
        env.watch_lines([line])
        data = bytes((0x70 + index + byte) & 0xFF for byte in range(length))
        result, responses = await write_with_read_error(env, index % 4, address_of(line) + offset, data, snoop)
        expect_equal(env, f"case {index}: B", int(result.resp), int(AxiResp.SLVERR))
        reads = env.dram.reads_by_line.get(line, 0)
        await io_read_step(env, (index + 1) % 4, address_of(line), LINE_BYTES, snoop=snoop)
        if env.dram.reads_by_line.get(line, 0) != reads + 1:
            env.fail(f"case {index}: the read after the failed merge of {line:#x} did not go to DRAM")

    # A full line followed by a partial piece, with the read error on the second line
    for index, line in enumerate([shared_line(3010), no_fill_line(3010)]):
        env.watch_lines([line, line + 1])
        data = bytes((0x90 + byte) & 0xFF for byte in range(LINE_BYTES + 12))
        result, responses = await write_with_read_error(env, 2, address_of(line), data, bool(index))
        expect_equal(env, f"burst {index}: piece responses", responses, [AxiResp.OKAY, AxiResp.SLVERR])
        # The scoreboard takes AXI writes of one line only
        env.scoreboard.write("io2", line, data[:LINE_BYTES])
        await io_read_step(env, 3, address_of(line), 2 * LINE_BYTES, snoop=bool(index))
    await final_image(env)


@cocotb.test()
async def test_mem_partial_over_queue(dut):
    """Line L is dirty in the SLC alone, and a read of another line of its
    set evicts it, so its newest data is on its way to DRAM. A partial AXI
    write of L sent a few cycles later must merge over that data, not over
    the older copy in DRAM. Each trial moves the write by one cycle."""
    env = await start(dut, regions=queue_regions(), seed=322, watchdog=60_000)
    env.dram.late_writes = True
    for trial in range(16):
        line = one_way_line(200 + trial)
        other = line + SLC_SETS * (1 + trial % 3)
        env.watch_lines([line, other])
        value = tagged_line(0x58, trial, line)
        await cluster_step(env, 0, Req.READ_UNIQUE, line, store=value)
        await cluster_step(env, 0, Req.WRITE_BACK_FULL, line)

        evicting = env.clusters[2].request(Req.READ_SHARED, other)
        await env.cycles(trial)
        data = bytes(range(0xA0, 0xA0 + 5))
        await io_write_step(env, trial % 4, address_of(line) + 3 * trial, data, snoop=bool(trial % 2))
        await evicting.finished.wait()
        env.model.cluster_request(2, Req.READ_SHARED, other)
        env.clusters[2].silent_evict(other)
        expected = bytearray(value)
        expected[3 * trial:3 * trial + 5] = data
        await io_read_step(env, (trial + 1) % 4, address_of(line), LINE_BYTES, snoop=False)
        expect_equal(env, f"trial {trial}: line after the merge", env.model.poc_line(line), bytes(expected))
    await final_image(env)
