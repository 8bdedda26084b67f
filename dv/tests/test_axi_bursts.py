"""Directed AXI bursts on the hn build, each checked beat by beat against the reference model."""

import cocotb
from cocotb.triggers import RisingEdge

from lib.axi_bursts import attach, check_read_with_model, check_write_with_model, commit_write, fill_beats, \
    model_read, model_write, read_step, reset_mid_bursts, write_step
from lib.cluster_agent import SnoopPlan
from lib.steps import NONSHARED_BASE, NONSHARED_LIMIT, UNMAPPED_BASE, cluster_step, expect_equal, final_image, \
    shared_line, standard_regions, start
from model.axi_burst import FIXED, INCR, WRAP, Burst, chunk, line_pieces
from model.encodings import AxiResp, Req, State, address_of, line_of, merge, tagged_line

WATCHDOG = 30_000
PAGE_LINES = 64
LATE_ANSWER = 64


def page_line(page, index=0):
    """A line of the shared region, page by page from the region's base."""
    return shared_line(PAGE_LINES * page + index)


@cocotb.test()
async def test_axi_long_incr(dut):
    """A 256-beat INCR over a whole page, written over lines that clusters
    hold, read back, the narrow 256-beat case of five pieces and an
    exclusive pair."""
    env = await start(dut, seed=241, watchdog=WATCHDOG)
    drivers = attach(env)
    base = page_line(16)
    held = [base + 3, base + 17, base + 40]
    env.watch_lines(held)
    await cluster_step(env, 0, Req.READ_UNIQUE, held[0], store=tagged_line(0, 1, held[0]))
    await cluster_step(env, 1, Req.READ_SHARED, held[1])
    await cluster_step(env, 2, Req.READ_SHARED, held[1])
    await cluster_step(env, 3, Req.READ_UNIQUE, held[2], store=tagged_line(3, 1, held[2]))

    # 64 full-line pieces take ownership without a read
    burst = Burst(address_of(base), 256, 4, INCR)
    before = {line: env.dram.reads_by_line.get(line, 0) for line in range(base, base + PAGE_LINES)}
    await write_step(env, drivers[0], burst, fill_beats(burst, 1))
    for line in held:
        expect_equal(env, f"copies of {line:#x} after the full-line piece", env.cluster_states(line), [State.I] * 4)
    read_lines = [line for line in before if env.dram.reads_by_line.get(line, 0) != before[line]]
    expect_equal(env, "DRAM reads for full-line pieces", read_lines, [])
    await read_step(env, drivers[1], burst, ident=3)

    # Narrow beats: 32, 64, 64, 64 and 32 beats in five lines
    narrow = Burst(address_of(page_line(17, 0)) + 0x20, 256, 0, INCR)
    expect_equal(env, "pieces of the narrow burst", [count for _, _, count in narrow.pieces()], [32, 64, 64, 64, 32])
    await cluster_step(env, 1, Req.READ_UNIQUE, page_line(17, 2), store=tagged_line(1, 2, page_line(17, 2)))
    await write_step(env, drivers[2], narrow, fill_beats(narrow, 2))
    await read_step(env, drivers[3], narrow)
    await read_step(env, drivers[0], Burst(address_of(page_line(17, 0)) + 0x13, 200, 2, INCR))

    # An exclusive pair is done as plain accesses and answered OKAY
    pair = Burst(address_of(page_line(18, 9)) + 0x8, 3, 3, INCR)
    await read_step(env, drivers[3], pair, ident=4, lock=1)
    await write_step(env, drivers[3], pair, fill_beats(pair, 4), ident=4, lock=1, prot=0b111, qos=15)

    # Unaligned 16-byte INCR that ends inside a line, partial at both ends
    odd = Burst(address_of(page_line(18, 5)) + 0x27, 37, 4, INCR)
    await cluster_step(env, 2, Req.READ_UNIQUE, page_line(18, 5), store=tagged_line(2, 3, page_line(18, 5)))
    await write_step(env, drivers[1], odd, fill_beats(odd, 3))
    await read_step(env, drivers[2], Burst(address_of(page_line(18, 4)), 64, 4, INCR))
    await final_image(env)


@cocotb.test()
async def test_axi_errors_in_bursts(dut):
    """A whole page in no region gets DECERR on every beat. A DRAM read error
    on one line of a long read fails that piece alone, and the burst still
    completes every beat. Bursts that break the AXI4 rules get SLVERR and
    change nothing."""
    env = await start(dut, seed=242, watchdog=WATCHDOG)
    drivers = attach(env)

    unmapped = Burst(UNMAPPED_BASE, 256, 4, INCR)
    await read_step(env, drivers[0], unmapped, ident=1)
    await write_step(env, drivers[0], unmapped, fill_beats(unmapped, 4), ident=1)

    # At the end of a region: a 256-beat INCR that fills its last page, one
    # that would run on into the unmapped page behind it, which breaks the
    # 4 KiB rule, and one in that unmapped page
    last_page = NONSHARED_LIMIT + 1 - 0x1000
    inside = Burst(last_page, 256, 4, INCR)
    await write_step(env, drivers[1], inside, fill_beats(inside, 6), snoop=False)
    across = Burst(last_page + 0x40, 256, 4, INCR)
    await write_step(env, drivers[2], across, fill_beats(across, 7), snoop=False)
    await read_step(env, drivers[2], across, snoop=False)
    beyond = Burst(NONSHARED_LIMIT + 1, 256, 4, INCR)
    await write_step(env, drivers[3], beyond, fill_beats(beyond, 8), snoop=False)
    await read_step(env, drivers[3], beyond, snoop=False)
    await read_step(env, drivers[0], inside, snoop=False)
    touched = [line for base in (UNMAPPED_BASE, NONSHARED_LIMIT + 1)
               for line in range(line_of(base), line_of(base) + PAGE_LINES)
               if env.dram.reads_by_line.get(line) or env.dram.writes_by_line.get(line)]
    expect_equal(env, "unmapped lines seen by DRAM", touched, [])

    # A DRAM read error in the middle of a 20-line read
    first = page_line(20, 8)
    failing = first + 9
    env.dram.read_errors.add(failing)
    burst = Burst(address_of(first) + 0x30, 80, 4, INCR)
    record, expected = await read_step(env, drivers[1], burst, ident=2, dram_errors={failing})
    env.dram.read_errors.clear()
    bad = [index for index, resp in enumerate(record.responses) if resp]
    if not bad or any(burst.beat_lines()[index] != failing for index in bad):
        env.fail(f"the DRAM error reached beats {bad}, not just those of line {failing:#x}")
    await read_step(env, drivers[2], burst, ident=2)

    # Every rule an AXI4 burst can break, on a line that holds a known value
    line = page_line(21, 63)
    data = fill_beats(Burst(address_of(line), 4, 4, INCR), 5)
    await write_step(env, drivers[3], Burst(address_of(line), 4, 4, INCR), data)
    illegal = [
        Burst(address_of(line) + 0x10, 4, 4, INCR),
        Burst(address_of(line) + 0x3F, 2, 1, INCR),
        Burst(address_of(line), 3, 4, WRAP),
        Burst(address_of(line) + 0x4, 4, 3, WRAP),
        Burst(address_of(line), 17, 4, FIXED),
        Burst(address_of(line), 2, 5, INCR),
        Burst(address_of(line), 2, 4, 3),
    ]
    for index, burst in enumerate(illegal):
        if burst.fault() is None:
            env.fail(f"{burst} is meant to break the AXI4 rules")
        beats = [(bytes([0x5A + index] * 16), 0xFFFF)] * burst.beats
        for port in range(4):
            ident = 7 + port
            write = drivers[port].start_write(burst, beats, ident=ident)
            follow = Burst(address_of(page_line(22, 4 * index + port)), 4, 4, INCR)
            later = drivers[port].start_write(follow, fill_beats(follow, index), ident=ident)
            read = drivers[port].start_read(burst, ident=ident)
            # A B out of ID order would give the illegal burst the OKAY of the
            # write behind it, because responses pair with bursts in ID order
            records = [await write, await later, await read]
            for record in records:
                await record.done.wait()
            check_write_with_model(env, records[0], model_write(env, port, burst, beats))
            check_write_with_model(env, records[1], model_write(env, port, follow, fill_beats(follow, index)))
            commit_write(env, drivers[port].name, follow, fill_beats(follow, index),
                         model_write(env, port, follow, fill_beats(follow, index)))
            check_read_with_model(env, records[2], model_read(env, port, burst, True))
    await read_step(env, drivers[0], Burst(address_of(line), 4, 4, INCR))
    await read_step(env, drivers[0], Burst(address_of(line + 1), 4, 4, INCR))
    await final_image(env)


@cocotb.test()
async def test_axi_wrap_and_fixed(dut):
    """WRAP bursts that wrap inside a line, over two lines with one line
    reached twice, and over four lines. FIXED writes whose strobes change
    from beat to beat, and FIXED reads whose beats repeat one chunk."""
    env = await start(dut, seed=243, watchdog=WATCHDOG)
    drivers = attach(env)
    base = page_line(24)
    env.watch_lines(range(base, base + 16))
    await cluster_step(env, 0, Req.READ_UNIQUE, base + 1, store=tagged_line(0, 1, base + 1))
    await cluster_step(env, 1, Req.READ_SHARED, base + 4)

    wraps = [
        Burst(address_of(base) + 0x18, 4, 3, WRAP),
        Burst(address_of(base + 1) + 0x10, 8, 4, WRAP),
        Burst(address_of(base + 4) + 0x30, 16, 4, WRAP),
        Burst(address_of(base + 9) + 0x3, 2, 0, WRAP),
        Burst(address_of(base + 9) + 0x26, 4, 1, WRAP),
        Burst(address_of(base + 10) + 0x34, 16, 2, WRAP),
    ]
    expect_equal(env, "pieces of the two-line WRAP", [(line - base, first, count)
                                                      for line, first, count in wraps[1].pieces()],
                 [(1, 0, 3), (0, 3, 4), (1, 7, 1)])
    for index, burst in enumerate(wraps):
        await write_step(env, drivers[index % 4], burst, fill_beats(burst, 10 + index), ident=index)
        await read_step(env, drivers[(index + 1) % 4], burst, ident=index)
        await read_step(env, drivers[(index + 2) % 4], Burst(address_of(line_of(burst.address)), 4, 4, INCR))

    # The example of the specification: bytes 0 to 7 take the fourth beat
    line = base + 12
    burst = Burst(address_of(line), 4, 4, FIXED)
    beats = [(bytes([0x10 + beat] * 16), strobe) for beat, strobe in enumerate((0x000F, 0x00F0, 0x0F00, 0x00FF))]
    await write_step(env, drivers[0], burst, beats)
    record, _ = await read_step(env, drivers[1], Burst(address_of(line), 1, 4, INCR))
    expect_equal(env, "FIXED write with changing strobes", record.beats[0][0][:12],
                 bytes([0x13] * 8 + [0x12] * 4))

    # Narrow FIXED at an unaligned address, strobes on lanes it does not own
    for index, (offset, size) in enumerate(((0x25, 2), (0x3B, 3), (0x07, 0), (0x31, 4))):
        burst = Burst(address_of(line + 1) + offset, 6, size, FIXED)
        strobes = [0xFFFF, 0x0000, 0x5A5A, 1 << (offset % 16), 0xF00F, 0x0FF0]
        await write_step(env, drivers[index], burst, fill_beats(burst, 30 + index, strobes), snoop=False)
        await read_step(env, drivers[(index + 1) % 4], Burst(address_of(line + 1), 4, 4, INCR), snoop=False)
        await read_step(env, drivers[(index + 2) % 4], Burst(burst.address, 16, size, FIXED), snoop=False)
    await cluster_step(env, 2, Req.READ_UNIQUE, line, store=tagged_line(2, 1, line))
    await read_step(env, drivers[3], Burst(address_of(line) + 0x20, 5, 4, FIXED))

    # A piece with no strobe set changes no byte, also over a dirty copy
    first = base + 13
    await cluster_step(env, 3, Req.READ_UNIQUE, first + 1, store=tagged_line(3, 1, first + 1))
    burst = Burst(address_of(first), 12, 4, INCR)
    strobes = [0xFFFF] * 4 + [0] * 4 + [0x00F0, 0, 0xF000, 0x0001]
    await write_step(env, drivers[2], burst, fill_beats(burst, 40, strobes))
    expect_equal(env, "dirty copy under a piece without strobes", env.clusters[3].state(first + 1), State.I)
    await read_step(env, drivers[0], burst)
    for snoop in (True, False):
        single = Burst(address_of(first + 2) + 0x10, 1, 4, INCR)
        await write_step(env, drivers[1], single, fill_beats(single, 41, [0]), snoop=snoop)
        await read_step(env, drivers[2], Burst(address_of(first + 2), 4, 4, INCR), snoop=snoop)
    await final_image(env)


async def watch_port(env, port, peak):
    """Bursts outstanding on one port, from the handshakes at the pins. A W
    beat may only be taken for a burst whose AW was taken."""
    dut = env.dut
    outstanding = 0
    addresses = 0
    bursts_written = 0

    def handshake(kind):
        return int(getattr(dut, f"io{port}_{kind}valid").value) and int(getattr(dut, f"io{port}_{kind}ready").value)

    while True:
        await RisingEdge(env.clock)
        started = handshake("aw") + handshake("ar")
        ended = handshake("b") + (handshake("r") and int(getattr(dut, f"io{port}_rlast").value))
        outstanding += started - ended
        peak[0] = max(peak[0], outstanding)
        addresses += handshake("aw")
        if handshake("w"):
            if addresses <= bursts_written:
                env.fail(f"io{port} took a W beat before the AW of its burst")
            bursts_written += int(getattr(dut, f"io{port}_wlast").value)


@cocotb.test()
async def test_axi_ids_and_outstanding(dut):
    """One long read and many short bursts on other IDs, then 20 long
    bursts at once on one port, with the W beats sent before their AW and
    spread over many cycles. Two writes of one port to the same bytes land
    in AW order, and on one ID a fast burst waits for a slow one ahead."""
    env = await start(dut, seed=244, watchdog=WATCHDOG)
    drivers = attach(env)
    driver = drivers[1]

    # The long read streams while short writes on other IDs complete
    long_read = Burst(address_of(page_line(28)), 256, 4, INCR)
    shorts = [Burst(address_of(page_line(29, 4 * index)) + 8 * index, 1 + index % 6, 4, INCR) for index in range(12)]
    start_cycle = env.cycle
    long_record = await driver.start_read(long_read, ident=1)
    short_records = []
    for index, burst in enumerate(shorts):
        beats = fill_beats(burst, 20 + index)
        if index % 2:
            short_records.append((await driver.start_write(burst, beats, ident=2 + index % 5), beats))
        else:
            short_records.append((await driver.start_read(burst, ident=2 + index % 5), None))
    await long_record.done.wait()
    for record, _ in short_records:
        await record.done.wait()
    check_read_with_model(env, long_record, model_read(env, 1, long_read))
    for record, beats in short_records:
        if beats is None:
            check_read_with_model(env, record, model_read(env, 1, record.burst))
        else:
            expected = model_write(env, 1, record.burst, beats)
            check_write_with_model(env, record, expected)
            commit_write(env, driver.name, record.burst, beats, expected)
    writes_first = [record for record, beats in short_records if beats is not None
                    and record.end_cycle < long_record.end_cycle]
    env.log.info(f"long read: first beat after {long_record.first_cycle - start_cycle} cycles, last after "
                 f"{long_record.end_cycle - start_cycle}, {len(writes_first)} of 6 short writes answered before it")
    if not writes_first:
        env.fail("no write on another ID completed while the long read streamed")
    if long_record.first_cycle > long_record.end_cycle - 200:
        env.fail("the long read returned its data only at the end")

    # 20 long bursts at once, W held back behind their AW and then spread
    peak = [0]
    watcher = cocotb.start_soon(watch_port(env, 2, peak))
    driver = drivers[2]
    side = driver.write_if
    side.aw_channel.pause = True
    side.w_channel.set_pause_generator(iter(lambda: env.cycle % 3 != 0, None))
    tasks = []
    for index in range(20):
        burst = Burst(address_of(page_line(30 + index // 4, 16 * (index % 4))) + 16 * (index % 3), 48, 4, INCR)
        if index % 2:
            beats = fill_beats(burst, 40 + index)
            tasks.append((cocotb.start_soon(driver.write(burst, beats, ident=index % 6)), beats))
        else:
            tasks.append((cocotb.start_soon(driver.read(burst, ident=index % 6)), None))
    await env.cycles(40)
    side.aw_channel.pause = False
    bursts = [(await task, beats) for task, beats in tasks]
    side.w_channel.clear_pause_generator()
    side.w_channel.pause = False
    watcher.cancel()
    for record, beats in bursts:
        if beats is None:
            check_read_with_model(env, record, model_read(env, 2, record.burst))
        else:
            expected = model_write(env, 2, record.burst, beats)
            check_write_with_model(env, record, expected)
            commit_write(env, driver.name, record.burst, beats, expected)
    env.log.info(f"io2: at most {peak[0]} bursts outstanding")
    if peak[0] != 16:
        env.fail(f"io2 held at most {peak[0]} bursts, not 16")
    for record, beats in bursts:
        await read_step(env, drivers[3], record.burst)

    # Two writes of one port to the same bytes on different IDs land in AW order
    line = page_line(36)
    burst = Burst(address_of(line) + 0x8, 9, 3, INCR)
    writes = [(await drivers[0].start_write(burst, fill_beats(burst, 60 + ident), ident=ident),
               fill_beats(burst, 60 + ident)) for ident in (5, 6)]
    for record, beats in writes:
        await record.done.wait()
        expected = model_write(env, 0, burst, beats)
        check_write_with_model(env, record, expected)
        commit_write(env, drivers[0].name, burst, beats, expected)
    await read_step(env, drivers[1], Burst(address_of(line), 8, 4, INCR))

    # On one ID, a slow burst ahead of a fast one: a read that misses the SLC
    # ahead of one that hits, and a partial write that reads DRAM ahead of a
    # full-line write, so the fast response must wait for the slow one
    hits = [page_line(37, index) for index in range(8)]
    for hit in hits:
        await read_step(env, drivers[2], Burst(address_of(hit), 4, 4, INCR))
    pairs = []
    for index, hit in enumerate(hits):
        slow = Burst(address_of(page_line(38, index)) + 0x10, 1, 2, INCR)
        fast = Burst(address_of(hit), 4, 4, INCR)
        if index % 2:
            slow_beats, fast_beats = fill_beats(slow, 70 + index), fill_beats(fast, 80 + index)
            pairs.append((await drivers[3].start_write(slow, slow_beats, ident=9), slow_beats))
            pairs.append((await drivers[3].start_write(fast, fast_beats, ident=9), fast_beats))
        else:
            pairs.append((await drivers[3].start_read(slow, ident=9), None))
            pairs.append((await drivers[3].start_read(fast, ident=9), None))
    for record, beats in pairs:
        await record.done.wait()
        if beats is None:
            check_read_with_model(env, record, model_read(env, 3, record.burst))
        else:
            expected = model_write(env, 3, record.burst, beats)
            check_write_with_model(env, record, expected)
            commit_write(env, drivers[3].name, record.burst, beats, expected)
    await final_image(env)


@cocotb.test()
async def test_axi_reset_mid_burst(dut):
    """Two resets while 256-beat writes and 200-beat reads stream on every
    port, each followed by a burst of several lines on every port from the
    first cycle after reset."""
    env = await start(dut, seed=245, watchdog=WATCHDOG)
    drivers = attach(env)

    async def program(regions):
        for region in regions:
            await env.regs.program_region(region)

    written = []
    for round_index in range(2):
        written += await reset_mid_bursts(env, drivers, program, standard_regions(),
                                          lambda port, part: page_line(40 + 12 * round_index + 3 * port + part),
                                          seed=245 + round_index)
    for line in written:
        await read_step(env, drivers[line % 4], Burst(address_of(line), 4, 4, INCR), snoop=False)
    await final_image(env)


def pieces_before_decerr(env, record):
    """Number of pieces answered before the first DECERR piece. The DECERR
    pieces must be the tail of the burst."""
    responses = [record.responses[first] for _, first, _ in record.burst.pieces()]
    cut = responses.index(int(AxiResp.DECERR)) if int(AxiResp.DECERR) in responses else len(responses)
    if any(resp != AxiResp.DECERR for resp in responses[cut:]):
        env.fail(f"{record}: DECERR pieces are not the tail of the burst ({responses})")
    if not 0 < cut < len(responses):
        env.fail(f"{record}: the region change did not fall inside the burst ({cut} pieces before it)")
    return cut


@cocotb.test()
async def test_axi_region_change_mid_burst(dut):
    """A region disabled while 64-piece bursts are in flight. Pieces admitted
    before keep the region and the rest get DECERR, so a read answers OKAY,
    then DECERR. A write changes the lines of the earlier pieces only, and
    its B is DECERR over the SLVERR of an earlier piece's DRAM read error."""
    env = await start(dut, seed=246, watchdog=WATCHDOG)
    drivers = attach(env)
    region = standard_regions()[4]

    # Read, with a DRAM error on the third piece
    burst = Burst(NONSHARED_BASE + 0x3000, 256, 4, INCR)
    failing = line_of(burst.address) + 2
    env.dram.read_errors.add(failing)
    record = await drivers[0].start_read(burst, ident=1, cache=0b0011, user=0)
    await env.wait_until(lambda: len(record.beats) >= 16, 5000, "read data of the first four pieces")
    await env.regs.disable_region(region.index)
    await record.done.wait()
    env.dram.read_errors.clear()
    cut = pieces_before_decerr(env, record)
    gone = model_read(env, 0, burst, False)
    env.model.set_region(region.index, region.model())
    kept = model_read(env, 0, burst, False, dram_errors={failing})
    first_gone = burst.pieces()[cut][1]
    kept.beat_responses[first_gone:] = gone.beat_responses[first_gone:]
    kept.beat_data[first_gone:] = gone.beat_data[first_gone:]
    check_read_with_model(env, record, kept)
    env.log.info(f"read: {cut} of 64 pieces before the region went away")
    await env.regs.program_region(region)

    # Write, starting with a partial piece whose DRAM read fails
    burst = Burst(NONSHARED_BASE + 0x5000 + 0x8, 250, 4, INCR)
    beats = fill_beats(burst, 90)
    pieces = line_pieces(burst, beats)
    failing = line_of(burst.address)
    env.dram.read_errors.add(failing)
    record = await drivers[1].start_write(burst, beats, ident=2, cache=0b0011, user=0)
    await env.cycles(150)
    await env.regs.disable_region(region.index)
    await record.done.wait()
    env.dram.read_errors.clear()
    expect_equal(env, "B of the write cut by the region change", record.bresp, int(AxiResp.DECERR))
    await env.regs.program_region(region)

    # The lines of the earlier pieces changed and the others did not. The
    # failed partial piece left its line alone.
    written = 1
    for line, data, strobe in pieces[1:]:
        result = await drivers[2].read(Burst(address_of(line), 4, 4, INCR), cache=0b0011, user=0)
        seen = b"".join(beat for beat, _ in result.beats)
        new = merge(env.model.poc_line(line), data, strobe)
        if seen != new:
            break
        env.model.io_write_line(1, line, data, strobe, False)
        env.scoreboard.write(drivers[1].name, line, new)
        written += 1
    env.log.info(f"write: {written} of {len(pieces)} pieces before the region went away")
    if not 1 < written < len(pieces):
        env.fail(f"the region change did not fall inside the write ({written} pieces before it)")
    for line, _, _ in pieces:
        await read_step(env, drivers[3], Burst(address_of(line), 4, 4, INCR), snoop=False)
    await final_image(env)


@cocotb.test()
async def test_axi_snoop_timeout_in_burst(dut):
    """An owner that misses the snoop contract on one line of a snoopable
    read fails that piece alone. The burst still completes every beat, and
    the late owner keeps its dirty line."""
    env = await start(dut, seed=247, watchdog=WATCHDOG)
    drivers = attach(env)
    base = page_line(44)
    late_line = base + 2
    env.watch_lines(range(base, base + 5))
    value = tagged_line(1, 1, late_line)
    await cluster_step(env, 1, Req.READ_UNIQUE, late_line, store=value)
    await cluster_step(env, 2, Req.READ_UNIQUE, base + 3, store=tagged_line(2, 1, base + 3))

    stalled = []

    def hook(agent, snoop):
        if snoop.line != late_line or stalled:
            return None
        stalled.append(snoop)
        return SnoopPlan(delay=LATE_ANSWER, late=True, hold_state=True)

    env.clusters[1].snoop_hooks = [hook]
    burst = Burst(address_of(base) + 0x20, 18, 4, INCR)
    record = await drivers[0].read(burst, ident=1, cache=0b0011, user=1)
    expected = []
    addresses = burst.beat_addresses()
    for line, first, count in burst.pieces():
        if line == late_line:
            expected += [(bytes(16), int(AxiResp.SLVERR))] * count
            continue
        resp, outcome = env.model.io_read_line(0, line, True)
        expected += [(chunk(outcome.data, addresses[index]), int(resp)) for index in range(first, first + count)]
    for index, (seen, want) in enumerate(zip(record.beats, expected)):
        if seen != want:
            env.fail(f"{record}: beat {index} carried {seen[0].hex()} with {seen[1]}, expected "
                     f"{want[0].hex()} with {want[1]}")

    # Once the late answer is in, the owner has moved to SD and still supplies the line
    await env.wait_until(lambda: stalled and stalled[0].response_cycle is not None, 200, "late answer")
    env.clusters[1].snoop_hooks = []
    await env.cycles(8)
    expect_equal(env, "late owner after its SnpShared answer", env.clusters[1].state(late_line), State.SD)
    env.model.set_copy(1, late_line, State.SD, value)
    await read_step(env, drivers[1], burst)
    await final_image(env)
